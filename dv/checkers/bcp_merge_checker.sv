`include "bcp_defs.vh"

module bcp_merge_checker (
    input                     clk,
    input                     rst_n,
    input                     s_left_valid,
    input [`BCP_SINGLE_W-1:0] s_left_single,
    input                     s_left_ready,
    input [  `BCP_TIME_W-1:0] s_left_bound,
    input                     s_left_bound_valid,
    input                     s_left_closed,
    input                     s_right_valid,
    input [`BCP_SINGLE_W-1:0] s_right_single,
    input                     s_right_ready,
    input [  `BCP_TIME_W-1:0] s_right_bound,
    input                     s_right_bound_valid,
    input                     s_right_closed,
    input                     m_valid,
    input [`BCP_SINGLE_W-1:0] m_single,
    input                     m_ready,
    input [  `BCP_TIME_W-1:0] m_bound,
    input                     m_bound_valid,
    input                     m_closed
);

  localparam TIME_W = `BCP_TIME_W;

  logic [TIME_W-1:0] output_time;
  logic              history_clear;
  logic              last_output_seen_reg;
  logic [TIME_W-1:0] last_output_time_reg;
  logic              last_bound_seen_reg;
  logic [TIME_W-1:0] last_bound_reg;

  function automatic logic earlier(input logic [TIME_W-1:0] first, input logic [TIME_W-1:0] second);
    logic [TIME_W-1:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[TIME_W-1];
  endfunction

  assign output_time   = m_single[`BCP_SINGLE_TIME];

  // A run ends with the node closed, and in IDLE the lanes report no bound,
  // so either one starts a new history. Within a run a node that has
  // delivered a single keeps its bound.
  assign history_clear = m_closed | (~m_valid & ~m_bound_valid);

  // history
  always_ff @(posedge clk) begin
    if (!rst_n || history_clear) begin
      last_output_seen_reg <= 1'b0;
      last_bound_seen_reg  <= 1'b0;
    end else begin
      if (m_valid && m_ready) begin
        last_output_seen_reg <= 1'b1;
        last_output_time_reg <= output_time;
      end
      if (m_bound_valid) begin
        last_bound_seen_reg <= 1'b1;
        last_bound_reg      <= m_bound;
      end
    end
  end

  // Consecutive outputs far apart alias in the modulo compare, so only recent
  // ones are compared. output_after_last_bound covers the long gaps.
  output_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_ready && last_output_seen_reg &&
        (last_bound_reg - last_output_time_reg < 32'h4000_0000) |-> !earlier(
      output_time, last_output_time_reg
  ));

  output_after_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_bound_valid |-> !earlier(
      output_time, m_bound
  ));

  output_after_last_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && last_bound_seen_reg |-> !earlier(
      output_time, last_bound_reg
  ));

  // bound
  bound_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && last_bound_seen_reg |-> !earlier(
      m_bound, last_bound_reg
  ));

  bound_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_bound_valid);

  // closed and handshake
  closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_closed |-> !m_valid);

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_single
  ));

  one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_left_ready && s_right_ready));

  ready_with_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!s_left_ready || s_left_valid) && (!s_right_ready || s_right_valid));

endmodule

bind bcp_merge_node bcp_merge_checker merge_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_left_valid       (s_left_valid),
    .s_left_single      (s_left_single),
    .s_left_ready       (s_left_ready),
    .s_left_bound       (s_left_bound),
    .s_left_bound_valid (s_left_bound_valid),
    .s_left_closed      (s_left_closed),
    .s_right_valid      (s_right_valid),
    .s_right_single     (s_right_single),
    .s_right_ready      (s_right_ready),
    .s_right_bound      (s_right_bound),
    .s_right_bound_valid(s_right_bound_valid),
    .s_right_closed     (s_right_closed),
    .m_valid            (m_valid),
    .m_single           (m_single),
    .m_ready            (m_ready),
    .m_bound            (m_bound),
    .m_bound_valid      (m_bound_valid),
    .m_closed           (m_closed)
);
