module bcp_hist_lane #(
    parameter BIN_W   = 16,
    parameter COUNT_W = 4
) (
    input  [  BIN_W-1:0] bin,
    input  [COUNT_W-1:0] count,
    input                negative,
    input                delay_mode,
    output [  BIN_W-1:0] result,
    output [COUNT_W-1:0] lost
);

  // two bits of headroom hold either bin range plus the largest step
  localparam SUM_W = BIN_W + 2;

  wire [  SUM_W-1:0] extended;
  wire [  SUM_W-1:0] step;
  wire [  SUM_W-1:0] sum;
  wire [  BIN_W-1:0] high;
  wire [  BIN_W-1:0] low;
  wire [COUNT_W-1:0] excess;
  wire               over;
  wire               under;

  assign extended = delay_mode ? {2'b00, bin} : {{2{bin[BIN_W-1]}}, bin};
  assign step = {{(SUM_W - COUNT_W) {1'b0}}, count};
  assign sum = negative ? extended - step : extended + step;

  // limits, unsigned when separate and signed when subtracting
  assign high = delay_mode ? {BIN_W{1'b1}} : {1'b0, {(BIN_W - 1) {1'b1}}};
  assign low = delay_mode ? {BIN_W{1'b0}} : {1'b1, {(BIN_W - 1) {1'b0}}};

  // The sum stays within one step of the bin range, so its top bits tell
  // whether it passed a limit and no comparator is needed.
  assign over = !negative && (delay_mode ? sum[BIN_W] : !sum[SUM_W-1] && sum[BIN_W-1]);
  assign under = negative && sum[SUM_W-1] && (delay_mode || !sum[BIN_W-1]);

  // the overshoot never exceeds the count, so its low bits are enough
  assign excess = over ? sum[COUNT_W-1:0] - high[COUNT_W-1:0] : low[COUNT_W-1:0] - sum[COUNT_W-1:0];

  assign result = over ? high : under ? low : sum[BIN_W-1:0];
  assign lost = (over || under) ? excess : {COUNT_W{1'b0}};

endmodule
