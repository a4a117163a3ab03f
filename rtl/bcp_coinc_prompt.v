`include "bcp_defs.vh"

module bcp_coinc_prompt #(
    parameter DEPTH     = 16,
    parameter POINTER_W = 5,
    parameter ENTRY_W   = 36
) (
    input                          clk,
    input                          rst_n,
    input                          clear,
    input      [`BCP_POLICY_W-1:0] policy,
    input      [   `BCP_WIN_W-1:0] coinc_win,
    input      [   `BCP_SEP_W-1:0] min_mod_sep,
    input                          take,
    input                          taken_before,
    input      [      ENTRY_W-1:0] new_entry,
    input      [  `BCP_TIME_W-1:0] new_time,
    input      [ `BCP_GXTAL_W-1:0] new_gxtal,
    input      [    POINTER_W-1:0] write_pointer,
    input                          bound_valid,
    input      [  `BCP_TIME_W-1:0] bound,
    input                          closed,
    output                         buffer_read,
    output     [    POINTER_W-2:0] buffer_row,
    input      [  `BCP_TIME_W-1:0] buffer_time,
    input      [ `BCP_GXTAL_W-1:0] buffer_gxtal,
    input                          result_free,
    output reg [    POINTER_W-1:0] pointer,
    output                         present,
    output     [  `BCP_TIME_W-1:0] opener_time,
    output     [ `BCP_GXTAL_W-1:0] opener_gxtal,
    output     [`BCP_ENERGY_W-1:0] opener_energy,
    output                         decide,
    output     [              7:0] emit_mask,
    output                         multiple,
    output                         truncated
);

  localparam TIME_W = `BCP_TIME_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam NEAR_W = 16;
  localparam EXAMINED = 8;
  localparam SPAN = EXAMINED + 2;
  localparam [MOD_W-1:0] RING = `BCP_NUM_MOD;
  localparam [MOD_W-1:0] HALF_RING = `BCP_NUM_MOD / 2;

  // narrow entry: {low time, module, energy, opener, repeat, far}
  localparam FAR_BIT = 0;
  localparam REPEAT_BIT = 1;
  localparam OPENER_BIT = 2;
  localparam ENERGY_LSB = 3;
  localparam MODULE_LSB = ENERGY_LSB + ENERGY_W;
  localparam TIME_LSB = MODULE_LSB + MOD_W;

  function past_window;
    input [TIME_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      past_window = !distance[TIME_W-1] &&
          ((|distance[TIME_W-2:WIN_W]) || (distance[WIN_W-1:0] > window));
    end
  endfunction

  function near_low;
    input [NEAR_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      near_low = ~|distance[NEAR_W-1:WIN_W] && (distance[WIN_W-1:0] <= window);
    end
  endfunction

  function good_pair;
    input [MOD_W-1:0] first;
    input [MOD_W-1:0] second;
    input [SEP_W-1:0] separation_min;
    reg [MOD_W-1:0] separation;
    reg [MOD_W-1:0] ring_distance;
    begin
      separation = (first > second) ? first - second : second - first;
      ring_distance = (separation > HALF_RING) ? RING - separation : separation;
      good_pair = (separation != {MOD_W{1'b0}}) && (ring_distance >= {1'b0, separation_min});
    end
  endfunction

  reg  [          ENTRY_W-1:0] entry_reg         [0:DEPTH-1];
  reg  [           TIME_W-1:0] opener_time_reg;
  reg  [          GXTAL_W-1:0] opener_gxtal_reg;
  wire [        POINTER_W-1:0] available;
  wire [        POINTER_W-1:0] fill_offset;
  wire [             SPAN-1:0] entry_present;
  wire                         is_opener;
  wire                         settling;
  wire                         advance;
  wire [           EXAMINED:0] examined_in_range;
  wire [         EXAMINED-1:0] examined_good;
  wire [         EXAMINED-1:0] examined_repeat;
  wire [EXAMINED*ENERGY_W-1:0] examined_energy;
  wire [           EXAMINED:0] far_seen;
  wire                         bound_passed;
  wire                         complete;

  assign available     = write_pointer - pointer;
  assign fill_offset   = available - {{(POINTER_W - 1) {1'b0}}, advance};
  assign present       = entry_present[0];
  assign is_opener     = entry_reg[0][OPENER_BIT];
  assign opener_time   = opener_time_reg;
  assign opener_gxtal  = opener_gxtal_reg;
  assign opener_energy = entry_reg[0][ENERGY_LSB+:ENERGY_W];

  // The next opener's full time and crystal come from the buffer row behind
  // the pointer. A row written in the previous cycle cannot be read yet, so
  // the pointer waits one cycle for it.
  assign settling      = taken_before && (available == 2);
  assign buffer_read   = present && !settling;
  assign buffer_row    = pointer[POINTER_W-2:0] + 1'b1;

  genvar slot;
  generate
    for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_present
      localparam [POINTER_W-1:0] POSITION = slot;
      assign entry_present[slot] = (POSITION < available);
    end

    // Every buffered single from the pointer on is held here, so the pointer
    // drives no wide read mux.
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [POINTER_W-1:0] POSITION = slot;

      always @(posedge clk) begin
        if (take && (fill_offset == POSITION)) entry_reg[slot] <= new_entry;
        else if (advance)
          entry_reg[slot] <= (slot == DEPTH - 1) ? {ENTRY_W{1'b0}} : entry_reg[(slot+1)%DEPTH];
      end
    end

    for (slot = 0; slot <= EXAMINED; slot = slot + 1) begin : g_examined
      wire [ENTRY_W-1:0] entry = entry_reg[slot+1];
      wire [ NEAR_W-1:0] distance = entry[TIME_LSB+:NEAR_W] - opener_time_reg[NEAR_W-1:0];

      if (slot == 0) begin : g_first
        assign far_seen[slot] = entry[FAR_BIT];
      end else begin : g_later
        assign far_seen[slot] = far_seen[slot-1] | entry[FAR_BIT];
      end

      assign examined_in_range[slot] = !far_seen[slot] && near_low(distance, coinc_win);

      if (slot < EXAMINED) begin : g_follower
        assign examined_good[slot] = good_pair(
            entry[MODULE_LSB+:MOD_W], opener_gxtal_reg[GXTAL_W-1-:MOD_W], min_mod_sep
        );
        assign examined_repeat[slot] = entry[REPEAT_BIT];
        assign examined_energy[slot*ENERGY_W+:ENERGY_W] = entry[ENERGY_LSB+:ENERGY_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (take && (fill_offset == {POINTER_W{1'b0}})) begin
      opener_time_reg  <= new_time;
      opener_gxtal_reg <= new_gxtal;
    end else if (advance) begin
      opener_time_reg  <= buffer_time;
      opener_gxtal_reg <= buffer_gxtal;
    end
  end

  assign bound_passed = closed || (bound_valid && past_window(bound - opener_time_reg, coinc_win));

  wire emitting;

  bcp_coinc_window decision (
      .policy           (policy),
      .bound_passed     (bound_passed),
      .examined_present (entry_present[SPAN-1:1]),
      .examined_in_range(examined_in_range),
      .examined_good    (examined_good),
      .examined_repeat  (examined_repeat),
      .examined_energy  (examined_energy),
      .complete         (complete),
      .emit_mask        (emit_mask),
      .multiple         (multiple),
      .truncated        (truncated),
      .emitting         (emitting)
  );

  // A window without pairs takes no result slot, so it never waits for one.
  assign decide  = present && is_opener && complete && !settling && (!emitting || result_free);
  assign advance = present && !settling && (!is_opener || decide);

  always @(posedge clk) begin
    if (!rst_n || clear) pointer <= {POINTER_W{1'b0}};
    else if (advance) pointer <= pointer + 1'b1;
  end

endmodule
