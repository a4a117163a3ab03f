`include "bcp_defs.vh"

module bcp_ingress #(
    parameter GROUP_ID = 0
) (
    input                              clk,
    input                              rst_n,
    input  [                    255:0] s_axis_tdata,
    input  [                     31:0] s_axis_tuser,
    input  [                      3:0] s_axis_tvalid,
    output [                      3:0] s_axis_tready,
    input  [   4*`BCP_RUN_STATE_W-1:0] run_state,
    input  [                      3:0] module_en,
    input  [       `BCP_TIMEOUT_W-1:0] link_timeout,
    input                              us_tick,
    input  [          `BCP_TIME_W-1:0] run_clock,
    input                              run_clock_valid,
    input                              seed_turn,
    input  [                      3:0] seed_link,
    output [                      3:0] m_valid,
    output [4*`BCP_MERGE_SINGLE_W-1:0] m_single,
    input  [                      3:0] m_ready,
    output [  4*`BCP_MERGE_TIME_W-1:0] m_bound,
    output [                      3:0] m_bound_valid,
    output [                      3:0] m_closed,
    output                             single_in,
    output                             drop,
    output                             overflow,
    output                             link_error,
    output [                      1:0] event_link,
    output [                      3:0] timeout
);

  localparam LINKS = 4;
  localparam LINK_SEL_W = 2;
  localparam TIME_W = `BCP_TIME_W;
  localparam MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam MERGE_SINGLE_W = `BCP_MERGE_SINGLE_W;
  localparam KEY_W = `BCP_SORT_TIME_W;
  localparam DATA_W = `BCP_XTAL_W + `BCP_ENERGY_W;
  localparam ENTRY_W = KEY_W + DATA_W;
  localparam DEPTH = 8;
  localparam SLOT_W = 3;
  localparam TDATA_W = 64;
  localparam TUSER_W = 8;
  localparam STATE_W = `BCP_RUN_STATE_W;
  localparam ERROR_BIT = `BCP_LINK_W - 1 - TDATA_W;

  localparam RANGE_W = 24;
  localparam GAP_W = 27;

  localparam [TIME_W-1:0] DISORDER = `BCP_DISORDER;
  localparam [TIME_W-1:0] SORT_SPAN = `BCP_SORT_SPAN;
  localparam [TIME_W-1:0] CAP_SPAN = `BCP_SORT_SPAN + `BCP_DISORDER;

  // step added to the new bound in the commit cycle
  localparam STEP_W = 2;
  localparam [STEP_W-1:0] STEP_NONE = 2'd0;
  localparam [STEP_W-1:0] STEP_DISORDER = 2'd1;
  localparam [STEP_W-1:0] STEP_SPAN = 2'd2;

  // links
  wire    [     LINKS*TIME_W-1:0] link_bound;
  wire    [            LINKS-1:0] link_bound_valid;
  wire    [            LINKS-1:0] link_timed_out;
  wire    [      LINKS*DEPTH-1:0] link_valid;
  wire    [LINKS*DEPTH*KEY_W-1:0] link_keys;
  wire    [     LINKS*TIME_W-1:0] link_head_time;
  wire    [            LINKS-1:0] link_head_ahead;
  wire    [            LINKS-1:0] link_empty;
  wire    [            LINKS-1:0] link_full;
  wire    [            LINKS-1:0] link_write;
  wire    [            LINKS-1:0] link_insert;
  wire    [            LINKS-1:0] link_bound_write;
  wire    [            LINKS-1:0] link_kept;
  wire    [            LINKS-1:0] link_hold;

  // run state
  wire    [            LINKS-1:0] link_idle;
  wire    [            LINKS-1:0] link_active;
  wire                            run_active;

  // pick, a cycle ahead of the check
  wire    [            LINKS-1:0] offered;
  wire    [            LINKS-1:0] staying;
  wire    [            LINKS-1:0] refilling;
  wire    [            LINKS-1:0] seed_candidate;
  reg     [            LINKS-1:0] pick_next;
  reg     [       LINK_SEL_W-1:0] pick_next_index;
  reg     [       LINK_SEL_W-1:0] position;
  reg                             pick_valid_reg;
  reg     [       LINK_SEL_W-1:0] pick_index_reg;
  wire    [            LINKS-1:0] pick_reg;
  wire    [            LINKS-1:0] pick;
  wire                            picked;
  integer                         turn;
  integer                         link;
  integer                         outcome;

  // picked link
  reg     [          TUSER_W-1:0] word_user;
  reg     [          TDATA_W-1:0] word_data;
  reg     [           TIME_W-1:0] bound;
  reg                             bound_valid;
  reg                             timed_out;
  reg     [            DEPTH-1:0] valid;
  reg     [      DEPTH*KEY_W-1:0] keys;
  reg     [           TIME_W-1:0] head_time;
  reg                             head_ahead;
  reg                             sorter_empty;
  reg                             sorter_full;

  // word
  wire    [                  1:0] word_kind;
  wire                            word_single;
  wire                            word_heartbeat;
  wire                            word_error;
  wire    [           TIME_W-1:0] word_time;
  wire    [      `BCP_LINK_W-1:0] word;

  // the stage works on the low 32 time bits
  (* maybe_unused *)
  wire    [                 17:0] unused_word_coarse;

  wire    [           DATA_W-1:0] word_payload;

  // word against R, B and the earliest entry
  wire    [     TIME_W-1:RANGE_W] range_high;

  // the range check needs only the upper bits of the distance to R
  (* maybe_unused *)
  wire    [          RANGE_W-1:0] unused_range_low;

  wire                            word_in_range;
  wire    [           TIME_W-1:0] word_delta;
  wire                            word_late;
  wire                            word_above_bound;
  wire                            word_far;
  wire                            raises_bound;
  wire    [            GAP_W-1:0] entry_gap;
  wire                            beyond_span;
  wire                            beyond_cap;

  // insertion compares
  reg     [            KEY_W-1:0] stored_key;
  reg     [            KEY_W-1:0] distance;
  reg     [            DEPTH-1:0] stays_ahead;
  integer                         slot;

  // lowest free slot, where the row is written
  reg     [           SLOT_W-1:0] free_slot;
  integer                         row;

  // outcome
  wire                            clock_wait;
  wire                            checked;
  wire                            seeding;
  wire                            single_fits;
  wire                            heartbeat_fits;
  wire                            forced;
  wire                            single_store;
  wire                            single_wait;
  wire                            heartbeat_keep;
  wire                            heartbeat_wait;
  wire                            word_wait;
  wire                            word_kept;
  wire                            word_store;
  wire                            head_raises;
  wire                            word_raises;
  wire                            use_head;
  wire                            bound_change;
  wire    [           TIME_W-1:0] bound_base;
  wire    [           STEP_W-1:0] bound_step;
  wire                            single_counted;
  wire                            single_dropped;

  // stage registers
  reg     [       LINK_SEL_W-1:0] last_reg;
  reg     [            LINKS-1:0] waiting_reg;
  reg     [            LINKS-1:0] waiting_next;
  reg     [            LINKS-1:0] outcome_link_reg;
  reg     [            LINKS-1:0] take_reg;
  reg                             store_reg;
  reg                             seed_reg;
  reg                             bound_write_reg;
  reg     [           TIME_W-1:0] bound_base_reg;
  reg     [           STEP_W-1:0] bound_step_reg;
  reg     [           TIME_W-1:0] step_value;
  wire    [           TIME_W-1:0] bound_value;
  reg                             kept_reg;
  reg                             single_reg;
  reg                             drop_reg;
  reg                             overflow_reg;
  reg                             error_reg;
  reg     [            DEPTH-1:0] ahead_reg;
  reg     [           SLOT_W-1:0] slot_reg;
  reg     [           DATA_W-1:0] write_data_reg;
  wire    [          ENTRY_W-1:0] write_entry;
  reg     [       LINK_SEL_W-1:0] commit_index;
  wire                            commit;

  // event pulses
  reg                             single_in_reg;
  reg                             drop_out_reg;
  reg                             overflow_out_reg;
  reg                             link_error_reg;
  reg     [       LINK_SEL_W-1:0] event_link_reg;

  // each link and the stage take their own copy of the run state
  genvar index;
  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_state
      assign link_idle[index]   = (run_state[STATE_W*index+:STATE_W] == `BCP_STATE_IDLE);
      assign link_active[index] = (run_state[STATE_W*index+:STATE_W] == `BCP_STATE_RUNNING);
    end
  endgenerate

  assign run_active = link_active[0];

  // The link is picked a cycle ahead, so the select below runs from flops. A
  // word seen with TREADY low is still there in the next cycle. The link being
  // checked is left out, because its outcome is applied in the next cycle, and
  // a link whose word is taken now is picked only when no other word waits.
  assign offered = s_axis_tvalid & module_en & {LINKS{run_active}};
  assign staying = offered & ~pick & ~take_reg;
  assign refilling = offered & take_reg;

  // Before R is valid, every word but a link error waits and changes
  // nothing. The pick then takes the lowest link that can seed, so that the
  // seed's link is the one checked in the seed turn.
  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_seed
      assign seed_candidate[index] = offered[index] & ~take_reg[index] &
          ~s_axis_tuser[TUSER_W*index+ERROR_BIT];
    end
  endgenerate

  // round robin, starting after the link picked last
  always @* begin
    pick_next       = {LINKS{1'b0}};
    pick_next_index = last_reg;
    for (turn = LINKS; turn >= 1; turn = turn - 1) begin
      position = last_reg + turn[LINK_SEL_W-1:0];
      if (staying[position]) begin
        pick_next           = {LINKS{1'b0}};
        pick_next[position] = 1'b1;
        pick_next_index     = position;
      end
    end

    if (!(|staying)) begin
      for (turn = 0; turn < LINKS; turn = turn + 1) begin
        if (refilling[turn]) begin
          pick_next       = refilling;
          pick_next_index = turn[LINK_SEL_W-1:0];
        end
      end
    end

    if (!run_clock_valid && (|seed_candidate)) begin
      for (turn = LINKS - 1; turn >= 0; turn = turn - 1) begin
        if (seed_candidate[turn]) begin
          pick_next       = {LINKS{1'b0}};
          pick_next[turn] = 1'b1;
          pick_next_index = turn[LINK_SEL_W-1:0];
        end
      end
    end
  end

  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_pick
      assign pick_reg[index] = pick_valid_reg & (pick_index_reg == index);
    end
  endgenerate

  // checked only while still offered
  assign pick   = pick_reg & offered & (seed_turn ? seed_link : {LINKS{1'b1}});
  assign picked = |pick;

  // the picked link's word and state, AND-OR selected
  always @* begin
    word_user    = {TUSER_W{1'b0}};
    word_data    = {TDATA_W{1'b0}};
    bound        = {TIME_W{1'b0}};
    bound_valid  = 1'b0;
    timed_out    = 1'b0;
    valid        = {DEPTH{1'b0}};
    keys         = {(DEPTH * KEY_W) {1'b0}};
    head_time    = {TIME_W{1'b0}};
    head_ahead   = 1'b0;
    sorter_empty = 1'b0;
    sorter_full  = 1'b0;
    for (link = 0; link < LINKS; link = link + 1) begin
      if (pick_reg[link]) begin
        word_user    = word_user | s_axis_tuser[TUSER_W*link+:TUSER_W];
        word_data    = word_data | s_axis_tdata[TDATA_W*link+:TDATA_W];
        bound        = bound | link_bound[TIME_W*link+:TIME_W];
        bound_valid  = bound_valid | link_bound_valid[link];
        timed_out    = timed_out | link_timed_out[link];
        valid        = valid | link_valid[DEPTH*link+:DEPTH];
        keys         = keys | link_keys[DEPTH*KEY_W*link+:DEPTH*KEY_W];
        head_time    = head_time | link_head_time[TIME_W*link+:TIME_W];
        head_ahead   = head_ahead | link_head_ahead[link];
        sorter_empty = sorter_empty | link_empty[link];
        sorter_full  = sorter_full | link_full[link];
      end
    end
  end

  // decode
  assign word = {word_user, word_data};
  assign word_kind = word[`BCP_LINK_KIND];
  assign word_single = (word_kind == `BCP_KIND_SINGLE);
  assign word_heartbeat = (word_kind == `BCP_KIND_HEARTBEAT);
  assign word_error = word_kind[1];
  assign word_time = word[`BCP_LINK_TIME];
  assign unused_word_coarse = word[`BCP_LINK_COARSE_HIGH];
  assign word_payload = {word[`BCP_LINK_XTAL], word[`BCP_LINK_ENERGY]};

  // range check against the run clock
  assign {range_high, unused_range_low} = word_time - run_clock;
  assign word_in_range = ~|range_high | (&range_high);

  // late and raise checks against B
  assign word_delta = word_time - bound;
  assign word_late = word_delta[TIME_W-1];
  assign word_above_bound = |word_delta;
  assign raises_bound = (word_delta[TIME_W-2:0] > DISORDER[TIME_W-2:0]);

  // Span checks, distances measured from the earliest entry. The narrow gap
  // is exact for words within 2^26 of B, and a word farther ahead is beyond
  // the span whatever the gap says.
  assign word_far = |word_delta[TIME_W-2:GAP_W-1];
  assign entry_gap = word_time[GAP_W-1:0] - head_time[GAP_W-1:0];
  assign beyond_span = ~sorter_empty &
      (word_far | (~entry_gap[GAP_W-1] & (entry_gap > SORT_SPAN[GAP_W-1:0])));
  assign beyond_cap = word_far | (~entry_gap[GAP_W-1] & (entry_gap > CAP_SPAN[GAP_W-1:0]));

  // An entry stays ahead of the new key unless the new key is strictly
  // earlier, so equal keys keep their arrival order. The sign of
  // stored - new - 1 is wrong only for keys half the key range apart, which
  // the span rule rules out.
  always @* begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      stored_key = keys[slot*KEY_W+:KEY_W];
      distance = stored_key + ~word_time[KEY_W-1:0];
      stays_ahead[slot] = valid[slot] & distance[KEY_W-1];
    end
  end

  always @* begin
    free_slot = {SLOT_W{1'b0}};
    for (row = DEPTH - 1; row >= 0; row = row - 1) begin
      if (!valid[row]) free_slot = row[SLOT_W-1:0];
    end
  end

  // outcome
  assign clock_wait = ~word_error & ~run_clock_valid;
  assign checked = ~timed_out & ~word_error & run_clock_valid & word_in_range;
  assign seeding = checked & ~bound_valid;
  assign single_fits = checked & bound_valid & word_single & ~word_late;
  assign heartbeat_fits = checked & bound_valid & word_heartbeat & ~word_late;
  assign forced = single_fits & sorter_full & head_ahead;
  assign single_store = single_fits & ~sorter_full & ~beyond_span;
  assign single_wait = single_fits & (sorter_full | beyond_span);
  assign heartbeat_keep = heartbeat_fits & word_above_bound & ~beyond_span;
  assign heartbeat_wait = heartbeat_fits & beyond_span;
  assign word_wait = clock_wait | single_wait | heartbeat_wait;
  assign word_kept = seeding | single_store | heartbeat_keep;
  assign word_store = single_store | (seeding & word_single);
  assign single_counted = ~word_wait & word_single;
  assign single_dropped = single_counted & (timed_out | ~word_in_range | (bound_valid & word_late));

  // A forced release raises B to the earliest entry, and a word that waits
  // beyond the span raises it to that entry plus the span, never further.
  // The entry then leaves once the merge takes it.
  assign head_raises = forced | heartbeat_wait | (single_wait & beyond_span & beyond_cap);
  assign word_raises = heartbeat_keep |
      ((single_store | (single_wait & beyond_span)) & raises_bound);
  assign bound_change = seeding | head_raises | word_raises;

  // A single raises B to its time minus DISORDER, a heartbeat to its time.
  // The step is added in the commit cycle, to keep the adder off this one.
  assign use_head = ~seeding & head_raises;
  assign bound_base = use_head ? head_time : word_time;
  assign bound_step = use_head ? (forced ? STEP_NONE : STEP_SPAN) :
      (word_single ? STEP_DISORDER : STEP_NONE);

  always @* begin
    waiting_next = waiting_reg;
    if (picked) waiting_next = (waiting_reg & ~pick) | (pick & {LINKS{word_wait}});
    if (!run_active) waiting_next = {LINKS{1'b0}};
  end

  // outcome registers
  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg         <= {LINK_SEL_W{1'b0}};
      pick_valid_reg   <= 1'b0;
      waiting_reg      <= {LINKS{1'b0}};
      outcome_link_reg <= {LINKS{1'b0}};
      take_reg         <= {LINKS{1'b0}};
      store_reg        <= 1'b0;
      seed_reg         <= 1'b0;
      bound_write_reg  <= 1'b0;
      kept_reg         <= 1'b0;
      single_reg       <= 1'b0;
      drop_reg         <= 1'b0;
      overflow_reg     <= 1'b0;
      error_reg        <= 1'b0;
    end else begin
      if (|pick_next) last_reg <= pick_next_index;
      pick_valid_reg   <= |pick_next;
      pick_index_reg   <= pick_next_index;
      waiting_reg      <= waiting_next;
      outcome_link_reg <= pick;
      take_reg         <= pick & {LINKS{~word_wait}};
      store_reg        <= picked & word_store;
      seed_reg         <= picked & seeding;
      bound_write_reg  <= picked & bound_change;
      kept_reg         <= picked & word_kept;
      single_reg       <= picked & single_counted;
      drop_reg         <= picked & single_dropped;
      overflow_reg     <= picked & forced;
      error_reg        <= picked & ~word_wait & word_error;
    end
  end

  // Payload registers, loaded every cycle to avoid hold muxes. The write
  // entry is the one write data of the four sorters. Its row latch opens in
  // the commit cycle, while the registers hold the entry.
  always @(posedge clk) begin
    bound_base_reg <= bound_base;
    bound_step_reg <= bound_step;
    ahead_reg      <= stays_ahead;
    slot_reg       <= free_slot;
    write_data_reg <= word_payload;
  end

  // A stored single never raises B from the earliest entry, so the base
  // register holds its time and gives the key.
  assign write_entry = {bound_base_reg[KEY_W-1:0], write_data_reg};

  // commit, from the registered outcome only while the run lasts
  assign commit = run_active;

  always @* begin
    case (bound_step_reg)
      STEP_DISORDER: step_value = -DISORDER;
      STEP_SPAN:     step_value = SORT_SPAN;
      default:       step_value = {TIME_W{1'b0}};
    endcase
  end

  assign bound_value = bound_base_reg + step_value;

  always @* begin
    commit_index = {LINK_SEL_W{1'b0}};
    for (outcome = 0; outcome < LINKS; outcome = outcome + 1) begin
      if (outcome_link_reg[outcome]) commit_index = commit_index | outcome[LINK_SEL_W-1:0];
    end
  end

  assign link_write       = pick & {LINKS{word_store}};
  assign link_insert      = outcome_link_reg & {LINKS{commit & store_reg}};
  assign link_bound_write = outcome_link_reg & {LINKS{commit & bound_write_reg}};
  assign link_kept        = outcome_link_reg & {LINKS{commit & kept_reg}};
  assign link_hold        = waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      single_in_reg    <= 1'b0;
      drop_out_reg     <= 1'b0;
      overflow_out_reg <= 1'b0;
      link_error_reg   <= 1'b0;
      event_link_reg   <= {LINK_SEL_W{1'b0}};
    end else begin
      single_in_reg    <= commit & single_reg;
      drop_out_reg     <= commit & drop_reg;
      overflow_out_reg <= commit & overflow_reg;
      link_error_reg   <= commit & error_reg;
      event_link_reg   <= commit_index;
    end
  end

  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_link
      bcp_ingress_link #(
          .MODULE_ID(GROUP_ID * LINKS + index)
      ) lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .run_idle     (link_idle[index]),
          .run_active   (link_active[index]),
          .module_en    (module_en[index]),
          .link_timeout (link_timeout),
          .us_tick      (us_tick),
          .write        (link_write[index]),
          .insert       (link_insert[index]),
          .insert_ahead (ahead_reg),
          .insert_slot  (slot_reg),
          .bound_write  (link_bound_write[index]),
          .bound_seed   (seed_reg),
          .bound_value  (bound_value),
          .kept         (link_kept[index]),
          .hold         (link_hold[index]),
          .pick         (pick[index]),
          .write_entry  (write_entry),
          .bound        (link_bound[TIME_W*index+:TIME_W]),
          .bound_valid  (link_bound_valid[index]),
          .timed_out    (link_timed_out[index]),
          .valid        (link_valid[DEPTH*index+:DEPTH]),
          .keys         (link_keys[DEPTH*KEY_W*index+:DEPTH*KEY_W]),
          .head_time    (link_head_time[TIME_W*index+:TIME_W]),
          .head_ahead   (link_head_ahead[index]),
          .empty        (link_empty[index]),
          .full         (link_full[index]),
          .m_valid      (m_valid[index]),
          .m_single     (m_single[MERGE_SINGLE_W*index+:MERGE_SINGLE_W]),
          .m_ready      (m_ready[index]),
          .m_bound      (m_bound[MERGE_TIME_W*index+:MERGE_TIME_W]),
          .m_bound_valid(m_bound_valid[index]),
          .m_closed     (m_closed[index]),
          .timeout      (timeout[index])
      );
    end
  endgenerate

  // A link outside a run, or disabled, discards its words at once. In a run
  // an enabled link is ready only in the cycle after its word was decided.
  assign s_axis_tready = take_reg | ~module_en | {LINKS{~run_active}};
  assign single_in     = single_in_reg;
  assign drop          = drop_out_reg;
  assign overflow      = overflow_out_reg;
  assign link_error    = link_error_reg;
  assign event_link    = event_link_reg;

endmodule
