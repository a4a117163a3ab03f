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

  wire                run_active;
  wire                clear;
  wire [  TIME_W-1:0] single_time;
  wire [ GXTAL_W-1:0] single_gxtal;
  wire [ENERGY_W-1:0] single_energy;
  wire [  TIME_W-1:0] delay_time;
  wire                take;
  wire                single_window;

  assign run_active = (run_state != `BCP_STATE_IDLE);
  assign clear = !run_active;
  assign single_time = s_single[`BCP_SINGLE_TIME];
  assign single_gxtal = s_single[`BCP_SINGLE_GXTAL];
  assign single_energy = s_single[`BCP_SINGLE_ENERGY];
  assign delay_time = {{(TIME_W - DELAY_OFS_W - FINE_W) {1'b0}}, delay_ofs, {FINE_W{1'b0}}};
  assign single_window = (policy == `BCP_POLICY_KILL_MULTIPLES) || (policy == `BCP_POLICY_MAX_ENERGY);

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
      if (s_valid || s_bound_valid) bound_valid_reg <= 1'b1;
      closed_reg      <= s_closed;
      closed_late_reg <= closed_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) bound_reg <= single_time;
    else if (s_bound_valid) bound_reg <= s_bound;
  end

  // recent singles buffer
  reg  [       TIME_W-1:0] rsb_time_reg      [0:RSB_DEPTH-1];
  reg  [      GXTAL_W-1:0] rsb_gxtal_reg     [0:RSB_DEPTH-1];
  reg  [     ENERGY_W-1:0] rsb_energy_reg    [0:RSB_DEPTH-1];
  reg  [    RSB_DEPTH-1:0] rsb_opener_reg;
  reg  [    RSB_DEPTH-1:0] rsb_repeat_reg;
  reg  [RSB_POINTER_W-1:0] write_pointer_reg;
  reg  [RSB_POINTER_W-1:0] free_pointer_reg;
  reg  [RSB_POINTER_W-1:0] free_pointer_next;
  wire [RSB_POINTER_W-1:0] rsb_count;
  wire                     rsb_full;
  wire                     rsb_empty;

  assign rsb_count = write_pointer_reg - free_pointer_reg;
  assign rsb_full  = (rsb_count == RSB_FULL_COUNT);
  assign rsb_empty = (rsb_count == {RSB_POINTER_W{1'b0}});
  assign s_ready   = run_active && !rsb_full;
  assign take      = s_valid && s_ready;

  // repeat hits against the previous singles
  reg  [ TIME_W-1:0] history_time_reg  [0:HISTORY-1];
  reg  [GXTAL_W-1:0] history_gxtal_reg [0:HISTORY-1];
  reg  [HISTORY-1:0] history_valid_reg;
  wire [HISTORY-1:0] history_match;
  wire [HISTORY-1:0] history_expired;
  wire               repeat_hit;

  genvar slot;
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

  always @(posedge clk) begin
    if (take) begin
      rsb_time_reg[write_pointer_reg[RSB_INDEX_W-1:0]]   <= single_time;
      rsb_gxtal_reg[write_pointer_reg[RSB_INDEX_W-1:0]]  <= single_gxtal;
      rsb_energy_reg[write_pointer_reg[RSB_INDEX_W-1:0]] <= single_energy;
      rsb_opener_reg[write_pointer_reg[RSB_INDEX_W-1:0]] <= prompt_opener;
      rsb_repeat_reg[write_pointer_reg[RSB_INDEX_W-1:0]] <= repeat_hit;
    end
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

  // prompt engine: gather the opener and the nine singles after it
  reg  [      RSB_POINTER_W-1:0] prompt_pointer_reg;
  wire                           prompt_present;
  wire [      RSB_POINTER_W-1:0] prompt_available;
  wire [        RSB_INDEX_W-1:0] prompt_index;
  wire [             TIME_W-1:0] prompt_time;
  wire [            GXTAL_W-1:0] prompt_gxtal;
  wire [           ENERGY_W-1:0] prompt_energy;
  wire                           prompt_is_opener;
  wire [             EXAMINED:0] prompt_examined_present;
  wire [(EXAMINED+1)*TIME_W-1:0] prompt_examined_time;
  wire [     EXAMINED*MOD_W-1:0] prompt_examined_module;
  wire [  EXAMINED*ENERGY_W-1:0] prompt_examined_energy;
  wire [           EXAMINED-1:0] prompt_examined_repeat;
  wire                           prompt_bound_passed;
  wire                           prompt_complete;
  wire [           EXAMINED-1:0] prompt_emit;
  wire                           prompt_multiple_window;
  wire                           prompt_truncated_window;

  assign prompt_present   = (prompt_pointer_reg != write_pointer_reg);
  assign prompt_available = write_pointer_reg - prompt_pointer_reg;
  assign prompt_index     = prompt_pointer_reg[RSB_INDEX_W-1:0];
  assign prompt_time      = rsb_time_reg[prompt_index];
  assign prompt_gxtal     = rsb_gxtal_reg[prompt_index];
  assign prompt_energy    = rsb_energy_reg[prompt_index];
  assign prompt_is_opener = rsb_opener_reg[prompt_index];

  generate
    for (slot = 0; slot <= EXAMINED; slot = slot + 1) begin : g_prompt_examined
      localparam [RSB_POINTER_W-1:0] OFFSET = slot + 1;
      wire [RSB_INDEX_W-1:0] index = prompt_index + OFFSET[RSB_INDEX_W-1:0];
      assign prompt_examined_present[slot] = (OFFSET < prompt_available);
      assign prompt_examined_time[slot*TIME_W+:TIME_W] = rsb_time_reg[index];
      if (slot < EXAMINED) begin : g_follower
        assign prompt_examined_module[slot*MOD_W+:MOD_W] = rsb_gxtal_reg[index][GXTAL_W-1-:MOD_W];
        assign prompt_examined_energy[slot*ENERGY_W+:ENERGY_W] = rsb_energy_reg[index];
        assign prompt_examined_repeat[slot] = rsb_repeat_reg[index];
      end
    end
  endgenerate

  assign prompt_bound_passed = closed_reg || (bound_valid_reg && past_window(
      bound_reg - prompt_time, coinc_win
  ));

  bcp_coinc_window prompt_window (
      .policy          (policy),
      .min_mod_sep     (min_mod_sep),
      .coinc_win       (coinc_win),
      .opener_time     (prompt_time),
      .opener_module   (prompt_gxtal[GXTAL_W-1-:MOD_W]),
      .bound_passed    (prompt_bound_passed),
      .examined_present(prompt_examined_present),
      .examined_time   (prompt_examined_time),
      .examined_module (prompt_examined_module),
      .examined_energy (prompt_examined_energy),
      .examined_repeat (prompt_examined_repeat),
      .complete        (prompt_complete),
      .emit_mask       (prompt_emit),
      .multiple        (prompt_multiple_window),
      .truncated       (prompt_truncated_window)
  );

  // delayed engine: first buffered single at or after the key, and eight more
  wire [          RSB_DEPTH-1:0] search_hit;
  reg                            search_found;
  reg  [      RSB_POINTER_W-1:0] search_offset;
  wire [      RSB_POINTER_W-1:0] search_pointer;
  wire [      RSB_POINTER_W-1:0] delayed_available;
  wire [        RSB_INDEX_W-1:0] delayed_index;
  wire [             EXAMINED:0] delayed_examined_present;
  wire [(EXAMINED+1)*TIME_W-1:0] delayed_examined_time;
  wire [     EXAMINED*MOD_W-1:0] delayed_examined_module;
  wire [  EXAMINED*ENERGY_W-1:0] delayed_examined_energy;
  wire [           EXAMINED-1:0] delayed_examined_repeat;
  wire                           delayed_bound_passed;
  wire                           delayed_complete;
  wire [           EXAMINED-1:0] delayed_emit;
  wire                           delayed_multiple_window;
  wire                           delayed_truncated_window;

  generate
    for (slot = 0; slot < RSB_DEPTH; slot = slot + 1) begin : g_search
      localparam [RSB_POINTER_W-1:0] OFFSET = slot;
      wire [RSB_INDEX_W-1:0] index = free_pointer_reg[RSB_INDEX_W-1:0] + OFFSET[RSB_INDEX_W-1:0];
      wire [TIME_W-1:0] distance = rsb_time_reg[index] - search_key;
      assign search_hit[slot] = (OFFSET < rsb_count) && !distance[TIME_W-1];
    end
  endgenerate

  integer search_entry;

  always @* begin
    search_found  = 1'b0;
    search_offset = {RSB_POINTER_W{1'b0}};
    for (search_entry = RSB_DEPTH - 1; search_entry >= 0; search_entry = search_entry - 1) begin
      if (search_hit[search_entry]) begin
        search_found  = 1'b1;
        search_offset = search_entry[RSB_POINTER_W-1:0];
      end
    end
  end

  assign search_pointer = search_found ? free_pointer_reg + search_offset : write_pointer_reg;
  assign delayed_available = write_pointer_reg - search_pointer;
  assign delayed_index = search_pointer[RSB_INDEX_W-1:0];

  generate
    for (slot = 0; slot <= EXAMINED; slot = slot + 1) begin : g_delayed_examined
      localparam [RSB_POINTER_W-1:0] OFFSET = slot;
      wire [RSB_INDEX_W-1:0] index = delayed_index + OFFSET[RSB_INDEX_W-1:0];
      assign delayed_examined_present[slot] = (OFFSET < delayed_available);
      assign delayed_examined_time[slot*TIME_W+:TIME_W] = rsb_time_reg[index];
      if (slot < EXAMINED) begin : g_follower
        assign delayed_examined_module[slot*MOD_W+:MOD_W] = rsb_gxtal_reg[index][GXTAL_W-1-:MOD_W];
        assign delayed_examined_energy[slot*ENERGY_W+:ENERGY_W] = rsb_energy_reg[index];
        assign delayed_examined_repeat[slot] = rsb_repeat_reg[index];
      end
    end
  endgenerate

  assign delayed_bound_passed = closed_reg || (bound_valid_reg && past_window(
      bound_reg - delay_head_key, coinc_win
  ));

  bcp_coinc_window delayed_window (
      .policy          (policy),
      .min_mod_sep     (min_mod_sep),
      .coinc_win       (coinc_win),
      .opener_time     (delay_head_key),
      .opener_module   (delay_head_gxtal[GXTAL_W-1-:MOD_W]),
      .bound_passed    (delayed_bound_passed),
      .examined_present(delayed_examined_present),
      .examined_time   (delayed_examined_time),
      .examined_module (delayed_examined_module),
      .examined_energy (delayed_examined_energy),
      .examined_repeat (delayed_examined_repeat),
      .complete        (delayed_complete),
      .emit_mask       (delayed_emit),
      .multiple        (delayed_multiple_window),
      .truncated       (delayed_truncated_window)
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
  wire                     prompt_advance;
  wire                     delayed_decide;
  wire                     prompt_take;
  wire                     delayed_take;

  // A window without pairs takes no result slot, so it never waits for one.
  assign prompt_decide = prompt_present && prompt_is_opener && prompt_complete &&
      (~|prompt_emit || prompt_result_free);
  assign prompt_advance = prompt_present && (!prompt_is_opener || prompt_decide);
  assign delayed_decide = delay_head_valid && delayed_complete &&
      (~|delayed_emit || delayed_result_free);
  assign delay_pop = delayed_decide;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prompt_pointer_reg <= {RSB_POINTER_W{1'b0}};
    end else if (prompt_advance) begin
      prompt_pointer_reg <= prompt_pointer_reg + 1'b1;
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
    if (!delay_empty && (search_pointer - free_pointer_reg < keep_offset))
      keep_offset = search_pointer - free_pointer_reg;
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
  wire [     WORD_W-1:0] prompt_word;
  wire [     WORD_W-1:0] delayed_word;

  assign prompt_follower_index = prompt_result_base[RSB_INDEX_W-1:0] +
      {{(RSB_INDEX_W - OFFSET_W) {1'b0}}, prompt_pick} + 1'b1;
  assign delayed_follower_index = delayed_result_base[RSB_INDEX_W-1:0] +
      {{(RSB_INDEX_W - OFFSET_W) {1'b0}}, delayed_pick};

  assign prompt_word = event_word(
      1'b0,
      prompt_result_gxtal,
      prompt_result_energy,
      prompt_result_key[DT_W-1:0],
      rsb_gxtal_reg[prompt_follower_index],
      rsb_energy_reg[prompt_follower_index],
      rsb_time_reg[prompt_follower_index][DT_W-1:0]
  );
  assign delayed_word = event_word(
      1'b1,
      delayed_result_gxtal,
      delayed_result_energy,
      delayed_result_key[DT_W-1:0],
      rsb_gxtal_reg[delayed_follower_index],
      rsb_energy_reg[delayed_follower_index],
      rsb_time_reg[delayed_follower_index][DT_W-1:0]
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
       (rsb_full && s_valid));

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

  assign idle = closed_late_reg && rsb_empty && delay_empty && !prompt_result_valid &&
      !delayed_result_valid && !mark_due && !gate_pending && !m_valid_reg;

endmodule
