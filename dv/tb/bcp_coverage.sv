`include "bcp_defs.vh"

module bcp_coverage (
    input logic                                clk,
    input logic                                rst_n,
    input logic [`BCP_NUM_MOD*`BCP_DATA_W-1:0] s_axis_tdata,
    input logic [          `BCP_NUM_MOD*8-1:0] s_axis_tuser,
    input logic [            `BCP_NUM_MOD-1:0] s_axis_tvalid,
    input logic [            `BCP_NUM_MOD-1:0] s_axis_tready,
    input logic                                m_axi_awvalid,
    input logic                                m_axi_awready,
    input logic [               `BCP_ID_W-1:0] m_axi_bid,
    input logic [                         1:0] m_axi_bresp,
    input logic                                m_axi_bvalid,
    input logic                                m_axi_bready,
    input logic                                m_axi_arvalid,
    input logic                                m_axi_arready,
    input logic [                         1:0] m_axi_rresp,
    input logic                                m_axi_rvalid,
    input logic                                m_axi_rready,
    input logic [        `BCP_RUN_STATE_W-1:0] run_state,
    input logic [            `BCP_NUM_MOD-1:0] module_en,
    input logic [           `BCP_POLICY_W-1:0] policy,
    input logic [              `BCP_WIN_W-1:0] coinc_win,
    input logic [             `BCP_ADDR_W-1:0] list_size,
    input logic [             `BCP_ADDR_W-1:0] list_tail,
    input logic [             `BCP_ADDR_W-1:0] list_head,
    input logic [            `BCP_NUM_MOD-1:0] drop,
    input logic [            `BCP_NUM_MOD-1:0] timeout,
    input logic                                coinc_valid,
    input logic                                coinc_ready,
    input logic [           `BCP_SINGLE_W-1:0] coinc_single,
    input logic                                delay_overflow,
    input logic                                hist_valid,
    input logic                                hist_ready,
    input logic [             `BCP_ADDR_W-1:0] hist_address,
    input logic                                hist_arvalid,
    input logic                                hist_arready,
    input logic [             `BCP_ADDR_W-1:0] hist_araddr,
    input logic                                hist_rvalid,
    input logic                                hist_rready,
    input logic                                hist_awvalid,
    input logic                                hist_awready,
    input logic [             `BCP_ADDR_W-1:0] hist_awaddr,
    input logic                                hist_bvalid,
    input logic                                hist_bready
);

  localparam int LANES = `BCP_NUM_MOD;
  localparam int EXAMINED = 8;
  localparam int HISTORY = 8;
  localparam int QUIET_CYCLES = 6_400;
  localparam int BURST_SINGLES = 1_000;
  localparam int RECENT_CYCLES = 64;
  localparam int STOP_BURST_SINGLES = 16;
  localparam logic [31:0] RANGE_LIMIT = `BCP_RANGE_LIMIT;

  typedef enum int {
    MULTIPLICITY_NONE,
    MULTIPLICITY_ONE,
    MULTIPLICITY_TWO_TO_EIGHT,
    MULTIPLICITY_NINE_OR_MORE
  } multiplicity_t;

  typedef enum int {
    EDGE_AT,
    EDGE_PAST
  } edge_t;

  typedef enum int {
    SAME_WORD_QUEUED,
    SAME_WORD_READ_IN_FLIGHT,
    SAME_WORD_WRITE_AWAITING_B
  } same_word_t;

  typedef enum int {
    FULL_DELAY_BUFFER,
    FULL_LIST_RING,
    FULL_LIST_RING_EXACTLY
  } full_t;

  typedef enum int {
    LANE_TIMEOUT,
    LANE_RANGE_DROP,
    LANE_LATE_DROP,
    LANE_CLOSED_DROP
  } lane_event_t;

  typedef enum int {
    ERROR_LIST_WRITE,
    ERROR_HIST_WRITE,
    ERROR_HIST_READ
  } axi_error_t;

  typedef enum int {
    RESET_RUNNING_TRAFFIC,
    RESET_DRAINING,
    RESET_AXI_OUTSTANDING
  } reset_t;

  typedef struct {
    logic [31:0] opener_time;
    int          examined;
    int          followers;
  } window_t;

  logic          [             31:0] single_time;
  logic          [ `BCP_GXTAL_W-1:0] single_crystal;
  logic          [             31:0] window;
  logic                              running;
  logic                              active;

  // sampled values
  logic          [`BCP_POLICY_W-1:0] window_policy;
  multiplicity_t                     window_multiplicity;
  edge_t                             edge_kind;
  same_word_t                        same_word_kind;
  full_t                             full_kind;
  lane_event_t                       lane_event;
  axi_error_t                        error_kind;
  reset_t                            reset_kind;

  covergroup window_cg;
    policy_cp: coverpoint window_policy {
      bins take_all_goods = {`BCP_POLICY_TAKE_ALL_GOODS};
      bins kill_multiples = {`BCP_POLICY_KILL_MULTIPLES};
      bins max_energy = {`BCP_POLICY_MAX_ENERGY};
    }
    multiplicity_cp: coverpoint window_multiplicity {
      bins one_pair = {MULTIPLICITY_ONE};
      bins two_to_eight = {MULTIPLICITY_TWO_TO_EIGHT};
      bins nine_or_more = {MULTIPLICITY_NINE_OR_MORE};
    }
    policy_x_multiplicity: cross policy_cp, multiplicity_cp;
  endgroup

  covergroup wrap_cg;
    wrap_cp: coverpoint 1'b1 {bins inside_prompt_window = {1'b1};}
  endgroup

  covergroup repeat_cg;
    repeat_cp: coverpoint 1'b1 {bins same_crystal_inside_window = {1'b1};}
  endgroup

  covergroup edge_cg;
    edge_cp: coverpoint edge_kind {
      bins delta_t_at_edge = {EDGE_AT}; bins delta_t_one_past_edge = {EDGE_PAST};
    }
  endgroup

  covergroup silence_cg;
    silence_cp: coverpoint 1'b1 {bins silent_100us_others_burst = {1'b1};}
  endgroup

  covergroup same_word_cg;
    same_word_cp: coverpoint same_word_kind {
      bins read_in_flight = {SAME_WORD_READ_IN_FLIGHT};
      bins write_awaiting_b = {SAME_WORD_WRITE_AWAITING_B};
    }
  endgroup

  covergroup stop_cg;
    stop_cp: coverpoint 1'b1 {bins run_0_during_burst = {1'b1};}
  endgroup

  covergroup full_cg;
    full_cp: coverpoint full_kind {
      bins delay_buffer = {FULL_DELAY_BUFFER};
      bins list_ring_within_a_burst = {FULL_LIST_RING};
      bins list_ring_exactly = {FULL_LIST_RING_EXACTLY};
    }
  endgroup

  covergroup lane_cg;
    lane_event_cp: coverpoint lane_event {
      bins link_timeout = {LANE_TIMEOUT};
      bins range_drop = {LANE_RANGE_DROP};
      bins late_drop = {LANE_LATE_DROP};
      bins closed_lane_drop = {LANE_CLOSED_DROP};
    }
  endgroup

  covergroup axi_error_cg;
    axi_error_cp: coverpoint error_kind {
      bins list_write = {ERROR_LIST_WRITE};
      bins hist_write = {ERROR_HIST_WRITE};
      bins hist_read = {ERROR_HIST_READ};
    }
  endgroup

  covergroup reset_cg;
    reset_cp: coverpoint reset_kind {
      bins running_with_traffic = {RESET_RUNNING_TRAFFIC};
      bins draining = {RESET_DRAINING};
      bins axi_outstanding = {RESET_AXI_OUTSTANDING};
    }
  endgroup

  window_cg    window_cover = new;
  wrap_cg      wrap_cover = new;
  repeat_cg    repeat_cover = new;
  edge_cg      edge_cover = new;
  silence_cg   silence_cover = new;
  same_word_cg same_word_cover = new;
  stop_cg      stop_cover = new;
  full_cg      full_cover = new;
  lane_cg      lane_cover = new;
  axi_error_cg axi_error_cover = new;
  reset_cg     reset_cover = new;

  assign single_time    = coinc_single[`BCP_SINGLE_TIME];
  assign single_crystal = coinc_single[`BCP_SINGLE_GXTAL];
  assign window         = 32'(coinc_win);
  assign running        = run_state == `BCP_STATE_RUNNING;
  assign active         = run_state != `BCP_STATE_IDLE;

  function automatic logic [31:0] distance(input logic [31:0] later, input logic [31:0] earlier);
    return later - earlier;
  endfunction

  function automatic logic reaches(input logic [31:0] later, input logic [31:0] earlier,
                                   input logic [31:0] limit);
    logic [31:0] delta;
    delta = later - earlier;
    return !delta[31] && delta <= limit;
  endfunction

  // coincidence input: repeat hits, window edges, wrap and window multiplicity
  logic [31:0] recent_time[$];
  logic [`BCP_GXTAL_W-1:0] recent_crystal[$];
  window_t pending[$];
  logic opened;
  logic [31:0] last_opener_time;

  function automatic void close_window(window_t window_state, logic truncated);
    window_policy = policy;
    if (truncated) window_multiplicity = MULTIPLICITY_NINE_OR_MORE;
    else if (window_state.followers >= 2) window_multiplicity = MULTIPLICITY_TWO_TO_EIGHT;
    else if (window_state.followers == 1) window_multiplicity = MULTIPLICITY_ONE;
    else window_multiplicity = MULTIPLICITY_NONE;
    if (window_multiplicity != MULTIPLICITY_NONE) window_cover.sample();
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      // windows still open when the run ends had nothing more to examine
      if (rst_n) foreach (pending[i]) close_window(pending[i], 1'b0);
      recent_time.delete();
      recent_crystal.delete();
      pending.delete();
      opened = 1'b0;
    end else if (coinc_valid && coinc_ready) begin
      logic repeat_hit;
      window_t next_pending[$];

      // block variables are static, so the queue is emptied by hand
      next_pending.delete();

      // the singles before this one
      repeat_hit = 1'b0;
      foreach (recent_time[i]) begin
        if (reaches(single_time, recent_time[i], window)) begin
          if (recent_crystal[i] == single_crystal) repeat_hit = 1'b1;
          if (single_time < recent_time[i]) wrap_cover.sample();
        end
        if (distance(single_time, recent_time[i]) == window) begin
          edge_kind = EDGE_AT;
          edge_cover.sample();
        end
        if (distance(single_time, recent_time[i]) == window + 32'd1) begin
          edge_kind = EDGE_PAST;
          edge_cover.sample();
        end
      end
      if (repeat_hit) repeat_cover.sample();

      // open prompt windows
      foreach (pending[i]) begin
        window_t window_state;
        window_state = pending[i];
        if (window_state.examined == EXAMINED) begin
          close_window(window_state, reaches(single_time, window_state.opener_time, window));
        end else if (!reaches(single_time, window_state.opener_time, window)) begin
          close_window(window_state, 1'b0);
        end else begin
          window_state.examined++;
          if (!repeat_hit) window_state.followers++;
          next_pending.push_back(window_state);
        end
      end
      pending = next_pending;

      // a new opener
      if (!repeat_hit && (policy == `BCP_POLICY_TAKE_ALL_GOODS || !opened || !reaches(
              single_time, last_opener_time, window
          ))) begin
        pending.push_back('{single_time, 0, 0});
        opened = 1'b1;
        last_opener_time = single_time;
      end

      recent_time.push_front(single_time);
      recent_crystal.push_front(single_crystal);
      if (recent_time.size() > HISTORY) begin
        void'(recent_time.pop_back());
        void'(recent_crystal.pop_back());
      end
    end
  end

  // link traffic
  int unsigned quiet_cycles[LANES];
  longint unsigned singles_at_quiet_start[LANES];
  longint unsigned total_singles;
  int unsigned recent_singles[$];
  int unsigned recent_transfers[$];
  int unsigned recent_single_sum;
  int unsigned recent_transfer_sum;
  logic [31:0] last_single_time[LANES];
  logic [31:0] earlier_single_time[LANES];
  int unsigned lane_singles[LANES];
  logic closed_lane[LANES];
  logic seeded;
  logic [31:0] run_clock;

  // the range check of the specification against the rebuilt run clock
  function automatic logic in_range(input logic [31:0] word_time);
    return reaches(word_time + RANGE_LIMIT, run_clock, 2 * RANGE_LIMIT - 1);
  endfunction
  logic [`BCP_RUN_STATE_W-1:0] previous_state;

  always @(posedge clk) begin
    int unsigned singles_now;
    int unsigned transfers_now;
    singles_now   = 0;
    transfers_now = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (s_axis_tvalid[lane] && s_axis_tready[lane]) begin
        transfers_now++;
        if (s_axis_tuser[8*lane+6+:2] == `BCP_KIND_SINGLE) begin
          singles_now++;
          lane_singles[lane]++;
          earlier_single_time[lane] = last_single_time[lane];
          last_single_time[lane] = s_axis_tdata[64*lane+:32];
        end
      end
    end

    // run clock, seeded from the first word of the run
    if (!rst_n || !active) begin
      seeded = 1'b0;
    end else if (seeded) begin
      run_clock = run_clock + `BCP_RUN_CLOCK_STEP;
    end else begin
      for (int lane = LANES - 1; lane >= 0; lane--)
      if (module_en[lane] && s_axis_tvalid[lane] && s_axis_tready[lane] &&
            !s_axis_tuser[8*lane+7]) begin
        run_clock = s_axis_tdata[64*lane+:32];
        seeded = 1'b1;
      end
    end

    // one module sends no single while the others burst, heartbeats go on
    total_singles += singles_now;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || !running || !module_en[lane] || (s_axis_tvalid[lane] && s_axis_tready[lane] &&
                                                      s_axis_tuser[8*lane+6+:2] == `BCP_KIND_SINGLE)) begin
        quiet_cycles[lane] = 0;
        singles_at_quiet_start[lane] = total_singles;
      end else begin
        quiet_cycles[lane]++;
        if (quiet_cycles[lane] == QUIET_CYCLES &&
            total_singles - singles_at_quiet_start[lane] >= BURST_SINGLES)
          silence_cover.sample();
      end
    end

    // traffic of the last cycles
    recent_singles.push_back(singles_now);
    recent_transfers.push_back(transfers_now);
    recent_single_sum += singles_now;
    recent_transfer_sum += transfers_now;
    if (recent_singles.size() > RECENT_CYCLES) begin
      recent_single_sum -= recent_singles.pop_front();
      recent_transfer_sum -= recent_transfers.pop_front();
    end

    // RUN = 0 during a burst
    if (rst_n && previous_state == `BCP_STATE_RUNNING && run_state == `BCP_STATE_DRAINING &&
        recent_single_sum >= STOP_BURST_SINGLES)
      stop_cover.sample();
    previous_state = rst_n ? run_state : `BCP_STATE_IDLE;

    // lane timeouts and drops
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || !active) begin
        closed_lane[lane]  = 1'b0;
        lane_singles[lane] = 0;
      end
      if (rst_n && timeout[lane]) begin
        lane_event = LANE_TIMEOUT;
        lane_cover.sample();
      end
      if (rst_n && drop[lane]) begin
        if (closed_lane[lane]) lane_event = LANE_CLOSED_DROP;
        else if (seeded && lane_singles[lane] != 0 && (!in_range(
                last_single_time[lane]
            ) || (lane_singles[lane] > 1 && !in_range(
                earlier_single_time[lane]
            ))))
          lane_event = LANE_RANGE_DROP;
        else lane_event = LANE_LATE_DROP;
        lane_cover.sample();
      end
      if (rst_n && timeout[lane]) closed_lane[lane] = 1'b1;
    end
  end

  // histogram reads and writes in flight
  logic [`BCP_ADDR_W-1:0] reads_in_flight[$];
  logic [`BCP_ADDR_W-1:0] writes_in_flight[$];
  logic [`BCP_ADDR_W-1:0] previous_address;
  logic previous_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_in_flight.delete();
      writes_in_flight.delete();
      previous_valid = 1'b0;
    end else begin
      if (hist_valid && hist_ready) begin
        if (previous_valid && hist_address == previous_address) begin
          same_word_kind = SAME_WORD_QUEUED;
          foreach (writes_in_flight[i])
          if (writes_in_flight[i] == hist_address) same_word_kind = SAME_WORD_WRITE_AWAITING_B;
          foreach (reads_in_flight[i])
          if (reads_in_flight[i] == hist_address) same_word_kind = SAME_WORD_READ_IN_FLIGHT;
          same_word_cover.sample();
        end
        previous_address = hist_address;
        previous_valid   = 1'b1;
      end
      if (!active) previous_valid = 1'b0;
      if (hist_rvalid && hist_rready && reads_in_flight.size() != 0)
        void'(reads_in_flight.pop_front());
      if (hist_bvalid && hist_bready && writes_in_flight.size() != 0)
        void'(writes_in_flight.pop_front());
      if (hist_arvalid && hist_arready) reads_in_flight.push_back(hist_araddr);
      if (hist_awvalid && hist_awready) writes_in_flight.push_back(hist_awaddr);
    end
  end

  // full delay buffer and list ring, AXI errors
  logic [`BCP_ADDR_W-1:0] previous_head;
  logic [`BCP_ADDR_W-1:0] ring_used;
  int unsigned axi_outstanding;

  assign ring_used = list_head >= list_tail ? list_head - list_tail : list_head - list_tail + list_size;

  always @(posedge clk) begin
    if (rst_n && delay_overflow) begin
      full_kind = FULL_DELAY_BUFFER;
      full_cover.sample();
    end
    if (rst_n && active && list_head != previous_head && list_size > 32'd128) begin
      if (ring_used == list_size - 32'd8) begin
        full_kind = FULL_LIST_RING_EXACTLY;
        full_cover.sample();
      end else if (ring_used >= list_size - 32'd128) begin
        full_kind = FULL_LIST_RING;
        full_cover.sample();
      end
    end
    previous_head = list_head;

    if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp != `BCP_RESP_OKAY) begin
      error_kind = m_axi_bid == `BCP_ID_LIST ? ERROR_LIST_WRITE : ERROR_HIST_WRITE;
      axi_error_cover.sample();
    end
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp != `BCP_RESP_OKAY) begin
      error_kind = ERROR_HIST_READ;
      axi_error_cover.sample();
    end
  end

  // reset in mid-traffic
  logic previous_rst_n = 1'b0;

  always @(posedge clk) begin
    if (previous_rst_n && !rst_n) begin
      if (running && recent_transfer_sum != 0) begin
        reset_kind = RESET_RUNNING_TRAFFIC;
        reset_cover.sample();
      end
      if (run_state == `BCP_STATE_DRAINING) begin
        reset_kind = RESET_DRAINING;
        reset_cover.sample();
      end
      if (axi_outstanding != 0) begin
        reset_kind = RESET_AXI_OUTSTANDING;
        reset_cover.sample();
      end
    end
    previous_rst_n = rst_n;

    if (!rst_n) axi_outstanding = 0;
    else begin
      if (m_axi_awvalid && m_axi_awready) axi_outstanding++;
      if (m_axi_arvalid && m_axi_arready) axi_outstanding++;
      if (m_axi_bvalid && m_axi_bready && axi_outstanding != 0) axi_outstanding--;
      if (m_axi_rvalid && m_axi_rready && axi_outstanding != 0) axi_outstanding--;
    end
  end

endmodule

bind bcp_top bcp_coverage coverage (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tuser  (s_axis_tuser),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .run_state     (regs.run_state),
    .module_en     (regs.module_en),
    .policy        (regs.policy),
    .coinc_win     (regs.coinc_win),
    .list_size     (regs.list_size),
    .list_tail     (regs.list_tail),
    .list_head     (list.list_head),
    .drop          (regs.lane_drop),
    .timeout       (regs.timeout),
    .coinc_valid   (coinc.s_valid),
    .coinc_ready   (coinc.s_ready),
    .coinc_single  (coinc.s_single),
    .delay_overflow(coinc.delay_overflow),
    .hist_valid    (hist.s_valid),
    .hist_ready    (hist.s_ready),
    .hist_address  (hist.s_address),
    .hist_arvalid  (hist.m_axi_arvalid),
    .hist_arready  (hist.m_axi_arready),
    .hist_araddr   (hist.m_axi_araddr),
    .hist_rvalid   (hist.m_axi_rvalid),
    .hist_rready   (hist.m_axi_rready),
    .hist_awvalid  (hist.m_axi_awvalid),
    .hist_awready  (hist.m_axi_awready),
    .hist_awaddr   (hist.m_axi_awaddr),
    .hist_bvalid   (hist.m_axi_bvalid),
    .hist_bready   (hist.m_axi_bready)
);
