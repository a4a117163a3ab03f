`include "bcp_defs.vh"

module bcp_merge_root_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic [`BCP_RUN_STATE_W-1:0]   run_state,
    input logic [     `BCP_TIME_W-1:0]   run_clock,
    input logic                          run_clock_valid,
    input logic                          m_valid,
    input logic [   `BCP_SINGLE_W-1:0]   m_single,
    input logic                          m_ready,
    input logic [     `BCP_TIME_W-1:0]   m_bound,
    input logic                          m_bound_valid,
    input logic [`BCP_MERGE_TIME_W-1:0]  root_bound
);

  localparam int TIME_W = `BCP_TIME_W;
  localparam logic [TIME_W-1:0] STEP_LIMIT = 1 << (`BCP_MERGE_TIME_W - 1);

  logic run_idle;

  assign run_idle = (run_state == `BCP_STATE_IDLE);

  // verilog_format: off

  // the rebuilt bound keeps the narrow bound as its low bits
  bound_extends_root :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid |-> m_bound[`BCP_MERGE_TIME_W-1:0] == root_bound);

  time_is_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid |-> m_bound_valid && m_single[`BCP_SINGLE_TIME] == m_bound);

  // The root keeps its last bound for a few cycles after the run ends, so
  // only a bound that newly appears is checked against the clock.
  bound_after_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && !$past(m_bound_valid) |-> run_clock_valid);

  // A wrong carry moves the bound by 2^27, so every step must stay short.
  bound_steps_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && !run_idle ##1 m_bound_valid && !run_idle |->
        m_bound - $past(m_bound) < STEP_LIMIT)
  else $error("merged bound moved from %h to %h", $past(m_bound), m_bound);

  first_bound_near_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && !$past(m_bound_valid) |->
        m_bound - run_clock + STEP_LIMIT < 2 * STEP_LIMIT);

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && !m_ready |=> m_valid && $stable(m_single));

  // verilog_format: on

endmodule

bind bcp_merge bcp_merge_root_checker root_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .run_state      (run_state),
    .run_clock      (run_clock),
    .run_clock_valid(run_clock_valid),
    .m_valid        (m_valid),
    .m_single       (m_single),
    .m_ready        (m_ready),
    .m_bound        (m_bound),
    .m_bound_valid  (m_bound_valid),
    .root_bound     (root_bound)
);
