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

  // write address arbitration
  reg             prefer_hist_reg;
  reg             prefer_hist_next;
  reg  [AW_W-1:0] aw_request;
  wire            grant_list;
  wire            grant_hist;
  wire            aw_valid;
  wire            aw_ready;
  wire            aw_push;
  wire [AW_W-1:0] aw_out;
  wire            order_ready;

  assign grant_hist = s_hist_awvalid && (!s_list_awvalid || prefer_hist_reg);
  assign grant_list = s_list_awvalid && !grant_hist;
  assign aw_valid = (s_list_awvalid || s_hist_awvalid) && order_ready;
  assign aw_push = aw_valid && aw_ready;
  assign s_list_awready = grant_list && order_ready && aw_ready;
  assign s_hist_awready = grant_hist && order_ready && aw_ready;

  always @* begin
    if (grant_hist) aw_request = {`BCP_ID_HIST, s_hist_awaddr, {LEN_W{1'b0}}};
    else aw_request = {`BCP_ID_LIST, s_list_awaddr, s_list_awlen};

    prefer_hist_next = prefer_hist_reg;
    if (aw_push) prefer_hist_next = grant_list;
  end

  bcp_skid #(
      .WIDTH(AW_W)
  ) aw_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_valid),
      .s_ready(aw_ready),
      .s_data (aw_request),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data (aw_out)
  );

  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen} = aw_out;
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
  wire           w_valid;
  wire           w_ready;
  wire           w_push;
  wire [W_W-1:0] w_request;
  wire [W_W-1:0] w_out;

  assign w_request = order_is_hist ? {1'b1, s_hist_wdata} : {s_list_wlast, s_list_wdata};
  assign w_valid = order_valid && (order_is_hist ? s_hist_wvalid : s_list_wvalid);
  assign w_push = w_valid && w_ready;
  assign s_list_wready = order_valid && !order_is_hist && w_ready;
  assign s_hist_wready = order_valid && order_is_hist && w_ready;
  assign order_pop = w_push && w_request[DATA_W];

  bcp_skid #(
      .WIDTH(W_W)
  ) w_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_valid),
      .s_ready(w_ready),
      .s_data (w_request),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data (w_out)
  );

  assign {m_axi_wlast, m_axi_wdata} = w_out;
  assign m_axi_wstrb = 8'hff;

  // write responses, routed by ID
  wire           b_push;
  wire           b_valid;
  wire           b_ready;
  wire [B_W-1:0] b_out;
  wire           b_is_list;

  assign b_push = m_axi_bvalid && m_axi_bready;

  bcp_skid #(
      .WIDTH(B_W)
  ) b_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_bvalid),
      .s_ready(m_axi_bready),
      .s_data ({m_axi_bid, m_axi_bresp}),
      .m_valid(b_valid),
      .m_ready(b_ready),
      .m_data (b_out)
  );

  assign b_is_list = (b_out[B_W-1:RESP_W] == `BCP_ID_LIST);
  assign b_ready = b_is_list ? s_list_bready : s_hist_bready;
  assign s_list_bvalid = b_valid && b_is_list;
  assign s_hist_bvalid = b_valid && !b_is_list;
  assign s_list_bresp = b_out[RESP_W-1:0];
  assign s_hist_bresp = b_out[RESP_W-1:0];

  // read address
  bcp_skid #(
      .WIDTH(AR_W)
  ) ar_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_hist_arvalid),
      .s_ready(s_hist_arready),
      .s_data (s_hist_araddr),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data (m_axi_araddr)
  );

  assign m_axi_arid = `BCP_ID_HIST;
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd3;
  assign m_axi_arburst = 2'b01;

  // read data
  wire           r_push;
  wire [R_W-1:0] r_out;

  assign r_push = m_axi_rvalid && m_axi_rready;

  bcp_skid #(
      .WIDTH(R_W)
  ) r_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_axi_rvalid),
      .s_ready(m_axi_rready),
      .s_data ({m_axi_rresp, m_axi_rdata}),
      .m_valid(s_hist_rvalid),
      .m_ready(s_hist_rready),
      .m_data (r_out)
  );

  assign {s_hist_rresp, s_hist_rdata} = r_out;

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
      bus_error_write_reg <= 1'b0;
      bus_error_read_reg  <= 1'b0;
    end else begin
      prefer_hist_reg     <= prefer_hist_next;
      bus_error_write_reg <= b_push && m_axi_bresp[1];
      bus_error_read_reg  <= r_push && m_axi_rresp[1];
    end
  end

  assign bus_error_write = bus_error_write_reg;
  assign bus_error_read = bus_error_read_reg;
  assign idle = (order_count == {ORDER_COUNT_W{1'b0}}) && !m_axi_awvalid && !m_axi_wvalid;

endmodule
