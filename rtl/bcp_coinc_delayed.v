`include "bcp_defs.vh"

module bcp_coinc_delayed #(
    parameter DEPTH     = 16,
    parameter POINTER_W = 5,
    parameter NEAR_W    = 16
) (
    input                              clk,
    input                              rst_n,
    input                              clear,
    input      [    `BCP_POLICY_W-1:0] policy,
    input      [       `BCP_WIN_W-1:0] coinc_win,
    input      [       `BCP_SEP_W-1:0] min_mod_sep,
    input                              take,
    input                              taken_before,
    input      [      `BCP_TIME_W-1:0] new_time,
    input      [      `BCP_TIME_W-1:0] newest_time,
    input      [        POINTER_W-1:0] write_pointer,
    input                              bound_valid,
    input      [      `BCP_TIME_W-1:0] bound,
    input                              closed,
    input      [     DEPTH*NEAR_W-1:0] slot_times,
    input      [ DEPTH*`BCP_MOD_W-1:0] slot_modules,
    input      [            DEPTH-1:0] slot_repeats,
    input      [            DEPTH-1:0] slot_fars,
    input      [DEPTH*`BCP_TIME_W-1:0] slot_full_times,
    input                              head_valid,
    input      [      `BCP_TIME_W-1:0] head_key,
    input      [       `BCP_MOD_W-1:0] head_module,
    input                              next_valid,
    input      [      `BCP_TIME_W-1:0] next_key,
    input                              delay_empty,
    input      [      `BCP_TIME_W-1:0] search_key,
    input                              result_free,
    output reg [        POINTER_W-1:0] pointer,
    output     [        POINTER_W-1:0] search_pointer,
    output                             decide,
    output                             retire_next,
    output     [                  7:0] emit_mask,
    output                             multiple,
    output                             truncated,
    output                             richest_request
);

  localparam TIME_W = `BCP_TIME_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam INDEX_W = POINTER_W - 1;
  localparam EXAMINED = 8;
  localparam SPAN = EXAMINED + 1;
  localparam STARTS = 2;

  function earlier;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    reg [TIME_W-1:0] distance;
    begin
      distance = second - first;
      earlier  = (distance != {TIME_W{1'b0}}) && !distance[TIME_W-1];
    end
  endfunction

  function past_window;
    input [TIME_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      past_window = !distance[TIME_W-1] &&
          ((|distance[TIME_W-2:WIN_W]) || (distance[WIN_W-1:0] > window));
    end
  endfunction

  reg  [     TIME_W-1:0] pointer_time_reg;
  wire [  POINTER_W-1:0] available;
  wire [  POINTER_W-1:0] visible;
  wire [    INDEX_W-1:0] second_row;
  wire [    INDEX_W-1:0] third_row;
  reg  [     TIME_W-1:0] second_read;
  reg  [     TIME_W-1:0] third_read;
  wire [     TIME_W-1:0] third_time;
  wire [     TIME_W-1:0] start_time       [0:STARTS-1];
  wire [     STARTS-1:0] start_present;
  wire [     TIME_W-1:0] step_limit;
  wire                   step_allowed;
  wire [     STARTS-1:0] early;
  wire [     STARTS-1:0] start_near;
  wire [     STARTS-1:0] next_early;
  wire [     STARTS-1:0] next_beyond;
  wire [            1:0] step;
  wire                   settled;
  wire [     NEAR_W-1:0] window_end;
  wire                   bound_passed;
  wire [STARTS*SPAN-1:0] window_present;
  wire [     STARTS-1:0] start_complete;
  wire [   STARTS*8-1:0] start_emit;
  wire [     STARTS-1:0] start_multiple;
  wire [     STARTS-1:0] start_truncated;
  wire [     STARTS-1:0] start_emitting;
  wire                   complete;
  wire                   emitting;
  wire                   next_empty;

  assign available = write_pointer - pointer;
  // The row written in the previous cycle still settles, so it is not
  // examined yet.
  assign visible = available - {{(POINTER_W - 1) {1'b0}}, taken_before};
  assign start_present[0] = (visible != {POINTER_W{1'b0}});
  assign start_present[1] = (visible > {{(POINTER_W - 2) {1'b0}}, 2'd1});

  // Full times of the two rows behind the pointer, taken from the newest
  // single while its row settles.
  assign second_row = pointer[INDEX_W-1:0] + 1'b1;
  assign third_row = pointer[INDEX_W-1:0] + {{(INDEX_W - 2) {1'b0}}, 2'd2};

  always @* begin : row_read
    integer row;
    second_read = {TIME_W{1'b0}};
    third_read  = {TIME_W{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      second_read = second_read |
          ({TIME_W{second_row == row[INDEX_W-1:0]}} & slot_full_times[row*TIME_W+:TIME_W]);
      third_read = third_read |
          ({TIME_W{third_row == row[INDEX_W-1:0]}} & slot_full_times[row*TIME_W+:TIME_W]);
    end
  end

  assign start_time[0] = pointer_time_reg;
  assign start_time[1] = (taken_before && (available == 2)) ? newest_time : second_read;
  assign third_time = (taken_before && (available == 3)) ? newest_time : third_read;

  // Without openers waiting, the next key is at least the bound.
  assign step_limit = delay_empty ? bound : search_key;
  assign step_allowed = !delay_empty || bound_valid;

  genvar start;
  generate
    for (start = 0; start < STARTS; start = start + 1) begin : g_start
      wire [TIME_W-1:0] distance = start_time[start] - head_key;
      wire [TIME_W-1:0] next_distance = start_time[start] - next_key;
      genvar slot;

      assign early[start] = start_present[start] && step_allowed && earlier(
          start_time[start], step_limit
      );
      assign start_near[start] = ~|distance[TIME_W-1:WIN_W] && (distance[WIN_W-1:0] <= coinc_win);

      // One subtraction serves both tests, as the single is earlier than the
      // next key exactly when their difference is negative and not -2^31.
      assign next_early[start] = start_present[start] && next_distance[TIME_W-1] &&
          (|next_distance[TIME_W-2:0]);
      assign next_beyond[start] = start_present[start] && past_window(next_distance, coinc_win);

      for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_present
        localparam [POINTER_W-1:0] POSITION = slot + start;
        assign window_present[start*SPAN+slot] = (POSITION < visible);
      end
    end
  endgenerate

  bcp_coinc_examine #(
      .DEPTH     (DEPTH),
      .INDEX_W   (INDEX_W),
      .NEAR_W    (NEAR_W),
      .STARTS    (STARTS),
      .OPENER_FAR(0)
  ) windows (
      .policy       (policy),
      .min_mod_sep  (min_mod_sep),
      .slot_times   (slot_times),
      .slot_modules (slot_modules),
      .slot_repeats (slot_repeats),
      .slot_fars    (slot_fars),
      .first        (pointer[INDEX_W-1:0]),
      .present      (window_present),
      .start_near   (start_near),
      .window_end   (window_end),
      .opener_module(head_module),
      .bound_passed ({STARTS{1'b0}}),
      .complete     (start_complete),
      .emit_mask    (start_emit),
      .multiple     (start_multiple),
      .truncated    (start_truncated),
      .emitting     (start_emitting)
  );

  assign window_end = head_key[NEAR_W-1:0] + {{(NEAR_W - WIN_W) {1'b0}}, coinc_win};

  // Times rise in stream order, so the early singles are a prefix. A window
  // may start at either of the two singles, so a skip and a decision share a
  // cycle, and the pointer passes both when both are early. After a decision
  // the pointer also passes the singles before the next key, which the
  // results still hold.
  assign settled = !early[1];
  assign search_pointer = pointer + {{(POINTER_W - 1) {1'b0}}, early[0]};
  assign step = (decide && next_valid) ? {next_early[1], next_early[0] && !next_early[1]} :
      {early[1], early[0] && !early[1]};

  assign complete = early[0] ? start_complete[1] : start_complete[0];
  assign emit_mask = early[0] ? start_emit[15:8] : start_emit[7:0];
  assign multiple = early[0] ? start_multiple[1] : start_multiple[0];
  assign truncated = early[0] ? start_truncated[1] : start_truncated[0];
  assign emitting = early[0] ? start_emitting[1] : start_emitting[0];

  assign bound_passed = closed || (bound_valid && past_window(bound - head_key, coinc_win));

  assign decide = head_valid && settled && (complete || bound_passed) && (!emitting || result_free);

  // The opener behind the head is retired with it when its window is empty,
  // that is when the first single at or after its key is already past the
  // window. This lets the delayed side catch up after a burst of windows
  // closing together.
  assign next_empty = next_early[0] ? (!next_early[1] && next_beyond[1]) : next_beyond[0];
  assign retire_next = decide && next_valid && next_empty;

  always @(posedge clk) begin
    if (!rst_n || clear) pointer <= {POINTER_W{1'b0}};
    else pointer <= pointer + {{(POINTER_W - 2) {1'b0}}, step};
  end

  // The single taken in this cycle lands where the pointer will stand when
  // the buffer holds nothing beyond it.
  always @(posedge clk) begin
    if (take && (available == {{(POINTER_W - 2) {1'b0}}, step})) pointer_time_reg <= new_time;
    else if (step[1]) pointer_time_reg <= third_time;
    else if (step[0]) pointer_time_reg <= start_time[1];
  end

  // A MAX_ENERGY multiple is pushed with all its good followers, and the
  // shared tournament narrows them in the next cycle.
  assign richest_request = decide && emitting && multiple && (policy == `BCP_POLICY_MAX_ENERGY);

endmodule
