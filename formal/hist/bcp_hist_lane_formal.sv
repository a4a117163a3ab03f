// Every count applied to a bin either moves it or is reported as lost, and
// a lost count leaves the bin at the limit it ran into.
module bcp_hist_lane_formal (
    input [15:0] bin,
    input [ 3:0] count,
    input        negative,
    input        delay_mode
);

  localparam SUM_W = 18;

  wire [     15:0] result;
  wire [      3:0] lost;
  wire [SUM_W-1:0] old_value;
  wire [SUM_W-1:0] new_value;
  wire [SUM_W-1:0] moved;
  wire [SUM_W-1:0] high;
  wire [SUM_W-1:0] low;

  bcp_hist_lane #(
      .BIN_W  (16),
      .COUNT_W(4)
  ) lane (
      .bin       (bin),
      .count     (count),
      .negative  (negative),
      .delay_mode(delay_mode),
      .result    (result),
      .lost      (lost)
  );

  assign old_value = delay_mode ? {2'b00, bin} : {{2{bin[15]}}, bin};
  assign new_value = delay_mode ? {2'b00, result} : {{2{result[15]}}, result};
  assign moved = negative ? old_value - new_value : new_value - old_value;
  assign high = delay_mode ? 18'h0ffff : 18'h07fff;
  assign low = delay_mode ? 18'h00000 : 18'h38000;

  always @* begin
    assert (moved + {14'd0, lost} == {14'd0, count});
    assert (!moved[SUM_W-1]);
    if (lost != 4'd0) assert (new_value == (negative ? low : high));
  end

endmodule
