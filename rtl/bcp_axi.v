`include "bcp_defs.vh"

module bcp_axi (
    input                    clk,
    input                    rst_n,
    input                    s_list_awvalid,
    output                   s_list_awready,
    input  [`BCP_ADDR_W-1:0] s_list_awaddr,
    input  [            7:0] s_list_awlen,
    input                    s_list_wvalid,
    output                   s_list_wready,
    input  [`BCP_DATA_W-1:0] s_list_wdata,
    input                    s_list_wlast,
    output                   s_list_bvalid,
    input                    s_list_bready,
    output [            1:0] s_list_bresp,
    input                    s_hist_awvalid,
    output                   s_hist_awready,
    input  [`BCP_ADDR_W-1:0] s_hist_awaddr,
    input                    s_hist_wvalid,
    output                   s_hist_wready,
    input  [`BCP_DATA_W-1:0] s_hist_wdata,
    output                   s_hist_bvalid,
    input                    s_hist_bready,
    output [            1:0] s_hist_bresp,
    input                    s_hist_arvalid,
    output                   s_hist_arready,
    input  [`BCP_ADDR_W-1:0] s_hist_araddr,
    output                   s_hist_rvalid,
    input                    s_hist_rready,
    output [`BCP_DATA_W-1:0] s_hist_rdata,
    output [            1:0] s_hist_rresp,
    output [  `BCP_ID_W-1:0] m_axi_awid,
    output [`BCP_ADDR_W-1:0] m_axi_awaddr,
    output [            7:0] m_axi_awlen,
    output [            2:0] m_axi_awsize,
    output [            1:0] m_axi_awburst,
    output                   m_axi_awvalid,
    input                    m_axi_awready,
    output [`BCP_DATA_W-1:0] m_axi_wdata,
    output [            7:0] m_axi_wstrb,
    output                   m_axi_wlast,
    output                   m_axi_wvalid,
    input                    m_axi_wready,
    input  [  `BCP_ID_W-1:0] m_axi_bid,
    input  [            1:0] m_axi_bresp,
    input                    m_axi_bvalid,
    output                   m_axi_bready,
    output [  `BCP_ID_W-1:0] m_axi_arid,
    output [`BCP_ADDR_W-1:0] m_axi_araddr,
    output [            7:0] m_axi_arlen,
    output [            2:0] m_axi_arsize,
    output [            1:0] m_axi_arburst,
    output                   m_axi_arvalid,
    input                    m_axi_arready,
    input  [  `BCP_ID_W-1:0] m_axi_rid,
    input  [`BCP_DATA_W-1:0] m_axi_rdata,
    input  [            1:0] m_axi_rresp,
    input                    m_axi_rlast,
    input                    m_axi_rvalid,
    output                   m_axi_rready,
    output                   bus_error_write,
    output                   bus_error_read,
    output                   idle
);

  localparam ADDR_W = `BCP_ADDR_W;
  localparam DATA_W = `BCP_DATA_W;
  localparam ID_W = `BCP_ID_W;
  localparam LEN_W = 8;
  localparam RESP_W = 2;
  localparam AW_W = ID_W + ADDR_W + LEN_W;
  localparam W_W = 1 + DATA_W;
  localparam B_W = ID_W + RESP_W;
  localparam AR_W = ADDR_W;
  localparam R_W = RESP_W + DATA_W;

  // 4 list bursts and 8 histogram writes at most, rounded up to a power of two
  localparam ORDER_DEPTH = 16;
  localparam ORDER_COUNT_W = 5;

  // Every channel has an output register and a spare register. The spare
  // takes the transfer that arrives while the output stalls, so the ready
  // towards the source comes from a flop and the rate stays one a cycle.
  reg             aw_out_valid_reg;
  reg             aw_out_valid_next;
  reg  [AW_W-1:0] aw_out_reg;
  reg  [AW_W-1:0] aw_out_next;
  reg             aw_spare_valid_reg;
  reg             aw_spare_valid_next;
  reg  [AW_W-1:0] aw_spare_reg;
  reg  [AW_W-1:0] aw_spare_next;

  reg             w_out_valid_reg;
  reg             w_out_valid_next;
  reg  [ W_W-1:0] w_out_reg;
  reg  [ W_W-1:0] w_out_next;
  reg             w_spare_valid_reg;
  reg             w_spare_valid_next;
  reg  [ W_W-1:0] w_spare_reg;
  reg  [ W_W-1:0] w_spare_next;

  reg             b_out_valid_reg;
  reg             b_out_valid_next;
  reg  [ B_W-1:0] b_out_reg;
  reg  [ B_W-1:0] b_out_next;
  reg             b_spare_valid_reg;
  reg             b_spare_valid_next;
  reg  [ B_W-1:0] b_spare_reg;
  reg  [ B_W-1:0] b_spare_next;

  reg             ar_out_valid_reg;
  reg             ar_out_valid_next;
  reg  [AR_W-1:0] ar_out_reg;
  reg  [AR_W-1:0] ar_out_next;
  reg             ar_spare_valid_reg;
  reg             ar_spare_valid_next;
  reg  [AR_W-1:0] ar_spare_reg;
  reg  [AR_W-1:0] ar_spare_next;

  reg             r_out_valid_reg;
  reg             r_out_valid_next;
  reg  [ R_W-1:0] r_out_reg;
  reg  [ R_W-1:0] r_out_next;
  reg             r_spare_valid_reg;
  reg             r_spare_valid_next;
  reg  [ R_W-1:0] r_spare_reg;
  reg  [ R_W-1:0] r_spare_next;

  // write address arbitration
  reg             prefer_hist_reg;
  reg             prefer_hist_next;
  reg  [AW_W-1:0] aw_request;
  wire            grant_list;
  wire            grant_hist;
  wire            aw_push;
  wire            order_ready;

  assign grant_hist = s_hist_awvalid && (!s_list_awvalid || prefer_hist_reg);
  assign grant_list = s_list_awvalid && !grant_hist;
  assign aw_push = (s_list_awvalid || s_hist_awvalid) && order_ready && !aw_spare_valid_reg;
  assign s_list_awready = grant_list && order_ready && !aw_spare_valid_reg;
  assign s_hist_awready = grant_hist && order_ready && !aw_spare_valid_reg;

  always @* begin
    if (grant_hist) aw_request = {`BCP_ID_HIST, s_hist_awaddr, {LEN_W{1'b0}}};
    else aw_request = {`BCP_ID_LIST, s_list_awaddr, s_list_awlen};

    prefer_hist_next = prefer_hist_reg;
    if (aw_push) prefer_hist_next = grant_list;
  end

  always @* begin
    aw_out_valid_next   = aw_out_valid_reg;
    aw_out_next         = aw_out_reg;
    aw_spare_valid_next = aw_spare_valid_reg;
    aw_spare_next       = aw_spare_reg;

    if (!aw_out_valid_reg || m_axi_awready) begin
      if (aw_spare_valid_reg) begin
        aw_out_valid_next   = 1'b1;
        aw_out_next         = aw_spare_reg;
        aw_spare_valid_next = 1'b0;
      end else begin
        aw_out_valid_next = aw_push;
        if (aw_push) aw_out_next = aw_request;
      end
    end else if (aw_push) begin
      aw_spare_valid_next = 1'b1;
      aw_spare_next       = aw_request;
    end
  end

  assign m_axi_awvalid = aw_out_valid_reg;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen} = aw_out_reg;
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;

  // writers in grant order, which steers the write data
  wire                     order_valid;
  wire                     order_is_hist;
  wire                     order_pop;
  wire [ORDER_COUNT_W-1:0] order_count;

  bcp_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(1)
  ) order (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(aw_push),
      .s_ready(order_ready),
      .s_data (grant_hist),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_is_hist),
      .count  (order_count)
  );

  // write data
  wire           w_push;
  wire [W_W-1:0] w_request;

  assign w_request = order_is_hist ? {1'b1, s_hist_wdata} : {s_list_wlast, s_list_wdata};
  assign s_list_wready = order_valid && !order_is_hist && !w_spare_valid_reg;
  assign s_hist_wready = order_valid && order_is_hist && !w_spare_valid_reg;
  assign w_push = (s_list_wvalid && s_list_wready) || (s_hist_wvalid && s_hist_wready);
  assign order_pop = w_push && w_request[DATA_W];

  always @* begin
    w_out_valid_next   = w_out_valid_reg;
    w_out_next         = w_out_reg;
    w_spare_valid_next = w_spare_valid_reg;
    w_spare_next       = w_spare_reg;

    if (!w_out_valid_reg || m_axi_wready) begin
      if (w_spare_valid_reg) begin
        w_out_valid_next   = 1'b1;
        w_out_next         = w_spare_reg;
        w_spare_valid_next = 1'b0;
      end else begin
        w_out_valid_next = w_push;
        if (w_push) w_out_next = w_request;
      end
    end else if (w_push) begin
      w_spare_valid_next = 1'b1;
      w_spare_next       = w_request;
    end
  end

  assign m_axi_wvalid = w_out_valid_reg;
  assign {m_axi_wlast, m_axi_wdata} = w_out_reg;
  assign m_axi_wstrb = 8'hff;

  // write responses, routed by ID
  wire b_push;
  wire b_is_list;

  assign m_axi_bready = !b_spare_valid_reg;
  assign b_push = m_axi_bvalid && m_axi_bready;

  always @* begin
    b_out_valid_next   = b_out_valid_reg;
    b_out_next         = b_out_reg;
    b_spare_valid_next = b_spare_valid_reg;
    b_spare_next       = b_spare_reg;

    if (!b_out_valid_reg || (b_is_list ? s_list_bready : s_hist_bready)) begin
      if (b_spare_valid_reg) begin
        b_out_valid_next   = 1'b1;
        b_out_next         = b_spare_reg;
        b_spare_valid_next = 1'b0;
      end else begin
        b_out_valid_next = b_push;
        if (b_push) b_out_next = {m_axi_bid, m_axi_bresp};
      end
    end else if (b_push) begin
      b_spare_valid_next = 1'b1;
      b_spare_next       = {m_axi_bid, m_axi_bresp};
    end
  end

  assign b_is_list = (b_out_reg[B_W-1:RESP_W] == `BCP_ID_LIST);
  assign s_list_bvalid = b_out_valid_reg && b_is_list;
  assign s_hist_bvalid = b_out_valid_reg && !b_is_list;
  assign s_list_bresp = b_out_reg[RESP_W-1:0];
  assign s_hist_bresp = b_out_reg[RESP_W-1:0];

  // read address
  wire ar_push;

  assign s_hist_arready = !ar_spare_valid_reg;
  assign ar_push = s_hist_arvalid && s_hist_arready;

  always @* begin
    ar_out_valid_next   = ar_out_valid_reg;
    ar_out_next         = ar_out_reg;
    ar_spare_valid_next = ar_spare_valid_reg;
    ar_spare_next       = ar_spare_reg;

    if (!ar_out_valid_reg || m_axi_arready) begin
      if (ar_spare_valid_reg) begin
        ar_out_valid_next   = 1'b1;
        ar_out_next         = ar_spare_reg;
        ar_spare_valid_next = 1'b0;
      end else begin
        ar_out_valid_next = ar_push;
        if (ar_push) ar_out_next = s_hist_araddr;
      end
    end else if (ar_push) begin
      ar_spare_valid_next = 1'b1;
      ar_spare_next       = s_hist_araddr;
    end
  end

  assign m_axi_arvalid = ar_out_valid_reg;
  assign m_axi_araddr = ar_out_reg;
  assign m_axi_arid = `BCP_ID_HIST;
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd3;
  assign m_axi_arburst = 2'b01;

  // read data
  wire r_push;

  assign m_axi_rready = !r_spare_valid_reg;
  assign r_push = m_axi_rvalid && m_axi_rready;

  always @* begin
    r_out_valid_next   = r_out_valid_reg;
    r_out_next         = r_out_reg;
    r_spare_valid_next = r_spare_valid_reg;
    r_spare_next       = r_spare_reg;

    if (!r_out_valid_reg || s_hist_rready) begin
      if (r_spare_valid_reg) begin
        r_out_valid_next   = 1'b1;
        r_out_next         = r_spare_reg;
        r_spare_valid_next = 1'b0;
      end else begin
        r_out_valid_next = r_push;
        if (r_push) r_out_next = {m_axi_rresp, m_axi_rdata};
      end
    end else if (r_push) begin
      r_spare_valid_next = 1'b1;
      r_spare_next       = {m_axi_rresp, m_axi_rdata};
    end
  end

  assign s_hist_rvalid = r_out_valid_reg;
  assign {s_hist_rresp, s_hist_rdata} = r_out_reg;

  // reads use one ID and single beats
  (* maybe_unused *)
  wire [ID_W:0] unused_read_fields;

  assign unused_read_fields = {m_axi_rid, m_axi_rlast};

  // error pulses
  reg bus_error_write_reg;
  reg bus_error_read_reg;

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_hist_reg     <= 1'b0;
      aw_out_valid_reg    <= 1'b0;
      aw_spare_valid_reg  <= 1'b0;
      w_out_valid_reg     <= 1'b0;
      w_spare_valid_reg   <= 1'b0;
      b_out_valid_reg     <= 1'b0;
      b_spare_valid_reg   <= 1'b0;
      ar_out_valid_reg    <= 1'b0;
      ar_spare_valid_reg  <= 1'b0;
      r_out_valid_reg     <= 1'b0;
      r_spare_valid_reg   <= 1'b0;
      bus_error_write_reg <= 1'b0;
      bus_error_read_reg  <= 1'b0;
    end else begin
      prefer_hist_reg     <= prefer_hist_next;
      aw_out_valid_reg    <= aw_out_valid_next;
      aw_spare_valid_reg  <= aw_spare_valid_next;
      w_out_valid_reg     <= w_out_valid_next;
      w_spare_valid_reg   <= w_spare_valid_next;
      b_out_valid_reg     <= b_out_valid_next;
      b_spare_valid_reg   <= b_spare_valid_next;
      ar_out_valid_reg    <= ar_out_valid_next;
      ar_spare_valid_reg  <= ar_spare_valid_next;
      r_out_valid_reg     <= r_out_valid_next;
      r_spare_valid_reg   <= r_spare_valid_next;
      bus_error_write_reg <= b_push && m_axi_bresp[1];
      bus_error_read_reg  <= r_push && m_axi_rresp[1];
    end
  end

  // payload registers
  always @(posedge clk) begin
    aw_out_reg   <= aw_out_next;
    aw_spare_reg <= aw_spare_next;
    w_out_reg    <= w_out_next;
    w_spare_reg  <= w_spare_next;
    b_out_reg    <= b_out_next;
    b_spare_reg  <= b_spare_next;
    ar_out_reg   <= ar_out_next;
    ar_spare_reg <= ar_spare_next;
    r_out_reg    <= r_out_next;
    r_spare_reg  <= r_spare_next;
  end

  assign bus_error_write = bus_error_write_reg;
  assign bus_error_read = bus_error_read_reg;
  assign idle = (order_count == {ORDER_COUNT_W{1'b0}}) && !aw_out_valid_reg && !w_out_valid_reg;

endmodule
