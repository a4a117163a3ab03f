`include "bcp_defs.vh"

module bcp_lor_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic                          s_ready,
    input logic                          m_valid,
    input logic        [`BCP_ADDR_W-1:0] m_address,
    input logic        [            1:0] m_lane,
    input logic                          m_negative,
    input logic                          m_ready,
    input logic                          out_of_range,
    input logic                          idle,
    input logic        [           11:0] tof_bin_w,
    input logic                          ladder_ready,
    input logic signed [           17:0] edge_lower,
    input logic signed [           17:0] edge_upper,
    input logic signed [           17:0] edges        [1:15],
    input logic                          push,
    input logic                          queue_ready,
    input logic                          edge_write,
    input logic                          table_write,
    input logic        [            7:0] table_row,
    input logic        [           15:0] first_select,
    input logic        [           15:0] second_select
);

  localparam int EDGES = 15;
  localparam int EDGE_W = 18;
  localparam int PENDING_W = 8;
  // queue depth plus one out-of-range pulse on its way out
  localparam logic [7:0] PENDING_LIMIT = 8'd9;

  logic                        accept;
  logic                        increment;
  logic        [PENDING_W-1:0] pending_reg;
  logic signed [   EDGE_W-1:0] bin_width;

  assign accept    = s_valid && s_ready;
  assign increment = m_valid && m_ready;
  assign bin_width = signed'(EDGE_W'(tof_bin_w));

  // tokens taken and not yet out as an increment or an out-of-range pulse
  always_ff @(posedge clk) begin
    if (!rst_n) pending_reg <= '0;
    else
      pending_reg <= pending_reg + PENDING_W'(accept) - PENDING_W'(increment) -
        PENDING_W'(out_of_range);
  end

  // output handshake
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      {m_address, m_lane, m_negative}
  ));

  // one outcome per token
  no_outcome_without_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_reg >= PENDING_W'(increment) + PENDING_W'(out_of_range))
  else
    $error(
        "%0d tokens pending, increment %0b, out of range %0b", pending_reg, increment, out_of_range
    );

  pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pending_reg <= PENDING_LIMIT);

  idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle == (pending_reg == '0))
  else $error("idle %0b with %0d tokens pending", idle, pending_reg);

  queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_ready);

  // tokens only meet a finished ladder
  ready_after_ladder :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready |-> ladder_ready);

  // register file rows are never used in the cycle after their write
  table_row_settled :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |=> !(first_select[$past(
      table_row[7:4]
  )] && second_select[$past(
      table_row[3:0]
  )]))
  else $error("plane table row %0d read in the cycle after its write", $past(table_row));

  ladder_settled :
  assert property (@(posedge clk) disable iff (!rst_n) edge_write |-> !ladder_ready ##1 !ladder_ready);

  // one table row at most
  select_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_select
  ) && $onehot0(
      second_select
  ) && ($onehot(
      first_select
  ) == $onehot(
      second_select
  )));

  // edge ladder
  first_edge_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ladder_ready |-> edges[1] == edge_lower + bin_width && edges[1] > edge_lower)
  else $error("lower edge %0d, first edge %0d, width %0d", edge_lower, edges[1], bin_width);

  span_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
    ladder_ready |-> edge_upper > edge_lower && edge_lower <= 0 && edge_upper >= 0);

  for (genvar rung = 2; rung <= EDGES; rung++) begin : g_rung
    edge_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      ladder_ready |-> edges[rung] == edges[rung-1] + bin_width && edges[rung] > edges[rung-1])
    else $error("edge %0d at %0d, edge %0d at %0d", rung - 1, edges[rung-1], rung, edges[rung]);
  end

endmodule

bind bcp_lor bcp_lor_checker lor_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .m_valid      (m_valid),
    .m_address    (m_address),
    .m_lane       (m_lane),
    .m_negative   (m_negative),
    .m_ready      (m_ready),
    .out_of_range (out_of_range),
    .idle         (idle),
    .tof_bin_w    (tof_bin_w),
    .ladder_ready (ladder_ready),
    .edge_lower   (edge_lower_reg),
    .edge_upper   (edge_upper_reg),
    .edges        (edge_value),
    .push         (push),
    .queue_ready  (unused_fifo_ready),
    .edge_write   (edge_write),
    .table_write  (table_write),
    .table_row    (lut_addr),
    .first_select (first_select_reg),
    .second_select(second_select_reg)
);
