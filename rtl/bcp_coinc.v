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
  localparam FINE_W = `BCP_FINE_W;
  localparam DT_W = `BCP_DT_W;
  localparam DELAY_OFS_W = `BCP_DELAY_OFS_W;
  localparam SINGLE_W = `BCP_SINGLE_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam POLICY_W = `BCP_POLICY_W;
  localparam RSB_DEPTH = 16;
  localparam RSB_INDEX_W = 4;
  localparam RSB_POINTER_W = 5;
  localparam EXAMINED = 8;
  localparam OFFSET_W = 3;
  localparam NEAR_W = 16;
  localparam DELAY_W = TIME_W + GXTAL_W + ENERGY_W;
  localparam SINGLE_TIME_LSB = SINGLE_W - TIME_W;
  localparam [RSB_POINTER_W-1:0] RSB_FULL_COUNT = RSB_DEPTH;

  function past_window;
    input [TIME_W-1:0] distance;
    input [WIN_W-1:0] window;
    begin
      past_window = !distance[TIME_W-1] &&
          ((|distance[TIME_W-2:WIN_W]) || (distance[WIN_W-1:0] > window));
    end
  endfunction

  // Settings are static during a run, so registered copies take the input
  // delay off the window and output paths.
  reg [      WIN_W-1:0] window_reg;
  reg [DELAY_OFS_W-1:0] delay_offset_reg;
  reg [   POLICY_W-1:0] policy_reg;
  reg [      SEP_W-1:0] separation_reg;

  always @(posedge clk) begin
    window_reg       <= coinc_win;
    delay_offset_reg <= delay_ofs;
    policy_reg       <= policy;
    separation_reg   <= min_mod_sep;
  end

  wire              run_active;
  wire              clear;
  wire [TIME_W-1:0] delay_time;
  wire              single_window;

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

  // repeat hits, one stage ahead of the buffers
  reg                 take;
  reg  [SINGLE_W-1:0] single_reg;
  reg                 repeat_reg;
  reg                 far_reg;
  reg  [  TIME_W-1:0] pipe_bound_reg;
  reg                 pipe_bound_valid_reg;
  reg                 pipe_closed_reg;
  reg                 bound_valid_reg;
  reg  [  TIME_W-1:0] bound_reg;
  reg                 closed_reg;
  reg                 closed_late_reg;
  reg                 taken_before_reg;
  wire                repeat_hit;
  wire                far_step;

  bcp_coinc_repeat repeats (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .coinc_win   (window_reg),
      .take        (in_valid_reg),
      .single_time (in_single_reg[`BCP_SINGLE_TIME]),
      .single_gxtal(in_single_reg[`BCP_SINGLE_GXTAL]),
      .bound_valid (bound_valid_reg),
      .bound       (bound_reg),
      .repeat_hit  (repeat_hit),
      .far_step    (far_step)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      take                 <= 1'b0;
      pipe_bound_valid_reg <= 1'b0;
      pipe_closed_reg      <= 1'b0;
      taken_before_reg     <= 1'b0;
    end else begin
      take                 <= in_valid_reg;
      pipe_bound_valid_reg <= in_bound_valid_reg;
      pipe_closed_reg      <= in_closed_reg;
      taken_before_reg     <= take;
    end
  end

  always @(posedge clk) begin
    single_reg     <= in_single_reg;
    repeat_reg     <= repeat_hit;
    far_reg        <= far_step;
    pipe_bound_reg <= in_bound_reg;
  end

  wire [  TIME_W-1:0] single_time;
  wire [ GXTAL_W-1:0] single_gxtal;
  wire [ENERGY_W-1:0] single_energy;

  assign single_time   = single_reg[`BCP_SINGLE_TIME];
  assign single_gxtal  = single_reg[`BCP_SINGLE_GXTAL];
  assign single_energy = single_reg[`BCP_SINGLE_ENERGY];

  // stream bound, registered in step with the singles
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bound_valid_reg <= 1'b0;
      closed_reg      <= 1'b0;
      closed_late_reg <= 1'b0;
    end else begin
      if (take || pipe_bound_valid_reg) bound_valid_reg <= 1'b1;
      closed_reg      <= pipe_closed_reg;
      closed_late_reg <= closed_reg;
    end
  end

  always @(posedge clk) begin
    if (take) bound_reg <= single_time;
    else if (pipe_bound_valid_reg) bound_reg <= pipe_bound_reg;
  end

  // recent singles buffer
  reg  [     RSB_POINTER_W-1:0] write_pointer_reg;
  reg  [     RSB_POINTER_W-1:0] free_pointer_reg;
  reg  [     RSB_POINTER_W-1:0] free_pointer_next;
  wire [     RSB_POINTER_W-1:0] rsb_count;
  wire                          rsb_empty;
  wire                          rsb_read;
  wire [       RSB_INDEX_W-1:0] rsb_read_row;
  wire [          SINGLE_W-1:0] rsb_read_data;
  wire [SINGLE_W*RSB_DEPTH-1:0] rsb_rows;
  wire [          SINGLE_W-1:0] rsb_row           [0:RSB_DEPTH-1];
  wire [ENERGY_W*RSB_DEPTH-1:0] rsb_energies;
  wire [  TIME_W*RSB_DEPTH-1:0] rsb_times;

  assign rsb_count = write_pointer_reg - free_pointer_reg;
  assign rsb_empty = (rsb_count == {RSB_POINTER_W{1'b0}});

  genvar row;
  generate
    for (row = 0; row < RSB_DEPTH; row = row + 1) begin : g_row
      assign rsb_row[row] = rsb_rows[row*SINGLE_W+:SINGLE_W];
      assign rsb_energies[row*ENERGY_W+:ENERGY_W] = rsb_row[row][`BCP_SINGLE_ENERGY];
      assign rsb_times[row*TIME_W+:TIME_W] = rsb_row[row][`BCP_SINGLE_TIME];
    end
  endgenerate

  bcp_latch_rf #(
      .DEPTH(RSB_DEPTH),
      .WIDTH(SINGLE_W)
  ) recent_singles (
      .clk    (clk),
      .wr_en  (take),
      .wr_addr(write_pointer_reg[RSB_INDEX_W-1:0]),
      .wr_data(single_reg),
      .rd_en  (rsb_read),
      .rd_addr(rsb_read_row),
      .rd_data(rsb_read_data),
      .rows   (rsb_rows)
  );

  // Ready counts the singles in both input stages and the one offered now
  // against the free pointer of the next cycle.
  assign input_pending = write_pointer_reg + {{(RSB_POINTER_W - 1) {1'b0}}, in_valid_reg} +
      {{(RSB_POINTER_W - 1) {1'b0}}, take} + {{(RSB_POINTER_W - 1) {1'b0}}, input_take} -
      free_pointer_next;

  always @(posedge clk) begin
    if (!rst_n || clear) ready_reg <= 1'b0;
    else ready_reg <= (input_pending < RSB_FULL_COUNT);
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

  assign prompt_opener = !repeat_reg && (!single_window || !last_prompt_valid_reg || past_window(
      single_time - last_prompt_time_reg, window_reg
  ));
  assign delayed_candidate = !repeat_reg && (!single_window || !last_delayed_valid_reg ||
      past_window(
      single_time - last_delayed_time_reg, window_reg
  ));
  assign delay_push = take && delayed_candidate && !delay_full;

  // A last opener stops counting once the bound is W past it. Without the
  // valid bit a gap of more than 2^31 LSB would alias it forward.
  assign last_prompt_expired = bound_valid_reg && past_window(
      bound_reg - last_prompt_time_reg, window_reg
  );
  assign last_delayed_expired = bound_valid_reg && past_window(
      bound_reg - last_delayed_time_reg, window_reg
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

  // delay buffer of delayed openers {key, crystal, energy}
  wire                delay_head_valid;
  wire [ DELAY_W-1:0] delay_head;
  wire                delay_next_valid;
  wire [  TIME_W-1:0] delay_next_key;
  wire [         1:0] delay_pop;
  wire                delay_retire;
  wire [  TIME_W-1:0] delay_head_key;
  wire [ GXTAL_W-1:0] delay_head_gxtal;
  wire [ENERGY_W-1:0] delay_head_energy;
  reg  [  TIME_W-1:0] delay_floor_reg;
  wire [  TIME_W-1:0] search_key;

  bcp_coinc_delay #(
      .DEPTH(128),
      .WIDTH(DELAY_W),
      .KEY_W(TIME_W)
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
      .next_valid(delay_next_valid),
      .next_key  (delay_next_key),
      .pop       (delay_pop)
  );

  assign delay_head_key    = delay_head[DELAY_W-1-:TIME_W];
  assign delay_head_gxtal  = delay_head[GXTAL_W+ENERGY_W-1-:GXTAL_W];
  assign delay_head_energy = delay_head[ENERGY_W-1:0];

  // The floor is a key no later than the oldest one waiting, for the cycles
  // in which the prefetched head has not arrived yet.
  always @(posedge clk) begin
    if (delay_pop[1]) delay_floor_reg <= delay_next_key;
    else if (delay_pop[0]) delay_floor_reg <= delay_head_key;
    else if (delay_push && delay_empty) delay_floor_reg <= single_time + delay_time;
  end

  assign search_key = delay_head_valid ? delay_head_key : delay_floor_reg;

  // narrow copy of what the window decisions read
  wire [RSB_DEPTH*NEAR_W-1:0] narrow_times;
  wire [ RSB_DEPTH*MOD_W-1:0] narrow_modules;
  wire [       RSB_DEPTH-1:0] narrow_openers;
  wire [       RSB_DEPTH-1:0] narrow_repeats;
  wire [       RSB_DEPTH-1:0] narrow_fars;

  bcp_coinc_narrow #(
      .DEPTH  (RSB_DEPTH),
      .INDEX_W(RSB_INDEX_W),
      .NEAR_W (NEAR_W)
  ) narrow (
      .clk         (clk),
      .write       (take),
      .write_row   (write_pointer_reg[RSB_INDEX_W-1:0]),
      .write_time  (single_time[NEAR_W-1:0]),
      .write_module(single_gxtal[GXTAL_W-1-:MOD_W]),
      .write_opener(prompt_opener),
      .write_repeat(repeat_reg),
      .write_far   (far_reg),
      .times       (narrow_times),
      .modules     (narrow_modules),
      .openers     (narrow_openers),
      .repeats     (narrow_repeats),
      .fars        (narrow_fars)
  );

  // prompt windows
  wire [RSB_POINTER_W-1:0] prompt_pointer;
  wire                     prompt_present;
  wire [       TIME_W-1:0] prompt_time;
  wire [      GXTAL_W-1:0] prompt_gxtal;
  wire [     ENERGY_W-1:0] prompt_energy;
  wire                     prompt_decide;
  wire [     EXAMINED-1:0] prompt_emit;
  wire                     prompt_multiple_window;
  wire                     prompt_truncated_window;
  wire                     prompt_result_free;
  wire                     prompt_richest_request;
  wire                     delayed_richest_request;

  bcp_coinc_prompt #(
      .DEPTH    (RSB_DEPTH),
      .POINTER_W(RSB_POINTER_W),
      .NEAR_W   (NEAR_W)
  ) prompt_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .policy         (policy_reg),
      .coinc_win      (window_reg),
      .min_mod_sep    (separation_reg),
      .take           (take),
      .taken_before   (taken_before_reg),
      .new_time       (single_time),
      .new_gxtal      (single_gxtal),
      .new_energy     (single_energy),
      .write_pointer  (write_pointer_reg),
      .bound_valid    (bound_valid_reg),
      .bound          (bound_reg),
      .closed         (closed_reg),
      .slot_times     (narrow_times),
      .slot_modules   (narrow_modules),
      .slot_openers   (narrow_openers),
      .slot_repeats   (narrow_repeats),
      .slot_fars      (narrow_fars),
      .buffer_read    (rsb_read),
      .buffer_row     (rsb_read_row),
      .buffer_time    (rsb_read_data[`BCP_SINGLE_TIME]),
      .buffer_gxtal   (rsb_read_data[`BCP_SINGLE_GXTAL]),
      .buffer_energy  (rsb_read_data[`BCP_SINGLE_ENERGY]),
      .result_free    (prompt_result_free),
      .richest_busy   (delayed_richest_request),
      .pointer        (prompt_pointer),
      .present        (prompt_present),
      .opener_time    (prompt_time),
      .opener_gxtal   (prompt_gxtal),
      .opener_energy  (prompt_energy),
      .decide         (prompt_decide),
      .emit_mask      (prompt_emit),
      .multiple       (prompt_multiple_window),
      .truncated      (prompt_truncated_window),
      .richest_request(prompt_richest_request)
  );

  // delayed windows
  wire [RSB_POINTER_W-1:0] delayed_pointer;
  wire [RSB_POINTER_W-1:0] search_pointer;
  wire                     delayed_decide;
  wire [     EXAMINED-1:0] delayed_emit;
  wire                     delayed_multiple_window;
  wire                     delayed_truncated_window;
  wire                     delayed_result_free;
  wire                     prompt_richest_fix;
  wire                     delayed_richest_fix;
  wire [     EXAMINED-1:0] richest_mask;

  // time of the newest buffered single, for a row that still settles
  reg  [       TIME_W-1:0] newest_time_reg;

  always @(posedge clk) begin
    if (take) newest_time_reg <= single_time;
  end

  bcp_coinc_delayed #(
      .DEPTH    (RSB_DEPTH),
      .POINTER_W(RSB_POINTER_W),
      .NEAR_W   (NEAR_W)
  ) delayed_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .policy         (policy_reg),
      .coinc_win      (window_reg),
      .min_mod_sep    (separation_reg),
      .take           (take),
      .taken_before   (taken_before_reg),
      .new_time       (single_time),
      .newest_time    (newest_time_reg),
      .write_pointer  (write_pointer_reg),
      .bound_valid    (bound_valid_reg),
      .bound          (bound_reg),
      .closed         (closed_reg),
      .slot_times     (narrow_times),
      .slot_modules   (narrow_modules),
      .slot_repeats   (narrow_repeats),
      .slot_fars      (narrow_fars),
      .slot_full_times(rsb_times),
      .head_valid     (delay_head_valid),
      .head_key       (delay_head_key),
      .head_module    (delay_head_gxtal[GXTAL_W-1-:MOD_W]),
      .next_valid     (delay_next_valid),
      .next_key       (delay_next_key),
      .delay_empty    (delay_empty),
      .search_key     (search_key),
      .result_free    (delayed_result_free),
      .pointer        (delayed_pointer),
      .search_pointer (search_pointer),
      .decide         (delayed_decide),
      .retire_next    (delay_retire),
      .emit_mask      (delayed_emit),
      .multiple       (delayed_multiple_window),
      .truncated      (delayed_truncated_window),
      .richest_request(delayed_richest_request)
  );

  assign delay_pop = {1'b0, delayed_decide} + {1'b0, delay_retire};

  // MAX_ENERGY winner, a cycle after the decision
  bcp_coinc_energy #(
      .DEPTH  (RSB_DEPTH),
      .INDEX_W(RSB_INDEX_W)
  ) richest (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .slot_energies     (rsb_energies),
      .prompt_request    (prompt_richest_request),
      .prompt_first      (prompt_pointer[RSB_INDEX_W-1:0] + 1'b1),
      .prompt_candidates (prompt_emit),
      .delayed_request   (delayed_richest_request),
      .delayed_first     (search_pointer[RSB_INDEX_W-1:0]),
      .delayed_candidates(delayed_emit),
      .prompt_fix        (prompt_richest_fix),
      .delayed_fix       (delayed_richest_fix),
      .fix_mask          (richest_mask)
  );

  // result queues: opener, base of the examined singles, pairs to emit
  wire                     prompt_result_valid;
  wire                     prompt_result_ready;
  wire [RSB_POINTER_W-1:0] prompt_result_base;
  wire [     OFFSET_W-1:0] prompt_pick;
  wire [       TIME_W-1:0] prompt_result_key;
  wire [      GXTAL_W-1:0] prompt_result_gxtal;
  wire [     ENERGY_W-1:0] prompt_result_energy;
  wire                     delayed_result_valid;
  wire                     delayed_result_ready;
  wire [RSB_POINTER_W-1:0] delayed_result_base;
  wire [     OFFSET_W-1:0] delayed_pick;
  wire [       TIME_W-1:0] delayed_result_key;
  wire [      GXTAL_W-1:0] delayed_result_gxtal;
  wire [     ENERGY_W-1:0] delayed_result_energy;
  wire                     prompt_take;
  wire                     delayed_take;

  bcp_coinc_result #(
      .POINTER_W(RSB_POINTER_W),
      .EXAMINED (EXAMINED)
  ) prompt_results (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .push       (prompt_decide && |prompt_emit),
      .push_base  (prompt_pointer),
      .push_mask  (prompt_emit),
      .push_key   (prompt_time),
      .push_gxtal (prompt_gxtal),
      .push_energy(prompt_energy),
      .fix        (prompt_richest_fix),
      .fix_mask   (richest_mask),
      .take       (prompt_take),
      .free       (prompt_result_free),
      .head_valid (prompt_result_valid),
      .head_ready (prompt_result_ready),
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
      .fix        (delayed_richest_fix),
      .fix_mask   (richest_mask),
      .take       (delayed_take),
      .free       (delayed_result_free),
      .head_valid (delayed_result_valid),
      .head_ready (delayed_result_ready),
      .head_base  (delayed_result_base),
      .head_pick  (delayed_pick),
      .head_key   (delayed_result_key),
      .head_gxtal (delayed_result_gxtal),
      .head_energy(delayed_result_energy)
  );

  // A slot is freed only once no window pointer and no pending result names
  // it, because a row written in the next cycle would otherwise be emitted as
  // the partner of a decided opener.
  reg [RSB_POINTER_W-1:0] keep_offset;

  always @* begin
    keep_offset = prompt_pointer - free_pointer_reg;
    if (prompt_result_valid && (prompt_result_base - free_pointer_reg < keep_offset))
      keep_offset = prompt_result_base - free_pointer_reg;
    if (delayed_result_valid && (delayed_result_base - free_pointer_reg < keep_offset))
      keep_offset = delayed_result_base - free_pointer_reg;
    if (delayed_pointer - free_pointer_reg < keep_offset)
      keep_offset = delayed_pointer - free_pointer_reg;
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

  // follower of the next pair on each side, read from the buffer
  wire [RSB_INDEX_W-1:0] prompt_follower_index;
  wire [RSB_INDEX_W-1:0] delayed_follower_index;
  wire [    GXTAL_W-1:0] prompt_follower_gxtal;
  wire [   ENERGY_W-1:0] prompt_follower_energy;
  wire [       DT_W-1:0] prompt_follower_time;
  wire [    GXTAL_W-1:0] delayed_follower_gxtal;
  wire [   ENERGY_W-1:0] delayed_follower_energy;
  wire [       DT_W-1:0] delayed_follower_time;

  assign prompt_follower_index = prompt_result_base[RSB_INDEX_W-1:0] +
      {{(RSB_INDEX_W - OFFSET_W) {1'b0}}, prompt_pick} + 1'b1;
  assign delayed_follower_index = delayed_result_base[RSB_INDEX_W-1:0] +
      {{(RSB_INDEX_W - OFFSET_W) {1'b0}}, delayed_pick};
  assign prompt_follower_gxtal = rsb_row[prompt_follower_index][`BCP_SINGLE_GXTAL];
  assign prompt_follower_energy = rsb_row[prompt_follower_index][`BCP_SINGLE_ENERGY];
  assign prompt_follower_time = rsb_row[prompt_follower_index][SINGLE_TIME_LSB+:DT_W];
  assign delayed_follower_gxtal = rsb_row[delayed_follower_index][`BCP_SINGLE_GXTAL];
  assign delayed_follower_energy = rsb_row[delayed_follower_index][`BCP_SINGLE_ENERGY];
  assign delayed_follower_time = rsb_row[delayed_follower_index][SINGLE_TIME_LSB+:DT_W];

  // ordered output
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *)
  wire              mark_take;
  (* maybe_unused *)
  wire [TIME_W-1:0] mark_key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              mark_due;
  wire              gate_pending;

  bcp_coinc_output tokens (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .clear                  (clear),
      .coinc_win              (window_reg),
      .delay_time             (delay_time),
      .seed_valid             (seed_valid),
      .seed_coarse            (seed_coarse),
      .gate_in                (gate_in),
      .bound_valid            (bound_valid_reg),
      .bound                  (bound_reg),
      .closed                 (closed_reg),
      .closed_late            (closed_late_reg),
      .input_held             (input_held_reg),
      .prompt_present         (prompt_present),
      .prompt_time            (prompt_time),
      .delay_empty            (delay_empty),
      .search_key             (search_key),
      .prompt_result_valid    (prompt_result_valid),
      .prompt_result_ready    (prompt_result_ready),
      .prompt_result_key      (prompt_result_key),
      .prompt_result_gxtal    (prompt_result_gxtal),
      .prompt_result_energy   (prompt_result_energy),
      .prompt_follower_gxtal  (prompt_follower_gxtal),
      .prompt_follower_energy (prompt_follower_energy),
      .prompt_follower_time   (prompt_follower_time),
      .delayed_result_valid   (delayed_result_valid),
      .delayed_result_ready   (delayed_result_ready),
      .delayed_result_key     (delayed_result_key),
      .delayed_result_gxtal   (delayed_result_gxtal),
      .delayed_result_energy  (delayed_result_energy),
      .delayed_follower_gxtal (delayed_follower_gxtal),
      .delayed_follower_energy(delayed_follower_energy),
      .delayed_follower_time  (delayed_follower_time),
      .prompt_take            (prompt_take),
      .delayed_take           (delayed_take),
      .mark_take              (mark_take),
      .mark_key               (mark_key),
      .mark_due               (mark_due),
      .gate_pending           (gate_pending),
      .m_valid                (m_valid),
      .m_token                (m_token),
      .m_ready                (m_ready)
  );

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
          !delayed_result_valid && !mark_due && !gate_pending && !m_valid;
    end
  end

  assign idle = idle_reg;

endmodule
