`include "bcp_defs.vh"

module bcp_calib_checker (
    input                        clk,
    input                        rst_n,
    input [`BCP_RUN_STATE_W-1:0] run_state,
    input                        s_valid,
    input                        s_ready,
    input                        m_valid,
    input [   `BCP_SINGLE_W-1:0] m_single,
    input                        m_ready,
    input [     `BCP_TIME_W-1:0] m_bound,
    input                        m_bound_valid,
    input                        m_closed,
    input                        accepted,
    input                        rejected,
    input                        resort_drop
);

  localparam int TIME_W = `BCP_TIME_W;
  localparam int COUNT_W = 32;

  // Five pipeline stages, eight re-sort entries and one cycle of event
  // register can hold singles that are in but not yet counted out.
  localparam logic [COUNT_W-1:0] IN_FLIGHT_MAX = 14;

  logic [ TIME_W-1:0] output_time;
  logic               run_idle;
  logic               last_output_seen_reg;
  logic [ TIME_W-1:0] last_output_time_reg;
  logic               last_bound_seen_reg;
  logic [ TIME_W-1:0] last_bound_reg;
  logic [COUNT_W-1:0] in_count_reg;
  logic [COUNT_W-1:0] out_count_reg;
  logic [COUNT_W-1:0] in_flight;
  logic [        1:0] outcomes;

  function automatic logic earlier(input logic [TIME_W-1:0] first, input logic [TIME_W-1:0] second);
    logic [TIME_W-1:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[TIME_W-1];
  endfunction

  assign output_time = m_single[`BCP_SINGLE_TIME];
  assign run_idle    = (run_state == `BCP_STATE_IDLE);
  assign outcomes    = 2'(accepted) + 2'(rejected) + 2'(resort_drop);
  assign in_flight   = in_count_reg - out_count_reg;

  // history and single accounting, both per run
  always_ff @(posedge clk) begin
    if (!rst_n || run_idle) begin
      last_output_seen_reg <= 1'b0;
      last_bound_seen_reg  <= 1'b0;
      in_count_reg         <= '0;
      out_count_reg        <= '0;
    end else begin
      if (m_valid && m_ready) begin
        last_output_seen_reg <= 1'b1;
        last_output_time_reg <= output_time;
      end
      if (m_bound_valid) begin
        last_bound_seen_reg <= 1'b1;
        last_bound_reg      <= m_bound;
      end
      in_count_reg  <= in_count_reg + COUNT_W'(s_valid && s_ready);
      out_count_reg <= out_count_reg + COUNT_W'(outcomes);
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

  // handshake
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_single
  ));

  closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_closed |-> !m_valid);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) run_idle |-> !s_ready && !m_valid);

  // Every single taken leaves as exactly one of accepted, rejected or
  // dropped. The events come a cycle after the last single leaves, so the
  // balance is checked on the second closed cycle.
  outcomes_follow_singles :
  assert property (@(posedge clk) disable iff (!rst_n || run_idle) in_flight <= IN_FLIGHT_MAX);

  outcomes_balance :
  assert property (@(posedge clk) disable iff (!rst_n || run_idle)
    m_closed ##1 m_closed |-> in_flight == '0);

endmodule

bind bcp_calib bcp_calib_checker calib_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .run_state    (run_state),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .m_valid      (m_valid),
    .m_single     (m_single),
    .m_ready      (m_ready),
    .m_bound      (m_bound),
    .m_bound_valid(m_bound_valid),
    .m_closed     (m_closed),
    .accepted     (accepted),
    .rejected     (rejected),
    .resort_drop  (resort_drop)
);
