`include "bcp_defs.vh"

module bcp_ingress #(
    parameter MODULE_ID = 0
) (
    input                         clk,
    input                         rst_n,
    input  [                63:0] s_axis_tdata,
    input  [                 7:0] s_axis_tuser,
    input                         s_axis_tvalid,
    output                        s_axis_tready,
    input  [`BCP_RUN_STATE_W-1:0] run_state,
    input                         module_en,
    input  [  `BCP_TIMEOUT_W-1:0] link_timeout,
    input                         us_tick,
    output                        m_valid,
    output [   `BCP_SINGLE_W-1:0] m_single,
    input                         m_ready,
    output [     `BCP_TIME_W-1:0] m_bound,
    output                        m_bound_valid,
    output                        m_closed,
    output                        seed_valid,
    output [   `BCP_COARSE_W-1:0] seed_coarse,
    output                        single_in,
    output                        drop,
    output                        overflow,
    output                        timeout,
    output                        link_error
);

  localparam TIME_W = `BCP_TIME_W;
  localparam KEY_W = `BCP_SORT_TIME_W;
  localparam SORT_DATA_W = `BCP_XTAL_W + `BCP_ENERGY_W;
  localparam SORT_DEPTH = 8;
  localparam COUNT_W = $clog2(SORT_DEPTH + 1);
  localparam TIMER_W = `BCP_TIMEOUT_W;
  localparam MOD_W = `BCP_MOD_W;

  // A word within range lies less than 2^24 after B, and the earliest entry
  // lies within 2^17 of B, so their distances fit in 26 signed bits.
  localparam RANGE_W = 24;
  localparam GAP_W = 26;

  localparam [TIME_W-1:0] DISORDER = `BCP_DISORDER;
  localparam [TIME_W-1:0] SORT_SPAN = `BCP_SORT_SPAN;
  localparam [MOD_W-1:0] MODULE_NUMBER = MODULE_ID[MOD_W-1:0];

  // input register
  wire                     link_transfer;
  wire                     held_leaves;

  // held word
  wire [  `BCP_LINK_W-1:0] link_word;
  wire [              1:0] word_kind;
  wire                     word_single;
  wire                     word_heartbeat;
  wire                     word_error;
  wire [       TIME_W-1:0] word_time;
  wire [       TIME_W-1:0] word_time_early;
  wire [  SORT_DATA_W-1:0] word_payload;

  // run and lane state
  wire                     run_idle;
  wire                     run_active;
  wire                     lane_counts;
  wire                     lane_open;
  wire                     lane_closed;
  wire                     word_counts;
  wire                     word_open;

  // sorter
  wire                     sorter_insert;
  wire                     sorter_pop;
  wire [        KEY_W-1:0] sorter_head_key;
  wire [  SORT_DATA_W-1:0] sorter_head_data;
  wire                     sorter_empty;
  wire                     sorter_full;

  // the empty and full flags say all the lane needs
  (* maybe_unused *)
  wire [      COUNT_W-1:0] unused_sorter_count;

  // earliest entry against B
  wire [        KEY_W-1:0] head_offset;
  wire                     head_due;
  wire                     head_ahead;
  wire [       TIME_W-1:0] head_time;
  wire [        KEY_W-1:0] cap_offset;
  wire [       TIME_W-1:0] cap_time;

  // word against B
  wire [       TIME_W-1:0] word_delta;
  wire                     word_late;
  wire                     word_range;
  wire                     word_fits;
  wire [        GAP_W-1:0] cap_gap;
  wire [        GAP_W-1:0] span_gap;
  wire                     beyond_span;
  wire                     beyond_cap;
  wire                     raises_bound;
  wire [        KEY_W-1:0] raise_key;
  wire [        KEY_W-1:0] raise_offset;
  wire                     raise_covers_head;

  // word outcome
  wire                     offer;
  wire                     seeding;
  wire                     checked;
  wire                     single_fits;
  wire                     heartbeat_fits;
  wire                     forced;
  wire                     single_store;
  wire                     single_wait;
  wire                     heartbeat_keep;
  wire                     heartbeat_wait;
  wire                     word_wait;
  wire                     word_kept;
  wire                     transfer;
  wire                     single_counted;
  wire                     single_dropped;

  // registers
  reg                      held_valid_reg;
  reg                      held_valid_next;
  reg                      held_run_reg;
  reg  [  `BCP_LINK_W-1:0] held_word_reg;
  reg  [       TIME_W-1:0] bound_reg;
  reg  [       TIME_W-1:0] bound_next;
  reg                      bound_valid_reg;
  reg                      bound_valid_next;
  reg  [       TIME_W-1:0] bound_out_reg;
  reg  [       TIME_W-1:0] bound_out_next;
  reg                      head_covered;
  reg                      head_valid_reg;
  reg                      head_valid_next;
  reg  [       TIME_W-1:0] head_time_reg;
  reg  [  SORT_DATA_W-1:0] head_data_reg;
  reg  [      TIMER_W-1:0] timer_reg;
  reg  [      TIMER_W-1:0] timer_next;
  reg                      timed_out_reg;
  reg                      timed_out_next;
  reg                      timeout_hit;
  reg                      seed_valid_reg;
  reg  [`BCP_COARSE_W-1:0] seed_coarse_reg;
  reg                      single_in_reg;
  reg                      drop_reg;
  reg                      overflow_reg;
  reg                      timeout_reg;
  reg                      link_error_reg;

  // decode
  assign link_word         = held_word_reg;
  assign word_kind         = link_word[`BCP_LINK_KIND];
  assign word_single       = (word_kind == `BCP_KIND_SINGLE);
  assign word_heartbeat    = (word_kind == `BCP_KIND_HEARTBEAT);
  assign word_error        = word_kind[1];
  assign word_time         = link_word[`BCP_LINK_TIME];
  assign word_time_early   = word_time - DISORDER;
  assign word_payload      = {link_word[`BCP_LINK_XTAL], link_word[`BCP_LINK_ENERGY]};

  // lane state
  assign run_idle          = (run_state == `BCP_STATE_IDLE);
  assign run_active        = (run_state == `BCP_STATE_RUNNING);
  assign lane_counts       = run_active & module_en;
  assign lane_open         = lane_counts & ~timed_out_reg;
  assign lane_closed       = ~run_idle & ~lane_open & ~offer;

  // A held word belongs to the run it was taken in, so a word taken at the
  // edge that starts the drain is still checked and stored as a run word.
  assign word_counts       = held_valid_reg & held_run_reg & module_en;
  assign word_open         = word_counts & ~timed_out_reg;

  // Every stored time lies within 131,071 LSB of B, so the 18-bit difference
  // to B is exact as a signed number and rebuilds the full time.
  assign head_offset       = sorter_head_key - bound_reg[KEY_W-1:0];
  assign head_due          = ~sorter_empty & (~|head_offset | head_offset[KEY_W-1]);
  assign head_ahead        = ~sorter_empty & ~head_due;
  assign head_time         = bound_reg + {{(TIME_W - KEY_W) {head_offset[KEY_W-1]}}, head_offset};
  assign cap_offset        = head_offset + SORT_SPAN[KEY_W-1:0];
  assign cap_time          = bound_reg + {{(TIME_W - KEY_W) {1'b0}}, cap_offset};

  // range checks
  assign word_delta        = word_time - bound_reg;
  assign word_late         = word_delta[TIME_W-1];
  assign word_range        = ~word_late & (|word_delta[TIME_W-2:RANGE_W]);
  assign word_fits         = ~word_late & ~word_range;

  // span checks, distances measured from the earliest entry plus the span
  assign cap_gap           = {{(GAP_W - KEY_W) {1'b0}}, cap_offset};
  assign span_gap          = word_time[GAP_W-1:0] - bound_reg[GAP_W-1:0] - cap_gap;
  assign beyond_span       = ~sorter_empty & ~span_gap[GAP_W-1] & (|span_gap);
  assign beyond_cap        = ~span_gap[GAP_W-1] & (span_gap[GAP_W-2:0] > DISORDER[GAP_W-2:0]);
  assign raises_bound      = (word_delta[RANGE_W-1:0] > DISORDER[RANGE_W-1:0]);
  assign raise_key         = word_heartbeat ? word_time[KEY_W-1:0] : word_time_early[KEY_W-1:0];
  assign raise_offset      = raise_key - sorter_head_key;
  assign raise_covers_head = ~raise_offset[KEY_W-1];

  // outcome
  assign offer             = word_open;
  assign seeding           = offer & ~bound_valid_reg & ~word_error;
  assign checked           = offer & bound_valid_reg;
  assign single_fits       = checked & word_single & word_fits;
  assign heartbeat_fits    = checked & word_heartbeat & word_fits;
  assign forced            = single_fits & sorter_full & head_ahead;
  assign single_store      = single_fits & ~sorter_full & ~beyond_span;
  assign single_wait       = single_fits & (sorter_full | beyond_span);
  assign heartbeat_keep    = heartbeat_fits & ~beyond_span;
  assign heartbeat_wait    = heartbeat_fits & beyond_span;
  assign word_wait         = single_wait | heartbeat_wait;
  assign word_kept         = seeding | single_store | heartbeat_keep;
  assign transfer          = held_valid_reg & ~word_wait;
  assign single_counted    = transfer & word_counts & word_single;
  assign single_dropped    = single_counted & (timed_out_reg | (bound_valid_reg & ~word_fits));

  // tready comes from the held word and lane state only, so no path runs
  // from the link data to tready. A full sorter holds the word even when its
  // head leaves in the same cycle.
  assign held_leaves       = ~word_wait;
  assign s_axis_tready     = ~held_valid_reg | held_leaves;
  assign link_transfer     = s_axis_tvalid & s_axis_tready;

  // The sorter refills the offered head only from an empty output register,
  // which keeps m_ready away from the sorter shift.
  assign sorter_insert     = (seeding & word_single) | single_store;
  assign sorter_pop        = head_due & ~head_valid_reg;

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
      .insert_data (word_payload),
      .pop         (sorter_pop),
      .head_key    (sorter_head_key),
      .head_data   (sorter_head_data),
      .count       (unused_sorter_count),
      .empty       (sorter_empty),
      .full        (sorter_full)
  );

  // A forced release only raises B to the earliest entry. The entry leaves in
  // the next cycle, and the waiting single is checked against the new B then.
  always @* begin
    bound_next       = bound_reg;
    bound_valid_next = bound_valid_reg;
    head_covered     = head_due;

    if (run_idle) begin
      bound_valid_next = 1'b0;
    end else if (seeding) begin
      bound_next       = word_single ? word_time_early : word_time;
      bound_valid_next = 1'b1;
    end else if (forced | (lane_closed & head_ahead)) begin
      bound_next   = head_time;
      head_covered = 1'b1;
    end else if (heartbeat_keep) begin
      bound_next   = word_time;
      head_covered = ~sorter_empty & raise_covers_head;
    end else if (heartbeat_wait | (single_wait & beyond_span & beyond_cap)) begin
      bound_next   = cap_time;
      head_covered = 1'b1;
    end else if ((single_store | (single_wait & beyond_span)) & raises_bound) begin
      bound_next   = word_time_early;
      head_covered = ~sorter_empty & raise_covers_head;
    end
  end

  // The bound shown to the merge also covers the entries still to leave and
  // the offered head, because B can pass entries that have not left yet. An
  // offered head that leaves now still sets the bound for one cycle, which is
  // early but keeps m_ready out of the bound.
  always @* begin
    if (head_valid_reg) bound_out_next = head_time_reg;
    else if (head_covered) bound_out_next = head_time;
    else bound_out_next = bound_next;
  end

  // offered head
  always @* begin
    head_valid_next = head_valid_reg;

    if (run_idle) head_valid_next = 1'b0;
    else if (sorter_pop) head_valid_next = 1'b1;
    else if (m_ready) head_valid_next = 1'b0;
  end

  // input register
  always @* begin
    held_valid_next = held_valid_reg;

    if (link_transfer) held_valid_next = 1'b1;
    else if (held_leaves) held_valid_next = 1'b0;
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
      held_valid_reg  <= 1'b0;
      held_run_reg    <= 1'b0;
      bound_valid_reg <= 1'b0;
      head_valid_reg  <= 1'b0;
      timer_reg       <= {TIMER_W{1'b0}};
      timed_out_reg   <= 1'b0;
      seed_valid_reg  <= 1'b0;
      single_in_reg   <= 1'b0;
      drop_reg        <= 1'b0;
      overflow_reg    <= 1'b0;
      timeout_reg     <= 1'b0;
      link_error_reg  <= 1'b0;
    end else begin
      held_valid_reg <= held_valid_next;
      if (link_transfer) held_run_reg <= run_active;
      bound_valid_reg <= bound_valid_next;
      head_valid_reg  <= head_valid_next;
      timer_reg       <= timer_next;
      timed_out_reg   <= timed_out_next;
      seed_valid_reg  <= seeding;
      single_in_reg   <= single_counted;
      drop_reg        <= single_dropped;
      overflow_reg    <= forced;
      timeout_reg     <= timeout_hit;
      link_error_reg  <= transfer & word_counts & word_error;
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (link_transfer) held_word_reg <= {s_axis_tuser, s_axis_tdata};
    bound_reg     <= bound_next;
    bound_out_reg <= bound_out_next;
    if (sorter_pop) begin
      head_time_reg <= head_time;
      head_data_reg <= sorter_head_data;
    end
    if (seeding) seed_coarse_reg <= link_word[`BCP_LINK_COARSE];
  end

  assign m_valid       = head_valid_reg;
  assign m_single      = {head_time_reg, MODULE_NUMBER, head_data_reg};
  assign m_bound       = bound_out_reg;
  assign m_bound_valid = bound_valid_reg & ~run_idle;
  assign m_closed      = lane_closed & sorter_empty & ~head_valid_reg;
  assign seed_valid    = seed_valid_reg;
  assign seed_coarse   = seed_coarse_reg;
  assign single_in     = single_in_reg;
  assign drop          = drop_reg;
  assign overflow      = overflow_reg;
  assign timeout       = timeout_reg;
  assign link_error    = link_error_reg;

endmodule
