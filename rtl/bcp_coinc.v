`include "bcp_defs.vh"

module bcp_coinc (
    input                         clk,
    input                         rst_n,
    input  [`BCP_RUN_STATE_W-1:0] run_state,
    input  [      `BCP_WIN_W-1:0] coinc_win,
    input  [`BCP_DELAY_OFS_W-1:0] delay_ofs,
    input  [   `BCP_POLICY_W-1:0] policy,
    input  [      `BCP_SEP_W-1:0] min_mod_sep,
    input                         s_valid,
    input  [   `BCP_SINGLE_W-1:0] s_single,
    output                        s_ready,
    input  [     `BCP_TIME_W-1:0] s_bound,
    input                         s_bound_valid,
    input                         s_closed,
    input                         seed_valid,
    input  [   `BCP_COARSE_W-1:0] seed_coarse,
    input  [                 3:0] gate_in,
    output                        m_valid,
    output [     `BCP_WORD_W-1:0] m_token,
    input                         m_ready,
    output                        prompt_pair,
    output                        delayed_pair,
    output                        prompt_multiple,
    output                        delayed_multiple,
    output                        prompt_truncated,
    output                        delayed_truncated,
    output                        delay_overflow,
    output                        idle
);

  localparam TIME_W = `BCP_TIME_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam WORD_W = `BCP_WORD_W;
  localparam COARSE_W = `BCP_COARSE_W;
  localparam FINE_W = `BCP_FINE_W;
  localparam DT_W = `BCP_DT_W;
  localparam ABSOLUTE_W = COARSE_W + FINE_W;
  localparam DELAY_OFS_W = `BCP_DELAY_OFS_W;
  localparam RSB_DEPTH = 16;
  localparam RSB_INDEX_W = 4;
  localparam RSB_POINTER_W = 5;
  localparam HISTORY = 8;
  localparam EXAMINED = 8;
  localparam OFFSET_W = 3;
  localparam DELAY_W = TIME_W + GXTAL_W + ENERGY_W;
  localparam GATES = 4;
  localparam [RSB_POINTER_W-1:0] RSB_FULL_COUNT = RSB_DEPTH;
  localparam [COARSE_W-1:0] MARK_PERIOD = `BCP_MARK_PERIOD;
  localparam SINGLE_W = `BCP_SINGLE_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam POLICY_W = `BCP_POLICY_W;
  localparam [MOD_W-1:0] RING = `BCP_NUM_MOD;
  localparam [MOD_W-1:0] HALF_RING = `BCP_NUM_MOD / 2;
  localparam SPAN = EXAMINED + 2;
  localparam NEAR_W = 16;
  localparam STARTS = 4;
  localparam SKIP_W = 3;
  localparam DELAYED_SPAN = STARTS + EXAMINED;

  // recent single entry: {time, global crystal, energy, opener, repeat, far}
  localparam FAR_BIT = 0;
  localparam REPEAT_BIT = 1;
  localparam OPENER_BIT = 2;
  localparam ENERGY_LSB = 3;
  localparam GXTAL_LSB = ENERGY_LSB + ENERGY_W;
  localparam MODULE_LSB = GXTAL_LSB + GXTAL_W - MOD_W;
  localparam TIME_LSB = GXTAL_LSB + GXTAL_W;
  localparam ENTRY_W = TIME_LSB + TIME_W;

  // modular time helpers
  function earlier;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    reg [TIME_W-1:0] distance;
    begin
      distance = second - first;
      earlier  = (distance != {TIME_W{1'b0}}) && !distance[TIME_W-1];
    end
  endfunction

  // distance in (W, 2^31), for a later time against an earlier one
  function past_window;
    input [TIME_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      past_window = !distance[TIME_W-1] &&
          ((|distance[TIME_W-2:WIN_W]) || (distance[WIN_W-1:0] > window));
    end
  endfunction

  // list word of a pair, crystals in list order
  function [WORD_W-1:0] event_word;
    input delayed;
    input [GXTAL_W-1:0] opener_gxtal;
    input [ENERGY_W-1:0] opener_energy;
    input [DT_W-1:0] opener_time;
    input [GXTAL_W-1:0] follower_gxtal;
    input [ENERGY_W-1:0] follower_energy;
    input [DT_W-1:0] follower_time;
    reg [DT_W-1:0] dt;
    begin
      if (opener_gxtal < follower_gxtal) begin
        dt = follower_time - opener_time;
        event_word = {
          1'b0, delayed, opener_gxtal, follower_gxtal, dt, opener_energy, follower_energy
        };
      end else begin
        dt = opener_time - follower_time;
        event_word = {
          1'b0, delayed, follower_gxtal, opener_gxtal, dt, follower_energy, opener_energy
        };
      end
    end
  endfunction

  // module pair quality: different modules, ring distance at least the minimum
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

  // low time bits against the window, once the far flags have ruled out a long gap
  function near_low;
    input [NEAR_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      near_low = ~|distance[NEAR_W-1:WIN_W] && (distance[WIN_W-1:0] <= window);
    end
  endfunction

  // Settings are static during a run, so registered copies take the input
  // delay off the window and output paths.
  reg [DELAY_OFS_W-1:0] delay_offset_reg;
  reg [   POLICY_W-1:0] policy_reg;
  reg [      SEP_W-1:0] separation_reg;

  always @(posedge clk) begin
    delay_offset_reg <= delay_ofs;
    policy_reg       <= policy;
    separation_reg   <= min_mod_sep;
  end

  wire                run_active;
  wire                clear;
  wire                take;
  wire [  TIME_W-1:0] single_time;
  wire [ GXTAL_W-1:0] single_gxtal;
  wire [ENERGY_W-1:0] single_energy;
  wire [  TIME_W-1:0] delay_time;
  wire                single_window;

  assign run_active = (run_state != `BCP_STATE_IDLE);
  assign clear = !run_active;
  assign delay_time = {{(TIME_W - DELAY_OFS_W - FINE_W) {1'b0}}, delay_offset_reg, {FINE_W{1'b0}}};
  assign single_window = (policy_reg == `BCP_POLICY_KILL_MULTIPLES) ||
      (policy_reg == `BCP_POLICY_MAX_ENERGY);

  // input stage
  reg                      in_valid_reg;
  reg  [     SINGLE_W-1:0] in_single_reg;
  reg  [       TIME_W-1:0] in_bound_reg;
  reg                      in_bound_valid_reg;
  reg                      in_closed_reg;
  reg                      ready_reg;
  reg                      input_held_reg;
  wire                     input_take;
  wire [RSB_POINTER_W-1:0] input_pending;

  assign s_ready    = run_active && ready_reg;
  assign input_take = s_valid && s_ready;
  assign take       = in_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid_reg       <= 1'b0;
      in_bound_valid_reg <= 1'b0;
      in_closed_reg      <= 1'b0;
      input_held_reg     <= 1'b0;
    end else begin
      in_valid_reg       <= input_take;
      in_bound_valid_reg <= s_bound_valid;
      in_closed_reg      <= s_closed;
      input_held_reg     <= s_valid && !s_ready;
    end
  end

  always @(posedge clk) begin
    in_single_reg <= s_single;
    in_bound_reg  <= s_bound;
  end

  assign single_time   = in_single_reg[`BCP_SINGLE_TIME];
  assign single_gxtal  = in_single_reg[`BCP_SINGLE_GXTAL];
  assign single_energy = in_single_reg[`BCP_SINGLE_ENERGY];

  // stream bound, registered
  reg              bound_valid_reg;
  reg [TIME_W-1:0] bound_reg;
  reg              closed_reg;
  reg              closed_late_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bound_valid_reg <= 1'b0;
      closed_reg      <= 1'b0;
      closed_late_reg <= 1'b0;
    end else begin
      if (take || in_bound_valid_reg) bound_valid_reg <= 1'b1;
      closed_reg      <= in_closed_reg;
      closed_late_reg <= closed_reg;
    end
  end

  always @(posedge clk) begin
    if (take) bound_reg <= single_time;
    else if (in_bound_valid_reg) bound_reg <= in_bound_reg;
  end

  // recent singles buffer
  reg  [      ENTRY_W-1:0] rsb_entry_reg     [0:RSB_DEPTH-1];
  reg  [RSB_POINTER_W-1:0] write_pointer_reg;
  reg  [RSB_POINTER_W-1:0] free_pointer_reg;
  reg  [RSB_POINTER_W-1:0] free_pointer_next;
  wire [RSB_POINTER_W-1:0] rsb_count;
  wire                     rsb_empty;

  assign rsb_count = write_pointer_reg - free_pointer_reg;
  assign rsb_empty = (rsb_count == {RSB_POINTER_W{1'b0}});

  // Ready counts the single in the input stage and the one offered now
  // against the free pointer of the next cycle.
  assign input_pending = write_pointer_reg + {{(RSB_POINTER_W - 1) {1'b0}}, in_valid_reg} +
      {{(RSB_POINTER_W - 1) {1'b0}}, input_take} - free_pointer_next;

  always @(posedge clk) begin
    if (!rst_n || clear) ready_reg <= 1'b0;
    else ready_reg <= (input_pending < RSB_FULL_COUNT);
  end

  // repeat hits against the previous singles
  reg  [ TIME_W-1:0] history_time_reg  [0:HISTORY-1];
  reg  [GXTAL_W-1:0] history_gxtal_reg [0:HISTORY-1];
  reg  [HISTORY-1:0] history_valid_reg;
  wire [HISTORY-1:0] history_match;
  wire [HISTORY-1:0] history_expired;
  wire               repeat_hit;
  wire               far_step;

  genvar slot;
  genvar rival;
  genvar start_slot;
  generate
    for (slot = 0; slot < HISTORY; slot = slot + 1) begin : g_history
      wire [TIME_W-1:0] age = single_time - history_time_reg[slot];
      wire [TIME_W-1:0] bound_age = bound_reg - history_time_reg[slot];
      assign history_match[slot] = history_valid_reg[slot] &&
          (history_gxtal_reg[slot] == single_gxtal) &&
          ~|age[TIME_W-1:WIN_W] && (age[WIN_W-1:0] <= coinc_win);
      assign history_expired[slot] = bound_valid_reg && past_window(bound_age, coinc_win);
    end
  endgenerate

  assign repeat_hit = |history_match;

  // A single more than W after the one before it cannot be in a window that
  // opens before it, so the window compares only need the low time bits.
  assign far_step = !history_valid_reg[0] || past_window(
      single_time - history_time_reg[0], coinc_win
  );

  integer history_entry;

  // Entries age out once the bound passes them by W, so a long gap cannot
  // alias a distant single into the window.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      history_valid_reg <= {HISTORY{1'b0}};
    end else if (take) begin
      history_valid_reg <= {history_valid_reg[HISTORY-2:0] & ~history_expired[HISTORY-2:0], 1'b1};
    end else begin
      history_valid_reg <= history_valid_reg & ~history_expired;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      history_time_reg[0]  <= single_time;
      history_gxtal_reg[0] <= single_gxtal;
      for (history_entry = 1; history_entry < HISTORY; history_entry = history_entry + 1) begin
        history_time_reg[history_entry]  <= history_time_reg[history_entry-1];
        history_gxtal_reg[history_entry] <= history_gxtal_reg[history_entry-1];
      end
    end
  end

  // openers
  reg               last_prompt_valid_reg;
  reg  [TIME_W-1:0] last_prompt_time_reg;
  reg               last_delayed_valid_reg;
  reg  [TIME_W-1:0] last_delayed_time_reg;
  wire              prompt_opener;
  wire              delayed_candidate;
  wire              delay_push;
  wire              delay_full;
  wire              delay_empty;
  wire              last_prompt_expired;
  wire              last_delayed_expired;

  assign prompt_opener = !repeat_hit && (!single_window || !last_prompt_valid_reg || past_window(
      single_time - last_prompt_time_reg, coinc_win
  ));
  assign delayed_candidate = !repeat_hit && (!single_window || !last_delayed_valid_reg ||
      past_window(
      single_time - last_delayed_time_reg, coinc_win
  ));
  assign delay_push = take && delayed_candidate && !delay_full;

  // A last opener stops counting once the bound is W past it. Without the
  // valid bit a gap of more than 2^31 LSB would alias it forward.
  assign last_prompt_expired = bound_valid_reg && past_window(
      bound_reg - last_prompt_time_reg, coinc_win
  );
  assign last_delayed_expired = bound_valid_reg && past_window(
      bound_reg - last_delayed_time_reg, coinc_win
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      last_prompt_valid_reg  <= 1'b0;
      last_delayed_valid_reg <= 1'b0;
    end else begin
      if (take && prompt_opener) last_prompt_valid_reg <= 1'b1;
      else if (last_prompt_expired) last_prompt_valid_reg <= 1'b0;
      if (delay_push) last_delayed_valid_reg <= 1'b1;
      else if (last_delayed_expired) last_delayed_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take && prompt_opener) last_prompt_time_reg <= single_time;
    if (delay_push) last_delayed_time_reg <= single_time;
  end

  wire [ENTRY_W-1:0] new_entry;

  assign new_entry = {
    single_time, single_gxtal, single_energy, prompt_opener, repeat_hit, far_step
  };

  always @(posedge clk) begin
    if (take) rsb_entry_reg[write_pointer_reg[RSB_INDEX_W-1:0]] <= new_entry;
  end

  // delay buffer of delayed openers {key, crystal, energy}
  wire                delay_head_valid;
  wire [ DELAY_W-1:0] delay_head;
  wire                delay_pop;
  wire [  TIME_W-1:0] delay_head_key;
  wire [ GXTAL_W-1:0] delay_head_gxtal;
  wire [ENERGY_W-1:0] delay_head_energy;
  reg  [  TIME_W-1:0] delay_floor_reg;
  wire [  TIME_W-1:0] search_key;

  bcp_coinc_delay #(
      .DEPTH(128),
      .WIDTH(DELAY_W)
  ) delay_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (delay_push),
      .push_data ({single_time + delay_time, single_gxtal, single_energy}),
      .full      (delay_full),
      .empty     (delay_empty),
      .head_valid(delay_head_valid),
      .head_data (delay_head),
      .pop       (delay_pop)
  );

  assign delay_head_key    = delay_head[DELAY_W-1-:TIME_W];
  assign delay_head_gxtal  = delay_head[GXTAL_W+ENERGY_W-1-:GXTAL_W];
  assign delay_head_energy = delay_head[ENERGY_W-1:0];

  // The floor is a key no later than the oldest one waiting, for the cycles
  // in which the prefetched head has not arrived yet.
  always @(posedge clk) begin
    if (delay_pop) delay_floor_reg <= delay_head_key;
    else if (delay_push && delay_empty) delay_floor_reg <= single_time + delay_time;
  end

  assign search_key = delay_head_valid ? delay_head_key : delay_floor_reg;

  // Prompt candidates: the entries from the prompt pointer on, kept in a shift
  // register so that the window compares start from flops.
  reg  [          ENTRY_W-1:0] prompt_entry_reg         [0:RSB_DEPTH-1];
  reg  [    RSB_POINTER_W-1:0] prompt_pointer_reg;
  wire [    RSB_POINTER_W-1:0] prompt_available;
  wire [    RSB_POINTER_W-1:0] prompt_fill_offset;
  wire                         prompt_present;
  wire [           TIME_W-1:0] prompt_time;
  wire [          GXTAL_W-1:0] prompt_gxtal;
  wire [         ENERGY_W-1:0] prompt_energy;
  wire                         prompt_is_opener;
  wire [             SPAN-1:0] prompt_entry_present;
  wire [           EXAMINED:0] prompt_examined_in_range;
  wire [         EXAMINED-1:0] prompt_examined_good;
  wire [         EXAMINED-1:0] prompt_examined_repeat;
  wire [EXAMINED*EXAMINED-1:0] prompt_examined_beats;
  wire [           EXAMINED:0] prompt_far_seen;
  wire                         prompt_bound_passed;
  wire                         prompt_complete;
  wire [         EXAMINED-1:0] prompt_emit;
  wire                         prompt_multiple_window;
  wire                         prompt_truncated_window;
  wire                         prompt_advance;

  assign prompt_available   = write_pointer_reg - prompt_pointer_reg;
  assign prompt_fill_offset = prompt_available - {{(RSB_POINTER_W - 1) {1'b0}}, prompt_advance};
  assign prompt_present     = prompt_entry_present[0];
  assign prompt_time        = prompt_entry_reg[0][TIME_LSB+:TIME_W];
  assign prompt_gxtal       = prompt_entry_reg[0][GXTAL_LSB+:GXTAL_W];
  assign prompt_energy      = prompt_entry_reg[0][ENERGY_LSB+:ENERGY_W];
  assign prompt_is_opener   = prompt_entry_reg[0][OPENER_BIT];

  generate
    for (slot = 0; slot < SPAN; slot = slot + 1) begin : g_prompt_present
      localparam [RSB_POINTER_W-1:0] POSITION = slot;
      assign prompt_entry_present[slot] = (POSITION < prompt_available);
    end

    // The register holds every buffered single from the prompt pointer on, so
    // the pointer drives no wide read mux.
    for (slot = 0; slot < RSB_DEPTH; slot = slot + 1) begin : g_prompt_entry
      localparam [RSB_POINTER_W-1:0] POSITION = slot;

      always @(posedge clk) begin
        if (take && (prompt_fill_offset == POSITION)) prompt_entry_reg[slot] <= new_entry;
        else if (prompt_advance)
          prompt_entry_reg[slot] <= (slot == RSB_DEPTH - 1) ? {ENTRY_W{1'b0}} :
              prompt_entry_reg[(slot+1)%RSB_DEPTH];
      end
    end

    for (slot = 0; slot <= EXAMINED; slot = slot + 1) begin : g_prompt_examined
      wire [ENTRY_W-1:0] entry = prompt_entry_reg[slot+1];
      wire [ NEAR_W-1:0] distance = entry[TIME_LSB+:NEAR_W] - prompt_time[NEAR_W-1:0];
      if (slot == 0) begin : g_first
        assign prompt_far_seen[slot] = entry[FAR_BIT];
      end else begin : g_later
        assign prompt_far_seen[slot] = prompt_far_seen[slot-1] | entry[FAR_BIT];
      end
      assign prompt_examined_in_range[slot] = !prompt_far_seen[slot] && near_low(
          distance, coinc_win
      );
      if (slot < EXAMINED) begin : g_follower
        assign prompt_examined_good[slot] = good_pair(
            entry[MODULE_LSB+:MOD_W], prompt_gxtal[GXTAL_W-1-:MOD_W], separation_reg
        );
        assign prompt_examined_repeat[slot] = entry[REPEAT_BIT];
        for (rival = 0; rival < EXAMINED; rival = rival + 1) begin : g_beats
          if (rival == slot) begin : g_self
            assign prompt_examined_beats[slot*EXAMINED+rival] = 1'b1;
          end else if (rival > slot) begin : g_later_rival
            assign prompt_examined_beats[slot*EXAMINED+rival] = (entry[ENERGY_LSB+:ENERGY_W] >=
                prompt_entry_reg[rival+1][ENERGY_LSB+:ENERGY_W]);
          end else begin : g_earlier_rival
            assign prompt_examined_beats[slot*EXAMINED+rival] =
                !prompt_examined_beats[rival*EXAMINED+slot];
          end
        end
      end
    end
  endgenerate

  assign prompt_bound_passed = closed_reg || (bound_valid_reg && past_window(
      bound_reg - prompt_time, coinc_win
  ));

  bcp_coinc_window prompt_window (
      .policy           (policy_reg),
      .bound_passed     (prompt_bound_passed),
      .examined_present (prompt_entry_present[SPAN-1:1]),
      .examined_in_range(prompt_examined_in_range),
      .examined_good    (prompt_examined_good),
      .examined_repeat  (prompt_examined_repeat),
      .examined_beats   (prompt_examined_beats),
      .complete         (prompt_complete),
      .emit_mask        (prompt_emit),
      .multiple         (prompt_multiple_window),
      .truncated        (prompt_truncated_window)
  );

  // Delayed candidates: a shift register from the delayed pointer. The pointer
  // skips up to STARTS singles before the search key in one cycle, and the
  // window may start at any of the first STARTS candidates, so a decision and
  // the skip share a cycle. Skipping one single a cycle was too slow behind a
  // cluster of openers.
  reg  [                  ENTRY_W-1:0] delayed_entry_reg         [       0:RSB_DEPTH-1];
  wire [                  ENTRY_W-1:0] delayed_extended          [0:RSB_DEPTH+STARTS-1];
  reg  [            RSB_POINTER_W-1:0] delayed_pointer_reg;
  wire [            RSB_POINTER_W-1:0] delayed_available;
  wire [            RSB_POINTER_W-1:0] delayed_fill_offset;
  wire [             DELAYED_SPAN-1:0] delayed_entry_present;
  wire [                   TIME_W-1:0] step_limit;
  wire                                 step_allowed;
  wire [                   STARTS-1:0] delayed_early;
  reg  [                   SKIP_W-1:0] delayed_skip;
  wire                                 delayed_settled;
  wire [                   STARTS-1:0] delayed_start_near;
  wire [             DELAYED_SPAN-1:0] delayed_low_near;
  wire [             DELAYED_SPAN-1:0] delayed_good;
  wire [DELAYED_SPAN*DELAYED_SPAN-1:0] delayed_beats;
  wire [      STARTS*(EXAMINED+1)-1:0] start_present;
  wire [      STARTS*(EXAMINED+1)-1:0] start_in_range;
  wire [          STARTS*EXAMINED-1:0] start_good;
  wire [          STARTS*EXAMINED-1:0] start_repeat;
  wire [ STARTS*EXAMINED*EXAMINED-1:0] start_beats;
  reg  [                   EXAMINED:0] delayed_examined_present;
  reg  [                   EXAMINED:0] delayed_examined_in_range;
  reg  [                 EXAMINED-1:0] delayed_examined_good;
  reg  [                 EXAMINED-1:0] delayed_examined_repeat;
  reg  [        EXAMINED*EXAMINED-1:0] delayed_examined_beats;
  wire [            RSB_POINTER_W-1:0] search_pointer;
  wire                                 delayed_bound_passed;
  wire                                 delayed_complete;
  wire [                 EXAMINED-1:0] delayed_emit;
  wire                                 delayed_multiple_window;
  wire                                 delayed_truncated_window;

  assign delayed_available = write_pointer_reg - delayed_pointer_reg;
  assign delayed_fill_offset = delayed_available - {{(RSB_POINTER_W - SKIP_W) {1'b0}}, delayed_skip};

  // Without openers waiting, the next key is at least the bound.
  assign step_limit = delay_empty ? bound_reg : search_key;
  assign step_allowed = !delay_empty || bound_valid_reg;

  // Times rise in stream order, so the early candidates are a prefix.
  always @* begin : delayed_start_select
    integer start;
    start = 0;
    delayed_skip = STARTS[SKIP_W-1:0];
    for (start = STARTS - 1; start >= 0; start = start - 1) begin
      if (!delayed_early[start]) delayed_skip = start[SKIP_W-1:0];
    end
  end

  assign delayed_settled = !delayed_skip[SKIP_W-1];
  assign search_pointer  = delayed_pointer_reg + {{(RSB_POINTER_W - SKIP_W) {1'b0}}, delayed_skip};

  generate
    // The register holds every buffered single from the delayed pointer on, so
    // it never reads the buffer and the pointer drives no wide read mux.
    for (slot = 0; slot < RSB_DEPTH + STARTS; slot = slot + 1) begin : g_delayed_extended
      if (slot < RSB_DEPTH) begin : g_held
        assign delayed_extended[slot] = delayed_entry_reg[slot];
      end else begin : g_empty
        assign delayed_extended[slot] = {ENTRY_W{1'b0}};
      end
    end

    for (slot = 0; slot < RSB_DEPTH; slot = slot + 1) begin : g_delayed_shift
      localparam [RSB_POINTER_W-1:0] POSITION = slot;

      // one constant index per skip, to keep the shift a 5:1 mux
      wire [ENTRY_W-1:0] shifted =
          (delayed_skip == 3'd0) ? delayed_extended[slot] :
          (delayed_skip == 3'd1) ? delayed_extended[slot+1] :
          (delayed_skip == 3'd2) ? delayed_extended[slot+2] :
          (delayed_skip == 3'd3) ? delayed_extended[slot+3] : delayed_extended[slot+4];

      always @(posedge clk) begin
        if (take && (delayed_fill_offset == POSITION)) delayed_entry_reg[slot] <= new_entry;
        else delayed_entry_reg[slot] <= shifted;
      end
    end

    for (slot = 0; slot < STARTS; slot = slot + 1) begin : g_delayed_start
      wire [TIME_W-1:0] distance = delayed_entry_reg[slot][TIME_LSB+:TIME_W] - delay_head_key;
      assign delayed_early[slot] = delayed_entry_present[slot] && step_allowed && earlier(
          delayed_entry_reg[slot][TIME_LSB+:TIME_W], step_limit
      );
      assign delayed_start_near[slot] = ~|distance[TIME_W-1:WIN_W] &&
          (distance[WIN_W-1:0] <= coinc_win);
    end

    for (slot = 0; slot < DELAYED_SPAN; slot = slot + 1) begin : g_delayed_entry
      localparam [RSB_POINTER_W-1:0] POSITION = slot;
      wire [NEAR_W-1:0] low_time = delayed_entry_reg[slot][TIME_LSB+:NEAR_W];
      wire [ MOD_W-1:0] module_number = delayed_entry_reg[slot][MODULE_LSB+:MOD_W];
      wire [NEAR_W-1:0] distance = low_time - delay_head_key[NEAR_W-1:0];

      assign delayed_entry_present[slot] = (POSITION < delayed_available);
      assign delayed_low_near[slot] = near_low(distance, coinc_win);
      assign delayed_good[slot] = good_pair(
          module_number, delay_head_gxtal[GXTAL_W-1-:MOD_W], separation_reg
      );
      for (rival = 0; rival < DELAYED_SPAN; rival = rival + 1) begin : g_beats
        if (rival == slot) begin : g_self
          assign delayed_beats[slot*DELAYED_SPAN+rival] = 1'b1;
        end else if (rival > slot) begin : g_later_rival
          assign delayed_beats[slot*DELAYED_SPAN+rival] =
              (delayed_entry_reg[slot][ENERGY_LSB+:ENERGY_W] >=
               delayed_entry_reg[rival][ENERGY_LSB+:ENERGY_W]);
        end else begin : g_earlier_rival
          assign delayed_beats[slot*DELAYED_SPAN+rival] = !delayed_beats[rival*DELAYED_SPAN+slot];
        end
      end
    end

    // window candidates for every start
    for (start_slot = 0; start_slot < STARTS; start_slot = start_slot + 1) begin : g_start
      wire [DELAYED_SPAN-1:0] far_seen;
      for (slot = 0; slot < DELAYED_SPAN; slot = slot + 1) begin : g_far
        if (slot <= start_slot) begin : g_before
          assign far_seen[slot] = 1'b0;
        end else begin : g_after
          assign far_seen[slot] = far_seen[slot-1] | delayed_entry_reg[slot][FAR_BIT];
        end
      end
      for (slot = 0; slot <= EXAMINED; slot = slot + 1) begin : g_examined
        localparam ENTRY = start_slot + slot;
        localparam BIT = start_slot * (EXAMINED + 1) + slot;
        assign start_present[BIT] = delayed_entry_present[ENTRY];
        assign start_in_range[BIT] = delayed_start_near[start_slot] && !far_seen[ENTRY] &&
            delayed_low_near[ENTRY];
        if (slot < EXAMINED) begin : g_follower
          assign start_good[start_slot*EXAMINED+slot]   = delayed_good[ENTRY];
          assign start_repeat[start_slot*EXAMINED+slot] = delayed_entry_reg[ENTRY][REPEAT_BIT];
          for (rival = 0; rival < EXAMINED; rival = rival + 1) begin : g_beats
            assign start_beats[(start_slot*EXAMINED+slot)*EXAMINED+rival] =
                delayed_beats[ENTRY*DELAYED_SPAN+start_slot+rival];
          end
        end
      end
    end
  endgenerate

  always @* begin : delayed_start_pick
    integer start;
    start                     = 0;
    delayed_examined_present  = start_present[0+:EXAMINED+1];
    delayed_examined_in_range = start_in_range[0+:EXAMINED+1];
    delayed_examined_good     = start_good[0+:EXAMINED];
    delayed_examined_repeat   = start_repeat[0+:EXAMINED];
    delayed_examined_beats    = start_beats[0+:EXAMINED*EXAMINED];
    for (start = 1; start < STARTS; start = start + 1) begin
      if (delayed_skip == start[SKIP_W-1:0]) begin
        delayed_examined_present  = start_present[start*(EXAMINED+1)+:EXAMINED+1];
        delayed_examined_in_range = start_in_range[start*(EXAMINED+1)+:EXAMINED+1];
        delayed_examined_good     = start_good[start*EXAMINED+:EXAMINED];
        delayed_examined_repeat   = start_repeat[start*EXAMINED+:EXAMINED];
        delayed_examined_beats    = start_beats[start*EXAMINED*EXAMINED+:EXAMINED*EXAMINED];
      end
    end
  end

  assign delayed_bound_passed = closed_reg || (bound_valid_reg && past_window(
      bound_reg - delay_head_key, coinc_win
  ));

  bcp_coinc_window delayed_window (
      .policy           (policy_reg),
      .bound_passed     (delayed_bound_passed),
      .examined_present (delayed_examined_present),
      .examined_in_range(delayed_examined_in_range),
      .examined_good    (delayed_examined_good),
      .examined_repeat  (delayed_examined_repeat),
      .examined_beats   (delayed_examined_beats),
      .complete         (delayed_complete),
      .emit_mask        (delayed_emit),
      .multiple         (delayed_multiple_window),
      .truncated        (delayed_truncated_window)
  );

  // result queues: opener, base of the examined singles, pairs to emit
  wire                     prompt_result_valid;
  wire [RSB_POINTER_W-1:0] prompt_result_base;
  wire [     OFFSET_W-1:0] prompt_pick;
  wire [       TIME_W-1:0] prompt_result_key;
  wire [      GXTAL_W-1:0] prompt_result_gxtal;
  wire [     ENERGY_W-1:0] prompt_result_energy;
  wire                     delayed_result_valid;
  wire [RSB_POINTER_W-1:0] delayed_result_base;
  wire [     OFFSET_W-1:0] delayed_pick;
  wire [       TIME_W-1:0] delayed_result_key;
  wire [      GXTAL_W-1:0] delayed_result_gxtal;
  wire [     ENERGY_W-1:0] delayed_result_energy;
  wire                     prompt_result_free;
  wire                     delayed_result_free;
  wire                     prompt_decide;
  wire                     delayed_decide;
  wire                     prompt_take;
  wire                     delayed_take;

  // A window without pairs takes no result slot, so it never waits for one.
  assign prompt_decide = prompt_present && prompt_is_opener && prompt_complete &&
      (~|prompt_emit || prompt_result_free);
  assign prompt_advance = prompt_present && (!prompt_is_opener || prompt_decide);
  assign delayed_decide = delay_head_valid && delayed_settled && delayed_complete &&
      (~|delayed_emit || delayed_result_free);
  assign delay_pop = delayed_decide;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prompt_pointer_reg  <= {RSB_POINTER_W{1'b0}};
      delayed_pointer_reg <= {RSB_POINTER_W{1'b0}};
    end else begin
      if (prompt_advance) prompt_pointer_reg <= prompt_pointer_reg + 1'b1;
      delayed_pointer_reg <= search_pointer;
    end
  end

  bcp_coinc_result #(
      .POINTER_W(RSB_POINTER_W),
      .EXAMINED (EXAMINED)
  ) prompt_results (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .push       (prompt_decide && |prompt_emit),
      .push_base  (prompt_pointer_reg),
      .push_mask  (prompt_emit),
      .push_key   (prompt_time),
      .push_gxtal (prompt_gxtal),
      .push_energy(prompt_energy),
      .take       (prompt_take),
      .free       (prompt_result_free),
      .head_valid (prompt_result_valid),
      .head_base  (prompt_result_base),
      .head_pick  (prompt_pick),
      .head_key   (prompt_result_key),
      .head_gxtal (prompt_result_gxtal),
      .head_energy(prompt_result_energy)
  );

  bcp_coinc_result #(
      .POINTER_W(RSB_POINTER_W),
      .EXAMINED (EXAMINED)
  ) delayed_results (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .push       (delayed_decide && |delayed_emit),
      .push_base  (search_pointer),
      .push_mask  (delayed_emit),
      .push_key   (delay_head_key),
      .push_gxtal (delay_head_gxtal),
      .push_energy(delay_head_energy),
      .take       (delayed_take),
      .free       (delayed_result_free),
      .head_valid (delayed_result_valid),
      .head_base  (delayed_result_base),
      .head_pick  (delayed_pick),
      .head_key   (delayed_result_key),
      .head_gxtal (delayed_result_gxtal),
      .head_energy(delayed_result_energy)
  );

  // freeing: keep everything from the oldest pointer still in use
  reg [RSB_POINTER_W-1:0] keep_offset;

  always @* begin
    keep_offset = prompt_pointer_reg - free_pointer_reg;
    if (prompt_result_valid && (prompt_result_base - free_pointer_reg < keep_offset))
      keep_offset = prompt_result_base - free_pointer_reg;
    if (delayed_result_valid && (delayed_result_base - free_pointer_reg < keep_offset))
      keep_offset = delayed_result_base - free_pointer_reg;
    if (delayed_pointer_reg - free_pointer_reg < keep_offset)
      keep_offset = delayed_pointer_reg - free_pointer_reg;
    free_pointer_next = free_pointer_reg + keep_offset;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_pointer_reg <= {RSB_POINTER_W{1'b0}};
      free_pointer_reg  <= {RSB_POINTER_W{1'b0}};
    end else begin
      if (take) write_pointer_reg <= write_pointer_reg + 1'b1;
      free_pointer_reg <= free_pointer_next;
    end
  end

  // next pair of each result
  wire [RSB_INDEX_W-1:0] prompt_follower_index;
  wire [RSB_INDEX_W-1:0] delayed_follower_index;
  wire [    GXTAL_W-1:0] prompt_follower_gxtal;
  wire [   ENERGY_W-1:0] prompt_follower_energy;
  wire [       DT_W-1:0] prompt_follower_time;
  wire [    GXTAL_W-1:0] delayed_follower_gxtal;
  wire [   ENERGY_W-1:0] delayed_follower_energy;
  wire [       DT_W-1:0] delayed_follower_time;
  wire [     WORD_W-1:0] prompt_word;
  wire [     WORD_W-1:0] delayed_word;

  assign prompt_follower_index = prompt_result_base[RSB_INDEX_W-1:0] +
      {{(RSB_INDEX_W - OFFSET_W) {1'b0}}, prompt_pick} + 1'b1;
  assign delayed_follower_index = delayed_result_base[RSB_INDEX_W-1:0] +
      {{(RSB_INDEX_W - OFFSET_W) {1'b0}}, delayed_pick};

  assign prompt_follower_gxtal = rsb_entry_reg[prompt_follower_index][GXTAL_LSB+:GXTAL_W];
  assign prompt_follower_energy = rsb_entry_reg[prompt_follower_index][ENERGY_LSB+:ENERGY_W];
  assign prompt_follower_time = rsb_entry_reg[prompt_follower_index][TIME_LSB+:DT_W];
  assign delayed_follower_gxtal = rsb_entry_reg[delayed_follower_index][GXTAL_LSB+:GXTAL_W];
  assign delayed_follower_energy = rsb_entry_reg[delayed_follower_index][ENERGY_LSB+:ENERGY_W];
  assign delayed_follower_time = rsb_entry_reg[delayed_follower_index][TIME_LSB+:DT_W];

  assign prompt_word = event_word(
      1'b0,
      prompt_result_gxtal,
      prompt_result_energy,
      prompt_result_key[DT_W-1:0],
      prompt_follower_gxtal,
      prompt_follower_energy,
      prompt_follower_time
  );
  assign delayed_word = event_word(
      1'b1,
      delayed_result_gxtal,
      delayed_result_energy,
      delayed_result_key[DT_W-1:0],
      delayed_follower_gxtal,
      delayed_follower_energy,
      delayed_follower_time
  );

  // seed, unwrapped stream time and marks
  reg                   seeded_reg;
  reg                   bound_seen_reg;
  reg  [ABSOLUTE_W-1:0] unwrapped_reg;
  reg  [    TIME_W-1:0] unwrapped_reference_reg;
  reg  [  COARSE_W-1:0] next_mark_reg;
  wire [    TIME_W-1:0] bound_step;
  wire [ABSOLUTE_W-1:0] mark_lead;
  wire [    TIME_W-1:0] mark_key;
  wire                  mark_due;
  wire                  mark_alive;
  wire                  mark_take;
  wire [    WORD_W-1:0] mark_word;

  assign bound_step = bound_reg - unwrapped_reference_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      seeded_reg     <= 1'b0;
      bound_seen_reg <= 1'b0;
    end else if (seed_valid) begin
      seeded_reg <= 1'b1;
    end else if (seeded_reg && bound_valid_reg) begin
      bound_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (seed_valid) begin
      unwrapped_reg           <= {seed_coarse, {FINE_W{1'b0}}};
      unwrapped_reference_reg <= {seed_coarse[TIME_W-FINE_W-1:0], {FINE_W{1'b0}}};
    end else if (seeded_reg && bound_valid_reg) begin
      unwrapped_reg <= unwrapped_reg + {{(ABSOLUTE_W - TIME_W) {bound_step[TIME_W-1]}}, bound_step};
      unwrapped_reference_reg <= bound_reg;
    end
  end

  always @(posedge clk) begin
    if (seed_valid) next_mark_reg <= seed_coarse;
    else if (mark_take) next_mark_reg <= next_mark_reg + MARK_PERIOD;
  end

  assign mark_lead = unwrapped_reg - {next_mark_reg, {FINE_W{1'b0}}};
  assign mark_key = {next_mark_reg[TIME_W-FINE_W-1:0], {FINE_W{1'b0}}};
  assign mark_word = {`BCP_TYPE_MARK, {(WORD_W - 3 - COARSE_W) {1'b0}}, next_mark_reg};

  // A full buffer with a single waiting also makes the mark due. Otherwise
  // more than 16 singles within W of a mark key would wait for a bound that
  // cannot rise while the input is held.
  assign mark_due = seeded_reg && bound_seen_reg &&
      ((!mark_lead[ABSOLUTE_W-1] && ((|mark_lead[ABSOLUTE_W-2:WIN_W]) ||
                                     (mark_lead[WIN_W-1:0] > coinc_win))) ||
       input_held_reg);

  // after the stream closes, a mark that is not due never will be
  assign mark_alive = seeded_reg && !(closed_late_reg && !mark_due);

  // gate words
  wire              gate_valid;
  wire [WORD_W-1:0] gate_word;
  wire              gate_pending;
  wire              gate_take;

  bcp_coinc_gate #(
      .INPUTS(GATES)
  ) gates (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .gate_in     (gate_in),
      .time_valid  (bound_seen_reg || (closed_late_reg && seeded_reg)),
      .coarse_time (unwrapped_reg[ABSOLUTE_W-1:FINE_W]),
      .drop_untimed(closed_late_reg && !seeded_reg),
      .take        (gate_take),
      .word_valid  (gate_valid),
      .word        (gate_word),
      .pending     (gate_pending)
  );

  // Lower bounds on the next key of each side. A side that can still produce
  // a key below the candidate's holds it back.
  wire              prompt_side_open;
  wire              prompt_side_known;
  wire [TIME_W-1:0] prompt_side_key;
  wire              delayed_side_open;
  wire              delayed_side_known;
  wire [TIME_W-1:0] delayed_side_key;
  wire              mark_go;
  wire              delayed_go;
  wire              prompt_go;
  wire              output_free;
  wire              load;
  reg               m_valid_reg;
  reg  [WORD_W-1:0] m_token_reg;

  assign prompt_side_open = prompt_result_valid || prompt_present || !closed_reg;
  assign prompt_side_known = prompt_result_valid || prompt_present || bound_valid_reg;
  assign prompt_side_key = prompt_result_valid ? prompt_result_key :
      prompt_present ? prompt_time : bound_reg;

  assign delayed_side_open = delayed_result_valid || !delay_empty || !closed_reg;
  assign delayed_side_known = delayed_result_valid || !delay_empty || bound_valid_reg;
  assign delayed_side_key = delayed_result_valid ? delayed_result_key :
      !delay_empty ? search_key : bound_reg + delay_time;

  assign mark_go = mark_due && !(prompt_side_open && (!prompt_side_known || earlier(
      prompt_side_key, mark_key
  ))) && !(delayed_side_open && (!delayed_side_known || earlier(
      delayed_side_key, mark_key
  )));

  assign delayed_go = delayed_result_valid && (!mark_alive || earlier(
      delayed_result_key, mark_key
  )) && !(prompt_side_open && (!prompt_side_known || earlier(
      prompt_side_key, delayed_result_key
  )));

  assign prompt_go = prompt_result_valid && (!mark_alive || earlier(
      prompt_result_key, mark_key
  )) && !(delayed_side_open && (!delayed_side_known || !earlier(
      prompt_result_key, delayed_side_key
  )));

  // output register, gate words first
  assign output_free = !m_valid_reg || m_ready;
  assign load = output_free && (gate_valid || mark_go || delayed_go || prompt_go);
  assign gate_take = output_free && gate_valid;
  assign mark_take = output_free && !gate_valid && mark_go;
  assign delayed_take = output_free && !gate_valid && !mark_go && delayed_go;
  assign prompt_take = output_free && !gate_valid && !mark_go && !delayed_go && prompt_go;

  always @(posedge clk) begin
    if (!rst_n || clear) m_valid_reg <= 1'b0;
    else if (output_free) m_valid_reg <= load;
  end

  always @(posedge clk) begin
    if (gate_take) m_token_reg <= gate_word;
    else if (mark_take) m_token_reg <= mark_word;
    else if (delayed_take) m_token_reg <= delayed_word;
    else if (prompt_take) m_token_reg <= prompt_word;
  end

  assign m_valid = m_valid_reg;
  assign m_token = m_token_reg;

  // event pulses
  reg prompt_pair_reg;
  reg delayed_pair_reg;
  reg prompt_multiple_reg;
  reg delayed_multiple_reg;
  reg prompt_truncated_reg;
  reg delayed_truncated_reg;
  reg delay_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prompt_pair_reg       <= 1'b0;
      delayed_pair_reg      <= 1'b0;
      prompt_multiple_reg   <= 1'b0;
      delayed_multiple_reg  <= 1'b0;
      prompt_truncated_reg  <= 1'b0;
      delayed_truncated_reg <= 1'b0;
      delay_overflow_reg    <= 1'b0;
    end else begin
      prompt_pair_reg       <= prompt_take;
      delayed_pair_reg      <= delayed_take;
      prompt_multiple_reg   <= prompt_decide && prompt_multiple_window;
      delayed_multiple_reg  <= delayed_decide && delayed_multiple_window;
      prompt_truncated_reg  <= prompt_decide && prompt_truncated_window;
      delayed_truncated_reg <= delayed_decide && delayed_truncated_window;
      delay_overflow_reg    <= take && delayed_candidate && delay_full;
    end
  end

  assign prompt_pair = prompt_pair_reg;
  assign delayed_pair = delayed_pair_reg;
  assign prompt_multiple = prompt_multiple_reg;
  assign delayed_multiple = delayed_multiple_reg;
  assign prompt_truncated = prompt_truncated_reg;
  assign delayed_truncated = delayed_truncated_reg;
  assign delay_overflow = delay_overflow_reg;

  // idle
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= closed_late_reg && rsb_empty && delay_empty && !prompt_result_valid &&
          !delayed_result_valid && !mark_due && !gate_pending && !m_valid_reg;
    end
  end

  assign idle = idle_reg;

endmodule
