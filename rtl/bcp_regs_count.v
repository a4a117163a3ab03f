`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs_count (
    input                                     clk,
    input                                     rst_n,
    input                                     run_start,
    input  [                 `BCP_GROUPS-1:0] single_in,
    input  [                 `BCP_GROUPS-1:0] drop,
    input  [                 `BCP_GROUPS-1:0] overflow,
    input                                     accepted,
    input                                     rejected,
    input                                     resort_drop,
    input                                     prompt_pair,
    input                                     delayed_pair,
    input                                     prompt_multiple,
    input                                     delayed_multiple,
    input                                     prompt_truncated,
    input                                     delayed_truncated,
    input                                     delay_overflow,
    input                                     out_of_range,
    input  [                             7:0] saturated,
    input                                     list_lost,
    input                                     bus_error_write,
    input                                     bus_error_read,
    output [`BCP_COUNTERS*`BCP_COUNTER_W-1:0] counters,
    output                                    event_pending
);

  localparam GROUPS = `BCP_GROUPS;
  localparam COUNTERS = `BCP_COUNTERS;
  localparam COUNTER_W = `BCP_COUNTER_W;
  localparam SATURATED_W = 8;

  // counter slots follow the register addresses
  localparam FIRST = `BCP_REG_SINGLES_IN;
  localparam COUNT_SINGLES_IN = (`BCP_REG_SINGLES_IN - FIRST) / 4;
  localparam COUNT_ACCEPTED = (`BCP_REG_ACCEPTED - FIRST) / 4;
  localparam COUNT_REJECTED = (`BCP_REG_REJECTED - FIRST) / 4;
  localparam COUNT_DROPPED = (`BCP_REG_DROPPED - FIRST) / 4;
  localparam COUNT_SORTER_OVERFLOWS = (`BCP_REG_SORTER_OVERFLOWS - FIRST) / 4;
  localparam COUNT_PROMPTS = (`BCP_REG_PROMPTS - FIRST) / 4;
  localparam COUNT_DELAYS = (`BCP_REG_DELAYS - FIRST) / 4;
  localparam COUNT_PROMPT_MULTIPLES = (`BCP_REG_PROMPT_MULTIPLES - FIRST) / 4;
  localparam COUNT_DELAYED_MULTIPLES = (`BCP_REG_DELAYED_MULTIPLES - FIRST) / 4;
  localparam COUNT_PROMPT_TRUNCATED = (`BCP_REG_PROMPT_TRUNCATED - FIRST) / 4;
  localparam COUNT_DELAYED_TRUNCATED = (`BCP_REG_DELAYED_TRUNCATED - FIRST) / 4;
  localparam COUNT_DELAY_OVERFLOWS = (`BCP_REG_DELAY_OVERFLOWS - FIRST) / 4;
  localparam COUNT_OUT_OF_RANGE = (`BCP_REG_OUT_OF_RANGE - FIRST) / 4;
  localparam COUNT_SATURATED = (`BCP_REG_SATURATED - FIRST) / 4;
  localparam COUNT_LIST_LOST = (`BCP_REG_LIST_LOST - FIRST) / 4;
  localparam COUNT_BUS_ERRORS = (`BCP_REG_BUS_ERRORS - FIRST) / 4;

  localparam GROUP_SUM_W = 3;

  reg     [       GROUP_SUM_W-1:0] single_sum_reg;
  reg     [       GROUP_SUM_W-1:0] drop_sum_reg;
  reg     [       GROUP_SUM_W-1:0] overflow_sum_reg;
  reg     [COUNTERS*COUNTER_W-1:0] counter_reg;
  reg     [COUNTERS*COUNTER_W-1:0] counter_next;
  reg     [         COUNTER_W-1:0] increment        [0:COUNTERS-1];
  integer                          counter;

  function [GROUP_SUM_W-1:0] count_groups;
    input [GROUPS-1:0] bits;
    integer group;
    begin
      count_groups = {GROUP_SUM_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        count_groups = count_groups + {{(GROUP_SUM_W - 1) {1'b0}}, bits[group]};
      end
    end
  endfunction

  function [COUNTER_W-1:0] widen;
    input [GROUP_SUM_W-1:0] sum;
    begin
      widen = {{(COUNTER_W - GROUP_SUM_W) {1'b0}}, sum};
    end
  endfunction

  function [COUNTER_W-1:0] one_event;
    input pulse;
    begin
      one_event = {{(COUNTER_W - 1) {1'b0}}, pulse};
    end
  endfunction

  // group sums
  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      single_sum_reg   <= {GROUP_SUM_W{1'b0}};
      drop_sum_reg     <= {GROUP_SUM_W{1'b0}};
      overflow_sum_reg <= {GROUP_SUM_W{1'b0}};
    end else begin
      single_sum_reg   <= count_groups(single_in);
      drop_sum_reg     <= count_groups(drop);
      overflow_sum_reg <= count_groups(overflow);
    end
  end

  // Every pulse comes from a flop in its unit, so the scalar events are
  // added without a capture stage. The group counts take one more cycle.
  always @* begin
    increment[COUNT_SINGLES_IN]        = widen(single_sum_reg);
    increment[COUNT_ACCEPTED]          = one_event(accepted);
    increment[COUNT_REJECTED]          = one_event(rejected);
    increment[COUNT_DROPPED]           = widen(drop_sum_reg) + one_event(resort_drop);
    increment[COUNT_SORTER_OVERFLOWS]  = widen(overflow_sum_reg);
    increment[COUNT_PROMPTS]           = one_event(prompt_pair);
    increment[COUNT_DELAYS]            = one_event(delayed_pair);
    increment[COUNT_PROMPT_MULTIPLES]  = one_event(prompt_multiple);
    increment[COUNT_DELAYED_MULTIPLES] = one_event(delayed_multiple);
    increment[COUNT_PROMPT_TRUNCATED]  = one_event(prompt_truncated);
    increment[COUNT_DELAYED_TRUNCATED] = one_event(delayed_truncated);
    increment[COUNT_DELAY_OVERFLOWS]   = one_event(delay_overflow);
    increment[COUNT_OUT_OF_RANGE]      = one_event(out_of_range);
    increment[COUNT_SATURATED]         = {{(COUNTER_W - SATURATED_W) {1'b0}}, saturated};
    increment[COUNT_LIST_LOST]         = one_event(list_lost);
    increment[COUNT_BUS_ERRORS]        = one_event(bus_error_write) + one_event(bus_error_read);
  end

  // counters
  always @* begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      counter_next[COUNTER_W*counter+:COUNTER_W] =
          counter_reg[COUNTER_W*counter+:COUNTER_W] + increment[counter];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || run_start) counter_reg <= {(COUNTERS * COUNTER_W) {1'b0}};
    else counter_reg <= counter_next;
  end

  assign event_pending = (|single_in) | (|drop) | (|overflow) | accepted | rejected | resort_drop | prompt_pair | delayed_pair | prompt_multiple |
      delayed_multiple | prompt_truncated | delayed_truncated | delay_overflow | out_of_range |
      (|saturated) | list_lost | bus_error_write | bus_error_read | (|single_sum_reg) |
      (|drop_sum_reg) | (|overflow_sum_reg);

  assign counters = counter_reg;

endmodule
