`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs_checker #(
    parameter int COUNTERS  = 16,
    parameter int COUNTER_W = 32,
    parameter int MAX_WAITS = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     s_apb_psel,
    input logic                                     s_apb_penable,
    input logic [              `BCP_APB_ADDR_W-1:0] s_apb_paddr,
    input logic                                     s_apb_pready,
    input logic                                     s_apb_pslverr,
    input logic                                     cal_request,
    input logic                                     cal_done,
    input logic                                     lut_request,
    input logic                                     lut_done,
    input logic [             `BCP_RUN_STATE_W-1:0] state,
    input logic [`BCP_NUM_MOD*`BCP_RUN_STATE_W-1:0] lane_state,
    input logic [`BCP_UNIT_COPIES*`BCP_RUN_STATE_W-1:0] unit_state,
    input logic                                     idle,
    input logic                                     running,
    input logic                                     draining,
    input logic                                     run_start,
    input logic                                     done,
    input logic                                     done_irq,
    input logic                                     list_level,
    input logic [           COUNTERS*COUNTER_W-1:0] counters
);

  localparam logic [`BCP_RUN_STATE_W-1:0] IDLE = `BCP_STATE_IDLE;
  localparam logic [`BCP_RUN_STATE_W-1:0] RUNNING = `BCP_STATE_RUNNING;
  localparam logic [`BCP_RUN_STATE_W-1:0] DRAINING = `BCP_STATE_DRAINING;

  // largest step of one counter in one cycle, a full SATURATED count
  localparam logic [COUNTER_W-1:0] MAX_STEP = 255;

  logic        [`BCP_RUN_STATE_W-1:0] state_last_reg;
  logic                               table_window;
  int unsigned                        waits_reg;

  // run state
  state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == IDLE || state == RUNNING || state == DRAINING);

  idle_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == IDLE |=> state == IDLE || state == RUNNING);

  running_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == RUNNING |=> state == RUNNING || state == DRAINING);

  draining_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DRAINING |=> state == DRAINING || state == IDLE);

  // the decoded copies used by the apb logic follow the state exactly
  state_flags_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle == (state == IDLE) && running == (state == RUNNING) && draining == (state == DRAINING));

  // every lane and unit copy holds the state of this cycle
  lane_copies_match :
  assert property (@(posedge clk) disable iff (!rst_n) lane_state == {`BCP_NUM_MOD{state}});

  unit_copies_match :
  assert property (@(posedge clk) disable iff (!rst_n) unit_state == {`BCP_UNIT_COPIES{state}});

  run_start_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> state == IDLE);

  run_start_enters_running :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |=> state == RUNNING);

  // Previous values are kept in flops rather than taken with $past, because
  // in Verilator 5.052 $past in a generate loop reads the wrong instance.
  always_ff @(posedge clk) state_last_reg <= state;

  // done
  done_on_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done ##1 done |-> state_last_reg == DRAINING && state == IDLE);

  done_irq_on_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done_irq ##1 done_irq |-> state_last_reg == DRAINING && state == IDLE);

  drain_end_sets_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DRAINING ##1 state == IDLE |-> done && done_irq);

  // the list level only counts in a run, whatever software writes in IDLE
  list_level_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) list_level |-> !idle);

  // apb
  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_pready && s_apb_psel && s_apb_penable);

  // wait states, only in the access phase of a CAL_DATA or LUT_DATA access
  assign table_window = ({s_apb_paddr[`BCP_APB_ADDR_W-1:2], 2'b00} == `BCP_REG_CAL_DATA) ||
      ({s_apb_paddr[`BCP_APB_ADDR_W-1:2], 2'b00} == `BCP_REG_LUT_DATA);

  always_ff @(posedge clk) begin
    if (!rst_n || s_apb_pready) waits_reg <= 0;
    else waits_reg <= waits_reg + 1;
  end

  waits_only_for_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_apb_pready |-> s_apb_psel && s_apb_penable && table_window);

  table_waits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pready |-> waits_reg < MAX_WAITS)
  else $error("PREADY low for more than %0d cycles", MAX_WAITS);

  // table ports, one request at a time and only in IDLE
  table_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_request || lut_request |-> state == IDLE);

  table_request_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(cal_request && lut_request));

  cal_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) cal_request && !cal_done |=> cal_request);

  lut_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) lut_request && !lut_done |=> lut_request);

  // Counters only clear at a run start. Otherwise a counter moves forward by
  // at most one cycle's worth of events, modulo 2^32.
  for (genvar index = 0; index < COUNTERS; index++) begin : gen_counter
    logic [COUNTER_W-1:0] value;
    logic [COUNTER_W-1:0] value_last_reg;

    assign value = counters[COUNTER_W*index+:COUNTER_W];

    always_ff @(posedge clk) value_last_reg <= value;

    counter_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) run_start |=> value == '0);

    counter_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        !run_start |=> value - value_last_reg <= MAX_STEP);
  end

endmodule

bind bcp_regs bcp_regs_checker regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .cal_request  (cal_request),
    .cal_done     (cal_done),
    .lut_request  (lut_request),
    .lut_done     (lut_done),
    .state        (run_state),
    .lane_state   (lane_run_state),
    .unit_state   (unit_run_state),
    .idle         (idle),
    .running      (running),
    .draining     (draining),
    .run_start    (run_start),
    .done         (done),
    .done_irq     (irq_status[`BCP_IRQ_DONE]),
    .list_level   (run.list_level_hit),
    .counters     (counters)
);
