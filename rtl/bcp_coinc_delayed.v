`include "bcp_defs.vh"

module bcp_coinc_delayed #(
    parameter DEPTH     = 16,
    parameter POINTER_W = 5,
    parameter ENTRY_W   = 51
) (
    input                          clk,
    input                          rst_n,
    input                          clear,
    input      [`BCP_POLICY_W-1:0] policy,
    input      [   `BCP_WIN_W-1:0] coinc_win,
    input      [   `BCP_SEP_W-1:0] min_mod_sep,
    input                          take,
    input      [      ENTRY_W-1:0] new_entry,
    input      [    POINTER_W-1:0] write_pointer,
    input                          bound_valid,
    input      [  `BCP_TIME_W-1:0] bound,
    input                          closed,
    input                          head_valid,
    input      [  `BCP_TIME_W-1:0] head_key,
    input      [   `BCP_MOD_W-1:0] head_module,
    input                          next_valid,
    input      [  `BCP_TIME_W-1:0] next_key,
    input                          delay_empty,
    input      [  `BCP_TIME_W-1:0] search_key,
    input                          result_free,
    output reg [    POINTER_W-1:0] pointer,
    output     [    POINTER_W-1:0] search_pointer,
    output                         decide,
    output                         retire_next,
    output reg [              7:0] emit_mask,
    output reg                     multiple,
    output reg                     truncated,
    output                         richest_due,
    output     [              7:0] richest_mask
);

  localparam TIME_W = `BCP_TIME_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam NEAR_W = 16;
  localparam EXAMINED = 8;
  localparam STARTS = 4;
  localparam SKIP_W = 3;
  localparam SPAN = STARTS + EXAMINED;
  localparam [MOD_W-1:0] RING = `BCP_NUM_MOD;
  localparam [MOD_W-1:0] HALF_RING = `BCP_NUM_MOD / 2;
  localparam [STARTS:0] NO_SKIP = 1;

  // entry: {time, module, energy, repeat, far}
  localparam FAR_BIT = 0;
  localparam REPEAT_BIT = 1;
  localparam ENERGY_LSB = 2;
  localparam MODULE_LSB = ENERGY_LSB + ENERGY_W;
  localparam TIME_LSB = MODULE_LSB + MOD_W;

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

  reg  [  ENTRY_W-1:0] entry_reg       [       0:DEPTH-1];
  wire [  ENTRY_W-1:0] view            [       0:DEPTH-1];
  reg  [     STARTS:0] skip_select;
  wire [  ENTRY_W-1:0] extended        [0:DEPTH+STARTS-1];
  wire [POINTER_W-1:0] available;
  wire [     SPAN-1:0] entry_present;
  wire [   TIME_W-1:0] step_limit;
  wire                 step_allowed;
  wire [   STARTS-1:0] early;
  reg  [   SKIP_W-1:0] skip;
  wire                 settled;
  wire [   STARTS-1:0] start_near;
  wire [     SPAN-1:0] low_near;
  wire [     SPAN-1:0] good;
  wire [   STARTS-1:0] start_complete;
  wire [ STARTS*8-1:0] start_emit;
  wire [   STARTS-1:0] start_multiple;
  wire [   STARTS-1:0] start_truncated;
  wire [   STARTS-1:0] start_emitting;
  reg                  complete;
  reg                  emitting;
  wire                 bound_passed;
  wire [   STARTS-1:0] next_early;
  wire [   STARTS-1:0] next_beyond;
  reg                  next_empty;

  assign available = write_pointer - pointer;

  // Without openers waiting, the next key is at least the bound.
  assign step_limit = delay_empty ? bound : search_key;
  assign step_allowed = !delay_empty || bound_valid;

  // Times rise in stream order, so the early candidates are a prefix.
  always @* begin : start_select
    integer start;
    skip = STARTS[SKIP_W-1:0];
    for (start = STARTS - 1; start >= 0; start = start - 1) begin
      if (!early[start]) skip = start[SKIP_W-1:0];
    end
  end

  always @* begin : skip_decode
    integer step;
    for (step = 0; step <= STARTS; step = step + 1) skip_select[step] = (skip == step[SKIP_W-1:0]);
  end

  assign settled = !skip[SKIP_W-1];
  assign search_pointer = pointer + {{(POINTER_W - SKIP_W) {1'b0}}, skip};

  // The pointer skips up to four singles before the search key in one cycle,
  // and the window may start at any of the first four, so a decision and the
  // skip share a cycle. Skipping one single a cycle was too slow behind a
  // cluster of openers.
  genvar slot;
  genvar start_slot;
  generate
    for (slot = 0; slot < DEPTH + STARTS; slot = slot + 1) begin : g_extended
      if (slot < DEPTH) begin : g_held
        assign extended[slot] = entry_reg[slot];
      end else begin : g_empty
        assign extended[slot] = {ENTRY_W{1'b0}};
      end
    end

    // The rows hold the singles from the last cycle's pointer on, and the
    // view moves them by that cycle's skip. The late skip then reaches only
    // the registered copies instead of every bit of the rows. Each row has a
    // copy to bound the select fanout, and keep stops synthesis from merging
    // the copies back into one.
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_shift
      localparam [POINTER_W-1:0] POSITION = slot;

      reg [ STARTS:0] lag_reg;
      reg [ENTRY_W-1:0] moved;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || clear) lag_reg <= NO_SKIP;
        else lag_reg <= skip_select;
      end

      always @* begin : move
        integer step;
        moved = {ENTRY_W{1'b0}};
        for (step = 0; step <= STARTS; step = step + 1) begin
          moved = moved | ({ENTRY_W{lag_reg[step]}} & extended[slot+step]);
        end
      end

      assign view[slot] = moved;

      always @(posedge clk) begin
        if (take && (available == POSITION)) entry_reg[slot] <= new_entry;
        else entry_reg[slot] <= moved;
      end
    end

    for (slot = 0; slot < STARTS; slot = slot + 1) begin : g_start_check
      wire [TIME_W-1:0] distance = view[slot][TIME_LSB+:TIME_W] - head_key;
      wire [TIME_W-1:0] next_distance = view[slot][TIME_LSB+:TIME_W] - next_key;

      assign early[slot] = entry_present[slot] && step_allowed && earlier(
          view[slot][TIME_LSB+:TIME_W], step_limit
      );
      assign start_near[slot] = ~|distance[TIME_W-1:WIN_W] && (distance[WIN_W-1:0] <= coinc_win);

      // One subtraction serves both tests, as the single is earlier than the
      // next key exactly when their difference is negative and not -2^31.
      assign next_early[slot] = entry_present[slot] && next_distance[TIME_W-1] &&
          (|next_distance[TIME_W-2:0]);
      assign next_beyond[slot] = entry_present[slot] && past_window(next_distance, coinc_win);
    end

    for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_candidate
      localparam [POINTER_W-1:0] POSITION = slot;
      wire [NEAR_W-1:0] distance = view[slot][TIME_LSB+:NEAR_W] - head_key[NEAR_W-1:0];

      assign entry_present[slot] = (POSITION < available);
      assign low_near[slot] = near_low(distance, coinc_win);
      assign good[slot] = good_pair(view[slot][MODULE_LSB+:MOD_W], head_module, min_mod_sep);
    end

    // one window per start
    for (start_slot = 0; start_slot < STARTS; start_slot = start_slot + 1) begin : g_start
      wire [    SPAN-1:0] far_seen;
      wire [  EXAMINED:0] present;
      wire [  EXAMINED:0] in_range;
      wire [EXAMINED-1:0] start_good;
      wire [EXAMINED-1:0] start_repeat;

      for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_far
        if (slot <= start_slot) begin : g_before
          assign far_seen[slot] = 1'b0;
        end else begin : g_after
          assign far_seen[slot] = far_seen[slot-1] | view[slot][FAR_BIT];
        end
      end

      for (slot = 0; slot <= EXAMINED; slot = slot + 1) begin : g_examined
        localparam ENTRY = start_slot + slot;
        assign present[slot]  = entry_present[ENTRY];
        assign in_range[slot] = start_near[start_slot] && !far_seen[ENTRY] && low_near[ENTRY];
        if (slot < EXAMINED) begin : g_follower
          assign start_good[slot] = good[ENTRY];
          assign start_repeat[slot] = view[ENTRY][REPEAT_BIT];
        end
      end

      bcp_coinc_window #(
          .RICHEST(0)
      ) decision (
          .policy           (policy),
          .bound_passed     (1'b0),
          .examined_present (present),
          .examined_in_range(in_range),
          .examined_good    (start_good),
          .examined_repeat  (start_repeat),
          .examined_energy  ({EXAMINED * ENERGY_W{1'b0}}),
          .complete         (start_complete[start_slot]),
          .emit_mask        (start_emit[start_slot*8+:8]),
          .multiple         (start_multiple[start_slot]),
          .truncated        (start_truncated[start_slot]),
          .emitting         (start_emitting[start_slot])
      );
    end
  endgenerate

  always @* begin : start_pick
    integer start;
    complete  = start_complete[0];
    emit_mask = start_emit[7:0];
    multiple  = start_multiple[0];
    truncated = start_truncated[0];
    emitting  = start_emitting[0];
    for (start = 1; start < STARTS; start = start + 1) begin
      if (skip == start[SKIP_W-1:0]) begin
        complete  = start_complete[start];
        emit_mask = start_emit[start*8+:8];
        multiple  = start_multiple[start];
        truncated = start_truncated[start];
        emitting  = start_emitting[start];
      end
    end
  end

  assign bound_passed = closed || (bound_valid && past_window(bound - head_key, coinc_win));

  assign decide = head_valid && settled && (complete || bound_passed) &&
      (!emitting || result_free);

  // The opener behind the head is retired with it when its window is empty,
  // that is when the first single at or after its key is already past the
  // window. One decision a cycle only matches the input rate, so this is what
  // lets the delayed side catch up after a burst of windows closing together.
  always @* begin : next_check
    integer start;
    next_empty = 1'b0;
    for (start = STARTS - 1; start >= 0; start = start - 1) begin
      if (!next_early[start]) next_empty = next_beyond[start];
    end
  end

  assign retire_next = decide && next_valid && next_empty;

  always @(posedge clk) begin
    if (!rst_n || clear) pointer <= {POINTER_W{1'b0}};
    else pointer <= search_pointer;
  end

  // A MAX_ENERGY multiple is pushed with all its good followers, and the
  // tournament runs in the next cycle on the first eight rows of the view,
  // which by then are the decided window's singles. This keeps the energy
  // comparisons out of the path from the delay buffer head to the results.
  reg  [         EXAMINED-1:0] candidates_reg;
  reg                          richest_due_reg;
  wire [EXAMINED*ENERGY_W-1:0] follower_energy;

  always @(posedge clk) begin
    if (!rst_n || clear) richest_due_reg <= 1'b0;
    else richest_due_reg <= decide && emitting && multiple && (policy == `BCP_POLICY_MAX_ENERGY);
  end

  always @(posedge clk) begin
    candidates_reg <= emit_mask;
  end

  generate
    for (slot = 0; slot < EXAMINED; slot = slot + 1) begin : g_follower_energy
      assign follower_energy[slot*ENERGY_W+:ENERGY_W] = view[slot][ENERGY_LSB+:ENERGY_W];
    end
  endgenerate

  bcp_coinc_richest tournament (
      .candidates(candidates_reg),
      .energies  (follower_energy),
      .richest   (richest_mask)
  );

  assign richest_due = richest_due_reg;

endmodule
