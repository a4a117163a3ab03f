`include "bcp_defs.vh"

module bcp_ingress #(
    parameter MODULE_ID = 0
) (
    input                            clk,
    input                            rst_n,
    input  [                   63:0] s_axis_tdata,
    input  [                    7:0] s_axis_tuser,
    input                            s_axis_tvalid,
    output                           s_axis_tready,
    input  [   `BCP_RUN_STATE_W-1:0] run_state,
    input                            module_en,
    input  [     `BCP_TIMEOUT_W-1:0] link_timeout,
    input                            us_tick,
    input  [        `BCP_TIME_W-1:0] run_clock,
    input                            run_clock_valid,
    output                           m_valid,
    output [`BCP_MERGE_SINGLE_W-1:0] m_single,
    input                            m_ready,
    output [  `BCP_MERGE_TIME_W-1:0] m_bound,
    output                           m_bound_valid,
    output                           m_closed,
    output                           seed_request,
    output [   `BCP_SEED_TIME_W-1:0] seed_time,
    output                           single_in,
    output                           drop,
    output                           overflow,
    output                           timeout,
    output                           link_error
);

  localparam TIME_W = `BCP_TIME_W;
  localparam MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam SEED_TIME_W = `BCP_SEED_TIME_W;
  localparam KEY_W = `BCP_SORT_TIME_W;
  localparam SORT_DATA_W = `BCP_XTAL_W + `BCP_ENERGY_W;
  localparam SORT_DEPTH = 8;
  localparam COUNT_W = $clog2(SORT_DEPTH + 1);
  localparam TIMER_W = `BCP_TIMEOUT_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam UPPER_W = TIME_W - KEY_W;

  localparam RANGE_W = 24;
  localparam GAP_W = 27;
  localparam NEAR_W = KEY_W - 2;
  localparam [COUNT_W-1:0] ROOM_LIMIT = SORT_DEPTH - 1;

  localparam [TIME_W-1:0] DISORDER = `BCP_DISORDER;
  localparam [TIME_W-1:0] SORT_SPAN = `BCP_SORT_SPAN;
  localparam [TIME_W-1:0] CAP_SPAN = `BCP_SORT_SPAN + `BCP_DISORDER;
  localparam [MOD_W-1:0] MODULE_NUMBER = MODULE_ID[MOD_W-1:0];

  // input register
  wire [ `BCP_LINK_W-1:0] link_word;
  wire                    link_transfer;
  wire [             1:0] link_kind;
  wire [ TIME_W-1:NEAR_W] link_high;

  // only the upper bits of the distance to B tell whether the word is near
  (* maybe_unused *)
  wire [      NEAR_W-1:0] unused_link_low;

  wire                    link_may_wait;
  wire                    link_leaves;
  wire                    held_leaves;

  // held word
  wire                    word_single;
  wire                    word_heartbeat;
  wire                    word_error;
  wire [      TIME_W-1:0] word_time;
  wire [      TIME_W-1:0] raise_time;

  // run and lane state
  wire                    run_idle;
  wire                    run_active;
  wire                    lane_open;
  wire                    lane_closed;
  wire                    word_counts;
  wire                    word_timestamped;
  wire                    word_open;

  // sorter
  wire                    sorter_insert;
  wire                    sorter_pop;
  wire [       KEY_W-1:0] sorter_head_key;
  wire [ SORT_DATA_W-1:0] sorter_head_data;
  wire                    sorter_empty;
  wire                    sorter_full;
  wire [     COUNT_W-1:0] sorter_count;

  // earliest entry against B
  wire [         KEY_W:0] head_difference;
  wire [       KEY_W-1:0] head_offset;
  wire                    head_below;
  wire                    head_due;
  wire                    head_ahead;
  wire [     UPPER_W-1:0] head_upper;
  wire [      TIME_W-1:0] head_time;
  wire                    head_raises;
  wire                    word_raises;
  wire                    cap_select;
  wire [      TIME_W-1:0] head_raise_time;

  // word against R and B
  wire [TIME_W-1:RANGE_W] range_high;

  // the range check needs only the upper bits of the distance to R
  (* maybe_unused *)
  wire [     RANGE_W-1:0] unused_range_low;

  wire                    word_in_range;
  wire [      TIME_W-1:0] word_delta;
  wire                    word_late;
  wire                    word_above_bound;
  wire                    word_far;
  wire                    raises_bound;
  wire [       GAP_W-1:0] entry_gap;
  wire                    beyond_span;
  wire                    beyond_cap;

  // word outcome
  wire                    offer;
  wire                    clock_wait;
  wire                    seeding;
  wire                    checked;
  wire                    single_fits;
  wire                    heartbeat_fits;
  wire                    forced;
  wire                    single_store;
  wire                    single_wait;
  wire                    heartbeat_keep;
  wire                    heartbeat_wait;
  wire                    word_wait;
  wire                    word_kept;
  wire                    transfer;
  wire                    single_counted;
  wire                    single_dropped;

  // registers
  reg                     ready_reg;
  reg                     ready_next;
  reg                     held_valid_reg;
  reg                     held_valid_next;
  reg                     held_run_reg;
  reg  [             1:0] held_kind_reg;
  reg  [ SEED_TIME_W-1:0] held_time_reg;
  reg  [ SORT_DATA_W-1:0] held_data_reg;
  reg  [      TIME_W-1:0] bound_reg;
  reg  [      TIME_W-1:0] bound_next;
  reg                     bound_valid_reg;
  reg                     bound_valid_next;
  reg  [     TIMER_W-1:0] timer_reg;
  reg  [     TIMER_W-1:0] timer_next;
  reg                     timed_out_reg;
  reg                     timed_out_next;
  reg                     timeout_hit;
  reg                     single_in_reg;
  reg                     drop_reg;
  reg                     overflow_reg;
  reg                     timeout_reg;
  reg                     link_error_reg;

  // decode
  assign word_single = (held_kind_reg == `BCP_KIND_SINGLE);
  assign word_heartbeat = (held_kind_reg == `BCP_KIND_HEARTBEAT);
  assign word_error = held_kind_reg[1];
  assign word_time = held_time_reg[TIME_W-1:0];

  // a single raises B to its time minus DISORDER, a heartbeat to its time
  assign raise_time = word_time - (word_single ? DISORDER : {TIME_W{1'b0}});

  // lane state
  assign run_idle = (run_state == `BCP_STATE_IDLE);
  assign run_active = (run_state == `BCP_STATE_RUNNING);
  assign lane_open = run_active & module_en & ~timed_out_reg;
  assign lane_closed = ~run_idle & ~lane_open & ~offer;

  // A held word belongs to the run it was taken in, so a word taken at the
  // edge that starts the drain is still checked and stored as a run word.
  assign word_counts = held_valid_reg & held_run_reg & module_en;
  assign word_timestamped = word_counts & ~word_error;
  assign word_open = word_counts & ~timed_out_reg;

  // Every stored time lies within 131,071 LSB of B, so the 18-bit difference
  // to B is exact as a signed number. The low bits of the entry are its key,
  // and the upper bits are those of B moved by the borrow or carry.
  assign head_difference = {1'b0, sorter_head_key} - {1'b0, bound_reg[KEY_W-1:0]};
  assign head_offset = head_difference[KEY_W-1:0];
  assign head_below = head_difference[KEY_W];
  assign head_due = ~sorter_empty & (~|head_offset | head_offset[KEY_W-1]);
  assign head_ahead = ~sorter_empty & ~head_due;
  assign head_upper      = bound_reg[TIME_W-1:KEY_W] +
      {{(UPPER_W - 1) {head_offset[KEY_W-1] & ~head_below}}, head_offset[KEY_W-1] ^ head_below};
  assign head_time = {head_upper, sorter_head_key};

  // range check against the run clock
  assign {range_high, unused_range_low} = word_time - run_clock;
  assign word_in_range = ~|range_high | (&range_high);

  // late and raise checks against B
  assign word_delta = word_time - bound_reg;
  assign word_late = word_delta[TIME_W-1];
  assign word_above_bound = |word_delta;
  assign raises_bound = (word_delta[TIME_W-2:0] > DISORDER[TIME_W-2:0]);

  // Span checks, distances measured from the earliest entry. The narrow gap
  // is exact for words within 2^26 of B, and a word farther ahead is beyond
  // the span whatever the gap says.
  assign word_far = |word_delta[TIME_W-2:GAP_W-1];
  assign entry_gap = word_delta[GAP_W-1:0] -
      {{(GAP_W - KEY_W) {head_offset[KEY_W-1]}}, head_offset};
  assign beyond_span = ~sorter_empty &
      (word_far | (~entry_gap[GAP_W-1] & (entry_gap > SORT_SPAN[GAP_W-1:0])));
  assign beyond_cap = word_far | (~entry_gap[GAP_W-1] & (entry_gap > CAP_SPAN[GAP_W-1:0]));

  // outcome
  assign offer = word_open;
  assign clock_wait = word_timestamped & ~run_clock_valid;
  assign checked = offer & ~word_error & run_clock_valid & word_in_range;
  assign seeding = checked & ~bound_valid_reg;
  assign single_fits = checked & bound_valid_reg & word_single & ~word_late;
  assign heartbeat_fits = checked & bound_valid_reg & word_heartbeat & ~word_late;
  assign forced = single_fits & sorter_full & head_ahead;
  assign single_store = single_fits & ~sorter_full & ~beyond_span;
  assign single_wait = single_fits & (sorter_full | beyond_span);
  assign heartbeat_keep = heartbeat_fits & word_above_bound & ~beyond_span;
  assign heartbeat_wait = heartbeat_fits & beyond_span;
  assign word_wait = clock_wait | single_wait | heartbeat_wait;
  assign word_kept = seeding | single_store | heartbeat_keep;
  assign transfer = held_valid_reg & ~word_wait;
  assign single_counted = transfer & word_counts & word_single;
  assign single_dropped = single_counted &
      (timed_out_reg | ~word_in_range | (bound_valid_reg & word_late));

  // tready is a flop, so the wait checks of the held word stay off the link.
  // After a run word is taken it stays high only when that word cannot wait
  // in the next cycle. The word is then less than 2^16 above B and no entry
  // is more than 2^16 below it, so it lies within the span of every entry,
  // and a sorter of at most six entries still has room after this cycle's
  // insert.
  assign link_word = {s_axis_tuser, s_axis_tdata};
  assign link_kind = link_word[`BCP_LINK_KIND];
  assign {link_high, unused_link_low} = link_word[TIME_W-1:0] - bound_reg;
  assign link_may_wait = run_active & module_en & ~link_kind[1];
  assign link_leaves = bound_valid_reg & run_clock_valid & (sorter_count < ROOM_LIMIT) &
      ~|link_high &
      (sorter_empty | ~head_offset[KEY_W-1] | head_offset[KEY_W-2]);
  assign held_leaves = ~word_wait;
  assign s_axis_tready = ready_reg;
  assign link_transfer = s_axis_tvalid & ready_reg;

  assign sorter_insert = (seeding & word_single) | single_store;
  assign sorter_pop = m_valid & m_ready;

  bcp_sorter #(
      .DEPTH (SORT_DEPTH),
      .KEY_W (KEY_W),
      .DATA_W(SORT_DATA_W)
  ) sorter (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (run_idle),
      .insert_valid(sorter_insert),
      .insert_key  (word_time[KEY_W-1:0]),
      .insert_data (held_data_reg),
      .pop         (sorter_pop),
      .head_key    (sorter_head_key),
      .head_data   (sorter_head_data),
      .count       (sorter_count),
      .empty       (sorter_empty),
      .full        (sorter_full)
  );

  // A forced release, and a closed lane, raise B to the earliest entry, and
  // a word that waits beyond the span raises it to that entry plus the span.
  // The entry then leaves once the merge takes it, and a waiting single is
  // checked against the new B after that. A released entry never raises B,
  // because it is due.
  assign head_raises = forced | (lane_closed & head_ahead) | heartbeat_wait |
      (single_wait & beyond_span & beyond_cap);
  assign word_raises = heartbeat_keep |
      ((single_store | (single_wait & beyond_span)) & raises_bound);
  assign cap_select = ~forced & ~(lane_closed & head_ahead);
  assign head_raise_time = head_time + (cap_select ? SORT_SPAN : {TIME_W{1'b0}});

  always @* begin
    bound_next       = bound_reg;
    bound_valid_next = bound_valid_reg;

    if (run_idle) begin
      bound_valid_next = 1'b0;
    end else if (seeding) begin
      bound_next       = raise_time;
      bound_valid_next = 1'b1;
    end else if (head_raises) begin
      bound_next = head_raise_time;
    end else if (word_raises) begin
      bound_next = raise_time;
    end
  end

  // input register
  always @* begin
    held_valid_next = held_valid_reg;
    ready_next      = 1'b1;

    if (link_transfer) begin
      held_valid_next = 1'b1;
      ready_next      = ~link_may_wait | link_leaves;
    end else if (held_leaves) begin
      held_valid_next = 1'b0;
    end else begin
      ready_next = 1'b0;
    end
  end

  // link timer
  always @* begin
    timer_next     = timer_reg;
    timed_out_next = timed_out_reg;
    timeout_hit    = 1'b0;

    if (run_idle) begin
      timer_next     = {TIMER_W{1'b0}};
      timed_out_next = 1'b0;
    end else if (lane_open) begin
      if (word_kept) begin
        timer_next = {TIMER_W{1'b0}};
      end else if (~word_wait & us_tick) begin
        timer_next = timer_reg + 1'b1;
        if ((link_timeout != {TIMER_W{1'b0}}) && (timer_next == link_timeout)) begin
          timed_out_next = 1'b1;
          timeout_hit    = 1'b1;
        end
      end
    end
  end

  // control registers, events one cycle after the word leaves the register
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg       <= 1'b1;
      held_valid_reg  <= 1'b0;
      held_run_reg    <= 1'b0;
      bound_valid_reg <= 1'b0;
      timer_reg       <= {TIMER_W{1'b0}};
      timed_out_reg   <= 1'b0;
      single_in_reg   <= 1'b0;
      drop_reg        <= 1'b0;
      overflow_reg    <= 1'b0;
      timeout_reg     <= 1'b0;
      link_error_reg  <= 1'b0;
    end else begin
      ready_reg      <= ready_next;
      held_valid_reg <= held_valid_next;
      if (link_transfer) held_run_reg <= run_active;
      bound_valid_reg <= bound_valid_next;
      timer_reg       <= timer_next;
      timed_out_reg   <= timed_out_next;
      single_in_reg   <= single_counted;
      drop_reg        <= single_dropped;
      overflow_reg    <= forced;
      timeout_reg     <= timeout_hit;
      link_error_reg  <= transfer & word_counts & word_error;
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (link_transfer) begin
      held_kind_reg <= link_kind;
      held_time_reg <= link_word[SEED_TIME_W-1:0];
      held_data_reg <= {link_word[`BCP_LINK_XTAL], link_word[`BCP_LINK_ENERGY]};
    end
    bound_reg <= bound_next;
  end

  // The merge sees the earliest entry once it is due and B otherwise. The
  // bound is meaningless beside a head, because the node compares the head.
  assign m_valid       = head_due & ~run_idle;
  assign m_single      = {head_time[MERGE_TIME_W-1:0], MODULE_NUMBER, sorter_head_data};
  assign m_bound       = bound_reg[MERGE_TIME_W-1:0];
  assign m_bound_valid = bound_valid_reg & ~run_idle;
  assign m_closed      = lane_closed & sorter_empty;
  assign seed_request  = clock_wait;
  assign seed_time     = held_time_reg;
  assign single_in     = single_in_reg;
  assign drop          = drop_reg;
  assign overflow      = overflow_reg;
  assign timeout       = timeout_reg;
  assign link_error    = link_error_reg;

endmodule
