`include "bcp_defs.vh"

module bcp_coinc_examine #(
    parameter DEPTH      = 16,
    parameter INDEX_W    = 4,
    parameter NEAR_W     = 16,
    parameter OPENER_FAR = 1,
    parameter RICHEST    = 1
) (
    input  [      `BCP_POLICY_W-1:0] policy,
    input  [         `BCP_SEP_W-1:0] min_mod_sep,
    input  [       DEPTH*NEAR_W-1:0] slot_times,
    input  [   DEPTH*`BCP_MOD_W-1:0] slot_modules,
    input  [              DEPTH-1:0] slot_repeats,
    input  [              DEPTH-1:0] slot_fars,
    input  [DEPTH*`BCP_ENERGY_W-1:0] slot_energies,
    input  [            INDEX_W-1:0] first,
    input  [                    8:0] present,
    input                            start_near,
    input  [             NEAR_W-1:0] window_end,
    input  [         `BCP_MOD_W-1:0] opener_module,
    input                            bound_passed,
    output                           complete,
    output [                    7:0] emit_mask,
    output                           multiple,
    output                           truncated,
    output                           emitting,
    output [    8*`BCP_ENERGY_W-1:0] examined_energy
);

  localparam MOD_W = `BCP_MOD_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam EXAMINED = 8;
  localparam SPAN = EXAMINED + 1;
  localparam [MOD_W-1:0] RING = `BCP_NUM_MOD;
  localparam [MOD_W-1:0] HALF_RING = `BCP_NUM_MOD / 2;

  // per slot word: {energy, far, repeat, good, within}
  localparam WITHIN_BIT = 0;
  localparam GOOD_BIT = 1;
  localparam REPEAT_BIT = 2;
  localparam FAR_BIT = 3;
  localparam FLAGS_W = 4;
  localparam SLOT_W = FLAGS_W + (RICHEST ? ENERGY_W : 0);

  function good_pair;
    input [MOD_W-1:0] first_module;
    input [MOD_W-1:0] second_module;
    input [SEP_W-1:0] separation_min;
    reg [MOD_W-1:0] separation;
    reg [MOD_W-1:0] ring_distance;
    begin
      separation = (first_module > second_module) ? first_module - second_module :
          second_module - first_module;
      ring_distance = (separation > HALF_RING) ? RING - separation : separation;
      good_pair = (separation != {MOD_W{1'b0}}) && (ring_distance >= {1'b0, separation_min});
    end
  endfunction

  wire [DEPTH*SLOT_W-1:0] slot_words;
  wire [ SPAN*SLOT_W-1:0] examined_words;
  wire [        SPAN-1:0] far_seen;
  wire [        SPAN-1:0] in_range;
  wire [    EXAMINED-1:0] examined_good;
  wire [    EXAMINED-1:0] examined_repeat;

  // Each row is compared where it sits and only the flags are rotated. The
  // 16-bit compare is exact because the rows before the first far flag lie
  // within nine steps of W of the opener.
  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_slot
      wire [ NEAR_W-1:0] margin = window_end - slot_times[row*NEAR_W+:NEAR_W];
      wire [FLAGS_W-1:0] flags;

      assign flags[WITHIN_BIT] = !margin[NEAR_W-1];
      assign flags[GOOD_BIT] = good_pair(
          slot_modules[row*MOD_W+:MOD_W], opener_module, min_mod_sep
      );
      assign flags[REPEAT_BIT] = slot_repeats[row];
      assign flags[FAR_BIT] = slot_fars[row];

      if (RICHEST) begin : g_energy
        assign slot_words[row*SLOT_W+:SLOT_W] = {slot_energies[row*ENERGY_W+:ENERGY_W], flags};
      end else begin : g_flags
        assign slot_words[row*SLOT_W+:SLOT_W] = flags;
      end
    end
  endgenerate

  bcp_coinc_rotate #(
      .DEPTH  (DEPTH),
      .INDEX_W(INDEX_W),
      .WIDTH  (SLOT_W),
      .OUTPUTS(SPAN)
  ) order (
      .rows   (slot_words),
      .first  (first),
      .rotated(examined_words)
  );

  genvar slot;
  generate
    for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_examined
      wire [SLOT_W-1:0] word = examined_words[slot*SLOT_W+:SLOT_W];

      if (slot == 0) begin : g_first
        assign far_seen[slot] = (OPENER_FAR != 0) && word[FAR_BIT];
      end else begin : g_later
        assign far_seen[slot] = far_seen[slot-1] | word[FAR_BIT];
      end

      assign in_range[slot] = start_near && !far_seen[slot] && word[WITHIN_BIT];

      if (slot < EXAMINED) begin : g_follower
        assign examined_good[slot]   = word[GOOD_BIT];
        assign examined_repeat[slot] = word[REPEAT_BIT];
        if (RICHEST) begin : g_energy
          assign examined_energy[slot*ENERGY_W+:ENERGY_W] = word[FLAGS_W+:ENERGY_W];
        end else begin : g_none
          assign examined_energy[slot*ENERGY_W+:ENERGY_W] = {ENERGY_W{1'b0}};
        end
      end
    end
  endgenerate

  bcp_coinc_window #(
      .RICHEST(RICHEST)
  ) decision (
      .policy           (policy),
      .bound_passed     (bound_passed),
      .examined_present (present),
      .examined_in_range(in_range),
      .examined_good    (examined_good),
      .examined_repeat  (examined_repeat),
      .examined_energy  (examined_energy),
      .complete         (complete),
      .emit_mask        (emit_mask),
      .multiple         (multiple),
      .truncated        (truncated),
      .emitting         (emitting)
  );

endmodule
