`include "bcp_defs.vh"
`include "bcp_regmap.vh"

// One counter of the block's counter vector. Its next value must be its value
// plus the events of the cycle, modulo 2^32, or zero after a reset or a run
// start. The counter starts from any value, so 0xFFFF_FFFF is among them.
module bcp_counter_step_check #(
    parameter ADDRESS = `BCP_REG_ACCEPTED
) (
    input                                     clk,
    input                                     clear,
    input [`BCP_COUNTERS*`BCP_COUNTER_W-1:0] counters,
    input [               `BCP_COUNTER_W-1:0] step
);

  localparam COUNTER_W = `BCP_COUNTER_W;
  localparam SLOT = (ADDRESS - `BCP_REG_SINGLES_IN) / 4;

  wire [COUNTER_W-1:0] value = counters[COUNTER_W*SLOT+:COUNTER_W];

  reg                 past_valid = 1'b0;
  reg                 past_clear;
  reg [COUNTER_W-1:0] past_value;
  reg [COUNTER_W-1:0] past_step;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_clear <= clear;
    past_value <= value;
    past_step  <= step;
  end

  always @(posedge clk) begin
    if (past_valid && past_clear) assert (value == {COUNTER_W{1'b0}});
    if (past_valid && !past_clear) assert (value == past_value + past_step);
    if (past_valid && !past_clear && past_value == {COUNTER_W{1'b1}})
      assert (value == past_step - 1'b1);
    if (past_valid && !past_clear)
      cover (past_value == {COUNTER_W{1'b1}} && value == {COUNTER_W{1'b0}});
  end

endmodule

module bcp_regs_count_formal (
    input       clk,
    input       rst_n,
    input       run_start,
    input       accepted,
    input       rejected,
    input       prompt_pair,
    input       delayed_pair,
    input       prompt_multiple,
    input       delayed_multiple,
    input       prompt_truncated,
    input       delayed_truncated,
    input       delay_overflow,
    input       out_of_range,
    input [7:0] saturated,
    input       list_lost,
    input       bus_error_write,
    input       bus_error_read
);

  localparam COUNTER_W = `BCP_COUNTER_W;

  wire [`BCP_COUNTERS*COUNTER_W-1:0] counters;
  wire                               clear = !rst_n || run_start;

  function [COUNTER_W-1:0] events;
    input [7:0] count;
    begin
      events = {{(COUNTER_W - 8) {1'b0}}, count};
    end
  endfunction

  // The lane inputs and the ingress drop are left open, so the wrapper does
  // not depend on how the lane events reach the counters.
  bcp_regs_count dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .accepted         (accepted),
      .rejected         (rejected),
      .prompt_pair      (prompt_pair),
      .delayed_pair     (delayed_pair),
      .prompt_multiple  (prompt_multiple),
      .delayed_multiple (delayed_multiple),
      .prompt_truncated (prompt_truncated),
      .delayed_truncated(delayed_truncated),
      .delay_overflow   (delay_overflow),
      .out_of_range     (out_of_range),
      .saturated        (saturated),
      .list_lost        (list_lost),
      .bus_error_write  (bus_error_write),
      .bus_error_read   (bus_error_read),
      .counters         (counters),
      .event_pending    ()
  );

  bcp_counter_step_check #(`BCP_REG_ACCEPTED) accepted_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, accepted}))
  );

  bcp_counter_step_check #(`BCP_REG_REJECTED) rejected_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, rejected}))
  );

  bcp_counter_step_check #(`BCP_REG_PROMPTS) prompts_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, prompt_pair}))
  );

  bcp_counter_step_check #(`BCP_REG_DELAYS) delays_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, delayed_pair}))
  );

  bcp_counter_step_check #(`BCP_REG_PROMPT_MULTIPLES) prompt_multiples_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, prompt_multiple}))
  );

  bcp_counter_step_check #(`BCP_REG_DELAYED_MULTIPLES) delayed_multiples_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, delayed_multiple}))
  );

  bcp_counter_step_check #(`BCP_REG_PROMPT_TRUNCATED) prompt_truncated_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, prompt_truncated}))
  );

  bcp_counter_step_check #(`BCP_REG_DELAYED_TRUNCATED) delayed_truncated_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, delayed_truncated}))
  );

  bcp_counter_step_check #(`BCP_REG_DELAY_OVERFLOWS) delay_overflows_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, delay_overflow}))
  );

  bcp_counter_step_check #(`BCP_REG_OUT_OF_RANGE) out_of_range_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, out_of_range}))
  );

  bcp_counter_step_check #(`BCP_REG_SATURATED) saturated_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events(saturated))
  );

  bcp_counter_step_check #(`BCP_REG_LIST_LOST) list_lost_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, list_lost}))
  );

  bcp_counter_step_check #(`BCP_REG_BUS_ERRORS) bus_errors_check (
      .clk     (clk),
      .clear   (clear),
      .counters(counters),
      .step    (events({7'd0, bus_error_write}) + events({7'd0, bus_error_read}))
  );

endmodule
