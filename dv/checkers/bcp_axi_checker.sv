`include "bcp_defs.vh"

module bcp_axi_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_list_awvalid,
    input logic                   s_list_awready,
    input logic [`BCP_ADDR_W-1:0] s_list_awaddr,
    input logic [            7:0] s_list_awlen,
    input logic                   s_list_wvalid,
    input logic                   s_list_wready,
    input logic [`BCP_DATA_W-1:0] s_list_wdata,
    input logic                   s_list_wlast,
    input logic                   s_list_bvalid,
    input logic                   s_list_bready,
    input logic [            1:0] s_list_bresp,
    input logic                   s_hist_awvalid,
    input logic                   s_hist_awready,
    input logic [`BCP_ADDR_W-1:0] s_hist_awaddr,
    input logic                   s_hist_wvalid,
    input logic                   s_hist_wready,
    input logic [`BCP_DATA_W-1:0] s_hist_wdata,
    input logic                   s_hist_bvalid,
    input logic                   s_hist_bready,
    input logic [            1:0] s_hist_bresp,
    input logic                   s_hist_arvalid,
    input logic                   s_hist_arready,
    input logic [`BCP_ADDR_W-1:0] s_hist_araddr,
    input logic                   s_hist_rvalid,
    input logic                   s_hist_rready,
    input logic [`BCP_DATA_W-1:0] s_hist_rdata,
    input logic [            1:0] s_hist_rresp,
    input logic [  `BCP_ID_W-1:0] m_axi_awid,
    input logic [`BCP_ADDR_W-1:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic [            1:0] m_axi_awburst,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [`BCP_DATA_W-1:0] m_axi_wdata,
    input logic [            7:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic [  `BCP_ID_W-1:0] m_axi_bid,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [  `BCP_ID_W-1:0] m_axi_arid,
    input logic [`BCP_ADDR_W-1:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic [            2:0] m_axi_arsize,
    input logic [            1:0] m_axi_arburst,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready
);

  localparam int LIST_BURSTS_MAX = 4;
  localparam int HIST_WRITES_MAX = 8;
  localparam int MODEL_DEPTH = 32;
  localparam int COUNT_W = 8;

  logic list_aw_handshake;
  logic hist_aw_handshake;
  logic grant;
  logic list_w_handshake;
  logic hist_w_handshake;
  logic m_aw_handshake;
  logic m_w_handshake;
  logic m_b_handshake;
  logic m_ar_handshake;
  logic m_r_handshake;
  logic m_b_is_list;

  assign list_aw_handshake = s_list_awvalid && s_list_awready;
  assign hist_aw_handshake = s_hist_awvalid && s_hist_awready;
  assign grant = list_aw_handshake || hist_aw_handshake;
  assign list_w_handshake = s_list_wvalid && s_list_wready;
  assign hist_w_handshake = s_hist_wvalid && s_hist_wready;
  assign m_aw_handshake = m_axi_awvalid && m_axi_awready;
  assign m_w_handshake = m_axi_wvalid && m_axi_wready;
  assign m_b_handshake = m_axi_bvalid && m_axi_bready;
  assign m_ar_handshake = m_axi_arvalid && m_axi_arready;
  assign m_r_handshake = m_axi_rvalid && m_axi_rready;
  assign m_b_is_list = (m_axi_bid == `BCP_ID_LIST);

  // Grants in order: every master AW, slave W burst and master W burst must
  // follow this list.
  logic               granted_hist     [0:MODEL_DEPTH-1];
  logic [        3:0] granted_length   [0:MODEL_DEPTH-1];
  logic [COUNT_W-1:0] grant_count;
  logic [COUNT_W-1:0] m_aw_count;
  logic [COUNT_W-1:0] slave_w_count;
  logic [COUNT_W-1:0] m_w_count;
  logic [        3:0] m_beat;
  logic [COUNT_W-1:0] list_granted;
  logic [COUNT_W-1:0] hist_granted;
  logic [COUNT_W-1:0] list_issued;
  logic [COUNT_W-1:0] hist_issued;
  logic [COUNT_W-1:0] list_responded;
  logic [COUNT_W-1:0] hist_responded;
  logic [COUNT_W-1:0] reads_issued;
  logic [COUNT_W-1:0] reads_returned;
  logic               last_grant_hist;
  logic               granted_once;
  logic [        4:0] m_aw_index;
  logic [        4:0] slave_w_index;
  logic [        4:0] m_w_index;
  logic [COUNT_W-1:0] list_in_flight;
  logic [COUNT_W-1:0] hist_in_flight;
  logic [COUNT_W-1:0] list_outstanding;
  logic [COUNT_W-1:0] hist_outstanding;
  logic [COUNT_W-1:0] model_span;

  assign m_aw_index = m_aw_count[4:0];
  assign slave_w_index = slave_w_count[4:0];
  assign m_w_index = m_w_count[4:0];
  assign list_in_flight = list_granted - list_responded;
  assign hist_in_flight = hist_granted - hist_responded;
  assign list_outstanding = list_issued - list_responded;
  assign hist_outstanding = hist_issued - hist_responded;
  assign model_span = grant_count - m_w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_count     <= {COUNT_W{1'b0}};
      m_aw_count      <= {COUNT_W{1'b0}};
      slave_w_count   <= {COUNT_W{1'b0}};
      m_w_count       <= {COUNT_W{1'b0}};
      m_beat          <= 4'd0;
      list_granted    <= {COUNT_W{1'b0}};
      hist_granted    <= {COUNT_W{1'b0}};
      list_issued     <= {COUNT_W{1'b0}};
      hist_issued     <= {COUNT_W{1'b0}};
      list_responded  <= {COUNT_W{1'b0}};
      hist_responded  <= {COUNT_W{1'b0}};
      reads_issued    <= {COUNT_W{1'b0}};
      reads_returned  <= {COUNT_W{1'b0}};
      last_grant_hist <= 1'b0;
      granted_once    <= 1'b0;
    end else begin
      if (grant) begin
        granted_hist[grant_count[4:0]] <= hist_aw_handshake;
        granted_length[grant_count[4:0]] <= hist_aw_handshake ? 4'd0 : s_list_awlen[3:0];
        grant_count <= grant_count + 1'b1;
        last_grant_hist <= hist_aw_handshake;
        granted_once <= 1'b1;
      end
      if (list_aw_handshake) list_granted <= list_granted + 1'b1;
      if (hist_aw_handshake) hist_granted <= hist_granted + 1'b1;
      if (m_aw_handshake) begin
        m_aw_count <= m_aw_count + 1'b1;
        if (m_axi_awid == `BCP_ID_LIST) list_issued <= list_issued + 1'b1;
        else hist_issued <= hist_issued + 1'b1;
      end
      if ((list_w_handshake && s_list_wlast) || hist_w_handshake)
        slave_w_count <= slave_w_count + 1'b1;
      if (m_w_handshake) begin
        if (m_axi_wlast) begin
          m_w_count <= m_w_count + 1'b1;
          m_beat    <= 4'd0;
        end else begin
          m_beat <= m_beat + 4'd1;
        end
      end
      if (m_b_handshake && m_b_is_list) list_responded <= list_responded + 1'b1;
      if (m_b_handshake && !m_b_is_list) hist_responded <= hist_responded + 1'b1;
      if (m_ar_handshake) reads_issued <= reads_issued + 1'b1;
      if (m_r_handshake) reads_returned <= reads_returned + 1'b1;
    end
  end

  // arbitration
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_aw_handshake && hist_aw_handshake));

  round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && granted_once && s_list_awvalid && s_hist_awvalid |->
      hist_aw_handshake != last_grant_hist);

  model_room :
  assert property (@(posedge clk) disable iff (!rst_n) model_span < MODEL_DEPTH);

  // requests from the writers and the reader
  list_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_list_awvalid && !s_list_awready |=> s_list_awvalid && $stable(
      {s_list_awaddr, s_list_awlen}
  ));

  hist_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hist_awvalid && !s_hist_awready |=> s_hist_awvalid && $stable(
      s_hist_awaddr
  ));

  list_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_list_wvalid && !s_list_wready |=> s_list_wvalid && $stable(
      {s_list_wdata, s_list_wlast}
  ));

  hist_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hist_wvalid && !s_hist_wready |=> s_hist_wvalid && $stable(
      s_hist_wdata
  ));

  hist_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hist_arvalid && !s_hist_arready |=> s_hist_arvalid && $stable(
      s_hist_araddr
  ));

  // master address channels
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[2:0] == 3'd0);

  aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:3]} + {2'b00, m_axi_awlen} < 10'd512);

  aw_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aw_handshake |-> m_aw_count != grant_count &&
      (m_axi_awid == `BCP_ID_HIST) == granted_hist[m_aw_index] &&
      m_axi_awlen == {4'd0, granted_length[m_aw_index]});

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));

  ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == `BCP_ID_HIST && m_axi_arlen == 8'd0 &&
      m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 && m_axi_araddr[2:0] == 3'd0);

  // write data
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));

  w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hff);

  w_granted :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_w_count != grant_count);

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_w_handshake |-> m_axi_wlast == (m_beat == granted_length[m_w_index]));

  list_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_w_handshake |-> slave_w_count != grant_count && !granted_hist[slave_w_index]);

  hist_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_w_handshake |-> slave_w_count != grant_count && granted_hist[slave_w_index]);

  // responses
  list_limit :
  assert property (@(posedge clk) disable iff (!rst_n) list_in_flight <= LIST_BURSTS_MAX);

  hist_limit :
  assert property (@(posedge clk) disable iff (!rst_n) hist_in_flight <= HIST_WRITES_MAX);

  b_id_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid == `BCP_ID_LIST || m_axi_bid == `BCP_ID_HIST);

  list_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_b_is_list |-> list_outstanding != {COUNT_W{1'b0}});

  hist_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_b_is_list |-> hist_outstanding != {COUNT_W{1'b0}});

  r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> reads_issued != reads_returned);

  list_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_list_bvalid && !s_list_bready |=> s_list_bvalid && $stable(
      s_list_bresp
  ));

  hist_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hist_bvalid && !s_hist_bready |=> s_hist_bvalid && $stable(
      s_hist_bresp
  ));

  hist_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hist_rvalid && !s_hist_rready |=> s_hist_rvalid && $stable(
      {s_hist_rdata, s_hist_rresp}
  ));

endmodule

bind bcp_axi bcp_axi_checker axi_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_list_awvalid(s_list_awvalid),
    .s_list_awready(s_list_awready),
    .s_list_awaddr (s_list_awaddr),
    .s_list_awlen  (s_list_awlen),
    .s_list_wvalid (s_list_wvalid),
    .s_list_wready (s_list_wready),
    .s_list_wdata  (s_list_wdata),
    .s_list_wlast  (s_list_wlast),
    .s_list_bvalid (s_list_bvalid),
    .s_list_bready (s_list_bready),
    .s_list_bresp  (s_list_bresp),
    .s_hist_awvalid(s_hist_awvalid),
    .s_hist_awready(s_hist_awready),
    .s_hist_awaddr (s_hist_awaddr),
    .s_hist_wvalid (s_hist_wvalid),
    .s_hist_wready (s_hist_wready),
    .s_hist_wdata  (s_hist_wdata),
    .s_hist_bvalid (s_hist_bvalid),
    .s_hist_bready (s_hist_bready),
    .s_hist_bresp  (s_hist_bresp),
    .s_hist_arvalid(s_hist_arvalid),
    .s_hist_arready(s_hist_arready),
    .s_hist_araddr (s_hist_araddr),
    .s_hist_rvalid (s_hist_rvalid),
    .s_hist_rready (s_hist_rready),
    .s_hist_rdata  (s_hist_rdata),
    .s_hist_rresp  (s_hist_rresp),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready)
);
