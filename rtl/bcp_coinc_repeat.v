`include "bcp_defs.vh"

module bcp_coinc_repeat (
    input                     clk,
    input                     rst_n,
    input                     clear,
    input  [  `BCP_WIN_W-1:0] coinc_win,
    input                     take,
    input  [ `BCP_TIME_W-1:0] single_time,
    input  [`BCP_GXTAL_W-1:0] single_gxtal,
    input                     bound_valid,
    input  [ `BCP_TIME_W-1:0] bound,
    output                    repeat_hit,
    output                    far_step
);

  localparam TIME_W = `BCP_TIME_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam NEAR_W = 16;
  localparam HISTORY = 8;

  reg     [ NEAR_W-1:0] history_time_reg  [0:HISTORY-1];
  reg     [GXTAL_W-1:0] history_gxtal_reg [0:HISTORY-1];
  reg     [HISTORY-1:0] history_far_reg;
  reg     [HISTORY-1:0] history_valid_reg;
  reg                   previous_live_reg;
  reg     [ TIME_W-1:0] previous_time_reg;
  wire    [ TIME_W-1:0] previous_distance;
  wire    [ TIME_W-1:0] previous_age;
  wire                  previous_expired;
  wire    [HISTORY-1:0] far_between;
  wire    [HISTORY-1:0] history_match;
  integer               entry;

  // distance in (W, 2^31)
  function past_window;
    input [TIME_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      past_window = !distance[TIME_W-1] &&
          ((|distance[TIME_W-2:WIN_W]) || (distance[WIN_W-1:0] > window));
    end
  endfunction

  // The previous single ages out once the bound is W past it, so a gap of
  // more than 2^31 LSB cannot alias it into reach.
  assign previous_distance = single_time - previous_time_reg;
  assign previous_age = bound - previous_time_reg;
  assign previous_expired = bound_valid && past_window(previous_age, coinc_win);
  assign far_step = !previous_live_reg || past_window(previous_distance, coinc_win);

  always @(posedge clk) begin
    if (!rst_n || clear) previous_live_reg <= 1'b0;
    else if (take) previous_live_reg <= 1'b1;
    else if (previous_expired) previous_live_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (take) previous_time_reg <= single_time;
  end

  // Without a step of more than W in between, eight steps stay well inside
  // the 16 low bits, so the narrow compare is exact.
  genvar slot;
  generate
    for (slot = 0; slot < HISTORY; slot = slot + 1) begin : g_history
      wire [NEAR_W-1:0] age = single_time[NEAR_W-1:0] - history_time_reg[slot];

      if (slot == 0) begin : g_newest
        assign far_between[slot] = far_step;
      end else begin : g_older
        assign far_between[slot] = far_between[slot-1] | history_far_reg[slot-1];
      end

      assign history_match[slot] = history_valid_reg[slot] && !far_between[slot] &&
          (history_gxtal_reg[slot] == single_gxtal) &&
          ~|age[NEAR_W-1:WIN_W] && (age[WIN_W-1:0] <= coinc_win);
    end
  endgenerate

  assign repeat_hit = |history_match;

  always @(posedge clk) begin
    if (!rst_n || clear) history_valid_reg <= {HISTORY{1'b0}};
    else if (take) history_valid_reg <= {history_valid_reg[HISTORY-2:0], 1'b1};
  end

  always @(posedge clk) begin
    if (take) begin
      history_time_reg[0]  <= single_time[NEAR_W-1:0];
      history_gxtal_reg[0] <= single_gxtal;
      history_far_reg[0]   <= far_step;
      for (entry = 1; entry < HISTORY; entry = entry + 1) begin
        history_time_reg[entry]  <= history_time_reg[entry-1];
        history_gxtal_reg[entry] <= history_gxtal_reg[entry-1];
        history_far_reg[entry]   <= history_far_reg[entry-1];
      end
    end
  end

endmodule
