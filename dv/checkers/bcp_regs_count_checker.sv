`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs_count_checker (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     run_start,
    input logic                                     accepted,
    input logic                                     rejected,
    input logic                                     prompt_pair,
    input logic                                     delayed_pair,
    input logic                                     prompt_multiple,
    input logic                                     delayed_multiple,
    input logic                                     prompt_truncated,
    input logic                                     delayed_truncated,
    input logic                                     delay_overflow,
    input logic                                     out_of_range,
    input logic [                              7:0] saturated,
    input logic                                     list_lost,
    input logic                                     bus_error_write,
    input logic                                     bus_error_read,
    input logic [`BCP_COUNTERS*`BCP_COUNTER_W-1:0] counters
);

  localparam int COUNTER_W = `BCP_COUNTER_W;
  localparam int CHECKED = 13;
  localparam logic [11:0] ADDRESS[CHECKED] = '{
      `BCP_REG_ACCEPTED,
      `BCP_REG_REJECTED,
      `BCP_REG_PROMPTS,
      `BCP_REG_DELAYS,
      `BCP_REG_PROMPT_MULTIPLES,
      `BCP_REG_DELAYED_MULTIPLES,
      `BCP_REG_PROMPT_TRUNCATED,
      `BCP_REG_DELAYED_TRUNCATED,
      `BCP_REG_DELAY_OVERFLOWS,
      `BCP_REG_OUT_OF_RANGE,
      `BCP_REG_SATURATED,
      `BCP_REG_LIST_LOST,
      `BCP_REG_BUS_ERRORS
  };

  logic                 clear;
  logic [COUNTER_W-1:0] step [CHECKED];

  assign clear = !rst_n || run_start;

  // events of the cycle, in ADDRESS order
  always_comb begin
    step[0]  = COUNTER_W'(accepted);
    step[1]  = COUNTER_W'(rejected);
    step[2]  = COUNTER_W'(prompt_pair);
    step[3]  = COUNTER_W'(delayed_pair);
    step[4]  = COUNTER_W'(prompt_multiple);
    step[5]  = COUNTER_W'(delayed_multiple);
    step[6]  = COUNTER_W'(prompt_truncated);
    step[7]  = COUNTER_W'(delayed_truncated);
    step[8]  = COUNTER_W'(delay_overflow);
    step[9]  = COUNTER_W'(out_of_range);
    step[10] = COUNTER_W'(saturated);
    step[11] = COUNTER_W'(list_lost);
    step[12] = COUNTER_W'(bus_error_write) + COUNTER_W'(bus_error_read);
  end

  // Counters wrap modulo 2^32. The formal proof of the same rules is in
  // formal/counters.
  for (genvar index = 0; index < CHECKED; index++) begin : counter
    localparam int SLOT = (int'(ADDRESS[index]) - int'(`BCP_REG_SINGLES_IN)) / 4;

    logic [COUNTER_W-1:0] value;
    logic [COUNTER_W-1:0] expected;

    assign value = counters[COUNTER_W*SLOT+:COUNTER_W];

    always_ff @(posedge clk) expected <= value + step[index];

    update :
    assert property (@(posedge clk) !clear |=> value == expected);

    cleared :
    assert property (@(posedge clk) clear |=> value == {COUNTER_W{1'b0}});
  end

endmodule

bind bcp_regs_count bcp_regs_count_checker regs_count_checker (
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
    .counters         (counters)
);
