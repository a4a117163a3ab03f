`include "bcp_defs.vh"

module bcp_coinc_prompt #(
    parameter DEPTH     = 16,
    parameter POINTER_W = 5,
    parameter NEAR_W    = 16
) (
    input                             clk,
    input                             rst_n,
    input                             clear,
    input      [   `BCP_POLICY_W-1:0] policy,
    input      [      `BCP_WIN_W-1:0] coinc_win,
    input      [      `BCP_SEP_W-1:0] min_mod_sep,
    input                             take,
    input                             taken_before,
    input      [     `BCP_TIME_W-1:0] new_time,
    input      [    `BCP_GXTAL_W-1:0] new_gxtal,
    input      [   `BCP_ENERGY_W-1:0] new_energy,
    input      [       POINTER_W-1:0] write_pointer,
    input                             bound_valid,
    input      [     `BCP_TIME_W-1:0] bound,
    input                             closed,
    input      [    DEPTH*NEAR_W-1:0] slot_times,
    input      [DEPTH*`BCP_MOD_W-1:0] slot_modules,
    input      [           DEPTH-1:0] slot_openers,
    input      [           DEPTH-1:0] slot_repeats,
    input      [           DEPTH-1:0] slot_fars,
    output                            buffer_read,
    output     [       POINTER_W-2:0] buffer_row,
    input      [     `BCP_TIME_W-1:0] buffer_time,
    input      [    `BCP_GXTAL_W-1:0] buffer_gxtal,
    input      [   `BCP_ENERGY_W-1:0] buffer_energy,
    input                             result_free,
    input                             richest_busy,
    output reg [       POINTER_W-1:0] pointer,
    output                            present,
    output     [     `BCP_TIME_W-1:0] opener_time,
    output     [    `BCP_GXTAL_W-1:0] opener_gxtal,
    output     [   `BCP_ENERGY_W-1:0] opener_energy,
    output                            decide,
    output     [                 7:0] emit_mask,
    output                            multiple,
    output                            truncated,
    output                            richest_request
);

  localparam TIME_W = `BCP_TIME_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam INDEX_W = POINTER_W - 1;
  localparam EXAMINED = 8;
  localparam SPAN = EXAMINED + 1;

  function past_window;
    input [TIME_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      past_window = !distance[TIME_W-1] &&
          ((|distance[TIME_W-2:WIN_W]) || (distance[WIN_W-1:0] > window));
    end
  endfunction

  reg  [   TIME_W-1:0] opener_time_reg;
  reg  [  GXTAL_W-1:0] opener_gxtal_reg;
  reg  [ ENERGY_W-1:0] opener_energy_reg;
  wire [POINTER_W-1:0] available;
  wire [POINTER_W-1:0] visible;
  wire [POINTER_W-1:0] fill_offset;
  wire [     SPAN-1:0] examined_present;
  wire                 is_opener;
  wire                 settling;
  wire                 advance;
  wire [   NEAR_W-1:0] window_end;
  wire                 bound_passed;
  wire                 complete;
  wire                 emitting;
  wire                 richest_multiple;

  assign available     = write_pointer - pointer;
  assign fill_offset   = available - {{(POINTER_W - 1) {1'b0}}, advance};
  // The row written in the previous cycle still settles, so it is not
  // examined yet.
  assign visible       = available - {{(POINTER_W - 1) {1'b0}}, taken_before};
  assign present       = (visible != {POINTER_W{1'b0}});
  assign is_opener     = slot_openers[pointer[INDEX_W-1:0]];
  assign opener_time   = opener_time_reg;
  assign opener_gxtal  = opener_gxtal_reg;
  assign opener_energy = opener_energy_reg;

  // The next opener's full time, crystal and energy come from the buffer row
  // behind the pointer. A row written in the previous cycle cannot be read
  // yet, so the pointer waits one cycle for it.
  assign settling      = taken_before && (available == 2);
  assign buffer_read   = present && !settling;
  assign buffer_row    = pointer[INDEX_W-1:0] + 1'b1;

  genvar slot;
  generate
    for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_present
      localparam [POINTER_W-1:0] POSITION = slot + 1;
      assign examined_present[slot] = (POSITION < visible);
    end
  endgenerate

  always @(posedge clk) begin
    if (take && (fill_offset == {POINTER_W{1'b0}})) begin
      opener_time_reg   <= new_time;
      opener_gxtal_reg  <= new_gxtal;
      opener_energy_reg <= new_energy;
    end else if (advance) begin
      opener_time_reg   <= buffer_time;
      opener_gxtal_reg  <= buffer_gxtal;
      opener_energy_reg <= buffer_energy;
    end
  end

  assign window_end   = opener_time_reg[NEAR_W-1:0] + {{(NEAR_W - WIN_W) {1'b0}}, coinc_win};
  assign bound_passed = closed || (bound_valid && past_window(bound - opener_time_reg, coinc_win));

  bcp_coinc_examine #(
      .DEPTH     (DEPTH),
      .INDEX_W   (INDEX_W),
      .NEAR_W    (NEAR_W),
      .STARTS    (1),
      .OPENER_FAR(1)
  ) windows (
      .policy       (policy),
      .min_mod_sep  (min_mod_sep),
      .slot_times   (slot_times),
      .slot_modules (slot_modules),
      .slot_repeats (slot_repeats),
      .slot_fars    (slot_fars),
      .first        (buffer_row),
      .present      (examined_present),
      .start_near   (1'b1),
      .window_end   (window_end),
      .opener_module(opener_gxtal_reg[GXTAL_W-1-:MOD_W]),
      .bound_passed (bound_passed),
      .complete     (complete),
      .emit_mask    (emit_mask),
      .multiple     (multiple),
      .truncated    (truncated),
      .emitting     (emitting)
  );

  // A window without pairs takes no result slot, so it never waits for one.
  // A MAX_ENERGY multiple waits while the delayed side takes the shared
  // energy tournament.
  assign richest_multiple = emitting && multiple && (policy == `BCP_POLICY_MAX_ENERGY);
  assign decide = present && is_opener && complete && !settling &&
      (!emitting || result_free) && !(richest_multiple && richest_busy);
  assign richest_request = decide && richest_multiple;
  assign advance = present && !settling && (!is_opener || decide);

  always @(posedge clk) begin
    if (!rst_n || clear) pointer <= {POINTER_W{1'b0}};
    else if (advance) pointer <= pointer + 1'b1;
  end

endmodule
