`include "bcp_defs.vh"

module bcp_coinc_examine #(
    parameter DEPTH      = 16,
    parameter INDEX_W    = 4,
    parameter NEAR_W     = 16,
    parameter STARTS     = 1,
    parameter OPENER_FAR = 1
) (
    input  [   `BCP_POLICY_W-1:0] policy,
    input  [      `BCP_SEP_W-1:0] min_mod_sep,
    input  [    DEPTH*NEAR_W-1:0] slot_times,
    input  [DEPTH*`BCP_MOD_W-1:0] slot_modules,
    input  [           DEPTH-1:0] slot_repeats,
    input  [           DEPTH-1:0] slot_fars,
    input  [         INDEX_W-1:0] first,
    input  [        STARTS*9-1:0] present,
    input  [          STARTS-1:0] start_near,
    input  [          NEAR_W-1:0] window_end,
    input  [      `BCP_MOD_W-1:0] opener_module,
    input  [          STARTS-1:0] bound_passed,
    output [          STARTS-1:0] complete,
    output [        STARTS*8-1:0] emit_mask,
    output [          STARTS-1:0] multiple,
    output [          STARTS-1:0] truncated,
    output [          STARTS-1:0] emitting
);

  localparam MOD_W = `BCP_MOD_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam EXAMINED = 8;
  localparam SPAN = EXAMINED + 1;
  localparam ROTATED = SPAN + STARTS - 1;
  localparam [MOD_W:0] RING = `BCP_NUM_MOD;
  localparam HALF = `BCP_NUM_MOD / 2;
  localparam [SEP_W-1:0] HALF_RING = HALF[SEP_W-1:0];

  // per slot flags: {far, repeat, good, within}
  localparam WITHIN_BIT = 0;
  localparam GOOD_BIT = 1;
  localparam REPEAT_BIT = 2;
  localparam FAR_BIT = 3;
  localparam FLAGS_W = 4;

  // The good modules form one arc of the ring, from the opener plus the
  // separation to the opener minus it. A separation of 0 still excludes the
  // opener's own module.
  wire [SEP_W-1:0] arc_separation;
  wire [  MOD_W:0] arc_low_sum;
  wire [  MOD_W:0] arc_high_sum;
  wire [MOD_W-1:0] arc_low;
  wire [MOD_W-1:0] arc_high;
  wire             arc_wraps;
  wire             arc_empty;

  assign arc_separation = (min_mod_sep == {SEP_W{1'b0}}) ? {{(SEP_W - 1) {1'b0}}, 1'b1} : min_mod_sep;
  assign arc_low_sum = {1'b0, opener_module} + {{(MOD_W + 1 - SEP_W) {1'b0}}, arc_separation};
  assign arc_high_sum = {1'b0, opener_module} + RING - {{(MOD_W + 1 - SEP_W) {1'b0}}, arc_separation};
  assign arc_low = (arc_low_sum >= RING) ? arc_low_sum[MOD_W-1:0] - RING[MOD_W-1:0] :
      arc_low_sum[MOD_W-1:0];
  assign arc_high = (arc_high_sum >= RING) ? arc_high_sum[MOD_W-1:0] - RING[MOD_W-1:0] :
      arc_high_sum[MOD_W-1:0];
  assign arc_wraps = (arc_low > arc_high);
  assign arc_empty = (min_mod_sep > HALF_RING);

  wire [  DEPTH*FLAGS_W-1:0] slot_flags;
  wire [ROTATED*FLAGS_W-1:0] examined_flags;

  // Each row is compared where it sits and only the flags are rotated. The
  // 16-bit compare is exact because the rows before the first far flag lie
  // within ten steps of W of the window start.
  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_slot
      wire [NEAR_W-1:0] margin = window_end - slot_times[row*NEAR_W+:NEAR_W];
      wire [ MOD_W-1:0] module_number = slot_modules[row*MOD_W+:MOD_W];
      wire              above_low = (module_number >= arc_low);
      wire              below_high = (module_number <= arc_high);

      assign slot_flags[row*FLAGS_W+WITHIN_BIT] = !margin[NEAR_W-1];
      assign slot_flags[row*FLAGS_W+GOOD_BIT] = !arc_empty &&
          (arc_wraps ? (above_low || below_high) : (above_low && below_high));
      assign slot_flags[row*FLAGS_W+REPEAT_BIT] = slot_repeats[row];
      assign slot_flags[row*FLAGS_W+FAR_BIT] = slot_fars[row];
    end
  endgenerate

  bcp_coinc_rotate #(
      .DEPTH  (DEPTH),
      .INDEX_W(INDEX_W),
      .WIDTH  (FLAGS_W),
      .OUTPUTS(ROTATED)
  ) order (
      .rows   (slot_flags),
      .first  (first),
      .rotated(examined_flags)
  );

  genvar start;
  genvar slot;
  generate
    for (start = 0; start < STARTS; start = start + 1) begin : g_start
      wire [    SPAN-1:0] far_seen;
      wire [    SPAN-1:0] in_range;
      wire [EXAMINED-1:0] examined_good;
      wire [EXAMINED-1:0] examined_repeat;

      for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_examined
        wire [FLAGS_W-1:0] flags = examined_flags[(start+slot)*FLAGS_W+:FLAGS_W];

        if (slot == 0) begin : g_first
          assign far_seen[slot] = (OPENER_FAR != 0) && flags[FAR_BIT];
        end else begin : g_later
          assign far_seen[slot] = far_seen[slot-1] | flags[FAR_BIT];
        end

        assign in_range[slot] = start_near[start] && !far_seen[slot] && flags[WITHIN_BIT];

        if (slot < EXAMINED) begin : g_follower
          assign examined_good[slot]   = flags[GOOD_BIT];
          assign examined_repeat[slot] = flags[REPEAT_BIT];
        end
      end

      bcp_coinc_window decision (
          .policy           (policy),
          .bound_passed     (bound_passed[start]),
          .examined_present (present[start*SPAN+:SPAN]),
          .examined_in_range(in_range),
          .examined_good    (examined_good),
          .examined_repeat  (examined_repeat),
          .complete         (complete[start]),
          .emit_mask        (emit_mask[start*EXAMINED+:EXAMINED]),
          .multiple         (multiple[start]),
          .truncated        (truncated[start]),
          .emitting         (emitting[start])
      );
    end
  endgenerate

endmodule
