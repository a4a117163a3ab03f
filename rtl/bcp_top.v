`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_top (
    input                                 clk,
    input                                 rst_n,
    input  [`BCP_NUM_MOD*`BCP_DATA_W-1:0] s_axis_tdata,
    input  [          `BCP_NUM_MOD*8-1:0] s_axis_tuser,
    input  [            `BCP_NUM_MOD-1:0] s_axis_tvalid,
    output [            `BCP_NUM_MOD-1:0] s_axis_tready,
    output [               `BCP_ID_W-1:0] m_axi_awid,
    output [             `BCP_ADDR_W-1:0] m_axi_awaddr,
    output [                         7:0] m_axi_awlen,
    output [                         2:0] m_axi_awsize,
    output [                         1:0] m_axi_awburst,
    output                                m_axi_awvalid,
    input                                 m_axi_awready,
    output [             `BCP_DATA_W-1:0] m_axi_wdata,
    output [                         7:0] m_axi_wstrb,
    output                                m_axi_wlast,
    output                                m_axi_wvalid,
    input                                 m_axi_wready,
    input  [               `BCP_ID_W-1:0] m_axi_bid,
    input  [                         1:0] m_axi_bresp,
    input                                 m_axi_bvalid,
    output                                m_axi_bready,
    output [               `BCP_ID_W-1:0] m_axi_arid,
    output [             `BCP_ADDR_W-1:0] m_axi_araddr,
    output [                         7:0] m_axi_arlen,
    output [                         2:0] m_axi_arsize,
    output [                         1:0] m_axi_arburst,
    output                                m_axi_arvalid,
    input                                 m_axi_arready,
    input  [               `BCP_ID_W-1:0] m_axi_rid,
    input  [             `BCP_DATA_W-1:0] m_axi_rdata,
    input  [                         1:0] m_axi_rresp,
    input                                 m_axi_rlast,
    input                                 m_axi_rvalid,
    output                                m_axi_rready,
    input                                 s_apb_psel,
    input                                 s_apb_penable,
    input                                 s_apb_pwrite,
    input  [         `BCP_APB_ADDR_W-1:0] s_apb_paddr,
    input  [                        31:0] s_apb_pwdata,
    output [                        31:0] s_apb_prdata,
    output                                s_apb_pready,
    output                                s_apb_pslverr,
    input  [                         3:0] gate_in,
    output                                irq
);

  localparam LANES = `BCP_NUM_MOD;
  localparam TDATA_W = `BCP_DATA_W;
  localparam TUSER_W = `BCP_LINK_W - `BCP_DATA_W;
  localparam SINGLE_W = `BCP_SINGLE_W;
  localparam TIME_W = `BCP_TIME_W;
  localparam MERGE_SINGLE_W = `BCP_MERGE_SINGLE_W;
  localparam MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam SEED_TIME_W = `BCP_SEED_TIME_W;
  localparam COARSE_W = `BCP_COARSE_W;
  localparam FINE_W = `BCP_FINE_W;
  localparam SEED_HIGH_W = SEED_TIME_W - TIME_W;
  localparam [TIME_W-1:0] RUN_CLOCK_STEP = `BCP_RUN_CLOCK_STEP;
  localparam ADDR_W = `BCP_ADDR_W;
  localparam DATA_W = `BCP_DATA_W;
  localparam STATE_W = `BCP_RUN_STATE_W;
  localparam GATES = 4;
  localparam GROUP_LINKS = 4;
  localparam GROUPS = LANES / GROUP_LINKS;
  localparam SEED_KIND_BIT = `BCP_LINK_W - 1 - TDATA_W;

  // run control and configuration
  wire    [                 STATE_W-1:0] run_state;
  wire    [           LANES*STATE_W-1:0] lane_run_state;
  wire    [`BCP_UNIT_COPIES*STATE_W-1:0] unit_run_state;
  wire                                   us_tick;
  wire                                   list_en;
  wire    [                   LANES-1:0] module_en;
  wire    [          `BCP_TIMEOUT_W-1:0] link_timeout;
  wire    [              `BCP_WIN_W-1:0] coinc_win;
  wire    [        `BCP_DELAY_OFS_W-1:0] delay_ofs;
  wire    [           `BCP_POLICY_W-1:0] policy;
  wire    [              `BCP_SEP_W-1:0] min_mod_sep;
  wire    [                  ADDR_W-1:0] list_base;
  wire    [                  ADDR_W-1:0] list_size;
  wire    [                  ADDR_W-1:0] list_tail;
  wire                                   apb_ready;
  wire                                   apb_error;

  wire                                   hist_en;
  wire                                   delay_mode;
  wire    [           `BCP_ENERGY_W-1:0] e_lo;
  wire    [           `BCP_ENERGY_W-1:0] e_hi;
  wire    [                  ADDR_W-1:0] hist_base;
  wire    [           `BCP_RADIAL_W-1:0] radial_bins;
  wire    [         `BCP_TOF_BINS_W-1:0] tof_bins;
  wire    [        `BCP_TOF_BIN_W_W-1:0] tof_bin_w;
  wire    [           `BCP_PLANES_W-1:0] num_planes;

  // the list level interrupt is raised inside the register block
  /* verilator lint_off UNUSEDSIGNAL */
  (* maybe_unused *)
  wire    [                  ADDR_W-1:0] list_irq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // table ports
  wire                                   cal_request;
  wire                                   cal_write;
  wire    [            `BCP_GXTAL_W-1:0] cal_addr;
  wire    [         `BCP_CAL_DATA_W-1:0] cal_wdata;
  wire                                   cal_done;
  wire    [         `BCP_CAL_DATA_W-1:0] cal_rdata;
  wire                                   lut_request;
  wire                                   lut_write;
  wire    [         `BCP_LUT_ADDR_W-1:0] lut_addr;
  wire    [         `BCP_LUT_DATA_W-1:0] lut_wdata;
  wire                                   lut_done;
  wire    [         `BCP_LUT_DATA_W-1:0] lut_rdata;

  // lanes
  wire    [                   LANES-1:0] lane_tready;
  wire    [                   LANES-1:0] lane_valid;
  wire    [    LANES*MERGE_SINGLE_W-1:0] lane_single;
  wire    [                   LANES-1:0] lane_ready;
  wire    [      LANES*MERGE_TIME_W-1:0] lane_bound;
  wire    [                   LANES-1:0] lane_bound_valid;
  wire    [                   LANES-1:0] lane_closed;
  wire    [                  GROUPS-1:0] single_in;
  wire    [                  GROUPS-1:0] drop;
  wire    [                  GROUPS-1:0] overflow;
  wire    [                  GROUPS-1:0] link_error;
  wire    [                GROUPS*2-1:0] event_link;
  wire    [                   LANES-1:0] timeout;

  // merged stream
  wire                                   root_valid;
  wire    [                SINGLE_W-1:0] root_single;
  wire                                   root_ready;
  wire    [                  TIME_W-1:0] root_bound;
  wire                                   root_bound_valid;
  wire                                   root_closed;

  // calibrated stream
  wire                                   calib_valid;
  wire    [                SINGLE_W-1:0] calib_single;
  wire                                   calib_ready;
  wire    [                  TIME_W-1:0] calib_bound;
  wire                                   calib_bound_valid;
  wire                                   calib_closed;
  wire                                   accepted;
  wire                                   rejected;
  wire                                   resort_drop;

  // seed and run clock
  reg                                    seed_found;
  reg     [             SEED_TIME_W-1:0] seed_pick;
  reg     [                   LANES-1:0] seed_pick_link;
  wire                                   seed_cycle;
  reg     [                   LANES-1:0] seed_link_reg;
  reg                                    run_clock_valid_reg;
  reg                                    run_clock_valid_next;
  reg     [                  TIME_W-1:0] run_clock_reg;
  reg     [                  TIME_W-1:0] run_clock_next;
  reg                                    seed_valid_reg;
  reg     [             SEED_HIGH_W-1:0] seed_high_reg;
  wire    [                COARSE_W-1:0] seed_coarse;
  integer                                lane;

  // coincidence
  wire                                   token_valid;
  wire    [             `BCP_WORD_W-1:0] token;
  wire                                   token_ready;
  wire                                   token_taken;
  wire                                   token_event;
  wire                                   prompt_pair;
  wire                                   delayed_pair;
  wire                                   prompt_multiple;
  wire                                   delayed_multiple;
  wire                                   prompt_truncated;
  wire                                   delayed_truncated;
  wire                                   delay_overflow;
  wire                                   coinc_idle;
  wire                                   coinc_finished;

  // lor unit
  wire                                   lor_valid;
  wire                                   lor_ready;
  wire                                   increment_valid;
  wire    [                  ADDR_W-1:0] increment_address;
  wire    [                         1:0] increment_lane;
  wire                                   increment_negative;
  wire                                   increment_ready;
  wire                                   out_of_range;
  wire                                   lor_idle;

  // histogrammer
  wire                                   hist_arvalid;
  wire                                   hist_arready;
  wire    [                  ADDR_W-1:0] hist_araddr;
  wire                                   hist_rvalid;
  wire                                   hist_rready;
  wire    [                  DATA_W-1:0] hist_rdata;
  wire    [                         1:0] hist_rresp;
  wire                                   hist_awvalid;
  wire                                   hist_awready;
  wire    [                  ADDR_W-1:0] hist_awaddr;
  wire                                   hist_wvalid;
  wire                                   hist_wready;
  wire    [                  DATA_W-1:0] hist_wdata;
  wire                                   hist_bvalid;
  wire                                   hist_bready;
  wire    [                         1:0] hist_bresp;
  wire    [                         7:0] saturated;
  wire                                   hist_unit_idle;
  wire                                   hist_idle;

  // list writer
  wire                                   list_flush;
  wire    [                  ADDR_W-1:0] list_head;
  wire                                   list_lost;
  wire                                   list_idle;
  wire                                   list_awvalid;
  wire                                   list_awready;
  wire    [                  ADDR_W-1:0] list_awaddr;
  wire    [                         7:0] list_awlen;
  wire                                   list_wvalid;
  wire                                   list_wready;
  wire    [                  DATA_W-1:0] list_wdata;
  wire                                   list_wlast;
  wire                                   list_bvalid;
  wire                                   list_bready;
  wire    [                         1:0] list_bresp;

  // axi master before the reset gate
  wire                                   axi_awvalid;
  wire                                   axi_wvalid;
  wire                                   axi_bready;
  wire                                   axi_arvalid;
  wire                                   axi_rready;
  wire                                   bus_error_write;
  wire                                   bus_error_read;
  wire                                   axi_idle;

  // ingress, one group of four links each
  genvar group_index;
  generate
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : gen_group
      localparam FIRST = GROUP_LINKS * group_index;

      bcp_ingress #(
          .GROUP_ID(group_index)
      ) ingress (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_axis_tdata   (s_axis_tdata[TDATA_W*FIRST+:TDATA_W*GROUP_LINKS]),
          .s_axis_tuser   (s_axis_tuser[TUSER_W*FIRST+:TUSER_W*GROUP_LINKS]),
          .s_axis_tvalid  (s_axis_tvalid[FIRST+:GROUP_LINKS]),
          .s_axis_tready  (lane_tready[FIRST+:GROUP_LINKS]),
          .run_state      (lane_run_state[STATE_W*FIRST+:STATE_W*GROUP_LINKS]),
          .module_en      (module_en[FIRST+:GROUP_LINKS]),
          .link_timeout   (link_timeout),
          .us_tick        (us_tick),
          .run_clock      (run_clock_reg),
          .run_clock_valid(run_clock_valid_reg),
          .seed_turn      (seed_valid_reg),
          .seed_link      (seed_link_reg[FIRST+:GROUP_LINKS]),
          .m_valid        (lane_valid[FIRST+:GROUP_LINKS]),
          .m_single       (lane_single[MERGE_SINGLE_W*FIRST+:MERGE_SINGLE_W*GROUP_LINKS]),
          .m_ready        (lane_ready[FIRST+:GROUP_LINKS]),
          .m_bound        (lane_bound[MERGE_TIME_W*FIRST+:MERGE_TIME_W*GROUP_LINKS]),
          .m_bound_valid  (lane_bound_valid[FIRST+:GROUP_LINKS]),
          .m_closed       (lane_closed[FIRST+:GROUP_LINKS]),
          .single_in      (single_in[group_index]),
          .drop           (drop[group_index]),
          .overflow       (overflow[group_index]),
          .link_error     (link_error[group_index]),
          .event_link     (event_link[2*group_index+:2]),
          .timeout        (timeout[FIRST+:GROUP_LINKS])
      );
    end
  endgenerate

  // merge
  bcp_merge merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_state      (unit_run_state[STATE_W*`BCP_COPY_MERGE+:STATE_W]),
      .run_clock      (run_clock_reg),
      .run_clock_valid(run_clock_valid_reg),
      .s_valid        (lane_valid),
      .s_single       (lane_single),
      .s_ready        (lane_ready),
      .s_bound        (lane_bound),
      .s_bound_valid  (lane_bound_valid),
      .s_closed       (lane_closed),
      .m_valid        (root_valid),
      .m_single       (root_single),
      .m_ready        (root_ready),
      .m_bound        (root_bound),
      .m_bound_valid  (root_bound_valid),
      .m_closed       (root_closed)
  );

  // calibration
  bcp_calib calib (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_state    (unit_run_state[STATE_W*`BCP_COPY_CALIB+:STATE_W]),
      .e_lo         (e_lo),
      .e_hi         (e_hi),
      .s_valid      (root_valid),
      .s_single     (root_single),
      .s_ready      (root_ready),
      .s_bound      (root_bound),
      .s_bound_valid(root_bound_valid),
      .s_closed     (root_closed),
      .m_valid      (calib_valid),
      .m_single     (calib_single),
      .m_ready      (calib_ready),
      .m_bound      (calib_bound),
      .m_bound_valid(calib_bound_valid),
      .m_closed     (calib_closed),
      .cal_request  (cal_request),
      .cal_write    (cal_write),
      .cal_addr     (cal_addr),
      .cal_wdata    (cal_wdata),
      .cal_done     (cal_done),
      .cal_rdata    (cal_rdata),
      .accepted     (accepted),
      .rejected     (rejected),
      .resort_drop  (resort_drop)
  );

  // The seed is read from the words while they wait on their links, lowest
  // link first. In the next cycle only the seed's link is examined, so the
  // seed is the first word of the run that any link takes.
  always @* begin
    seed_found     = 1'b0;
    seed_pick      = {SEED_TIME_W{1'b0}};
    seed_pick_link = {LANES{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (s_axis_tvalid[lane] && module_en[lane] && !s_axis_tuser[TUSER_W*lane+SEED_KIND_BIT]) begin
        seed_found           = 1'b1;
        seed_pick            = s_axis_tdata[TDATA_W*lane+:SEED_TIME_W];
        seed_pick_link       = {LANES{1'b0}};
        seed_pick_link[lane] = 1'b1;
      end
    end
  end

  assign seed_cycle = seed_found & ~run_clock_valid_reg & (run_state == `BCP_STATE_RUNNING);

  // run clock
  always @* begin
    run_clock_valid_next = run_clock_valid_reg;
    run_clock_next       = run_clock_reg + RUN_CLOCK_STEP;

    if (run_state == `BCP_STATE_IDLE) begin
      run_clock_valid_next = 1'b0;
    end else if (seed_cycle) begin
      run_clock_valid_next = 1'b1;
      run_clock_next       = seed_pick[TIME_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_clock_valid_reg <= 1'b0;
      seed_valid_reg      <= 1'b0;
    end else begin
      run_clock_valid_reg <= run_clock_valid_next;
      seed_valid_reg      <= seed_cycle;
    end
  end

  // Only the coarse bits above R are kept for the seed. In the cycle of the
  // seed_valid pulse R still equals the seed time and supplies the rest.
  always @(posedge clk) begin
    run_clock_reg <= run_clock_next;
    if (seed_cycle) seed_high_reg <= seed_pick[SEED_TIME_W-1:TIME_W];
    seed_link_reg <= seed_pick_link;
  end

  assign seed_coarse = {seed_high_reg, run_clock_reg[TIME_W-1:FINE_W]};

  // gate inputs
  // The levels are held from the third edge after RUN = 0 takes effect to the
  // second edge after the drain ends. A change sampled at the pins up to the
  // edge of RUN = 0 still passes, and a change in the drain reaches the
  // coincidence unit only once it is idle, so a toggling input cannot hold off
  // DONE. The coincidence unit synchronizes the levels again.
  localparam GATE_TRAVEL = 4;
  localparam GATE_SETTLE = GATE_TRAVEL + 1;

  wire [      GATES-1:0] gate_level;
  reg  [      GATES-1:0] gate_held_reg;
  reg  [GATE_SETTLE-1:0] gate_drain_reg;
  wire                   gate_settled;

  bcp_sync2 #(
      .WIDTH(GATES)
  ) gate_synchronizer (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(gate_in),
      .sync_out(gate_level)
  );

  always @(posedge clk) begin
    if (!rst_n) gate_drain_reg <= {GATE_SETTLE{1'b0}};
    else gate_drain_reg <= {gate_drain_reg[GATE_SETTLE-2:0], run_state == `BCP_STATE_DRAINING};
  end

  always @(posedge clk) begin
    if (!rst_n) gate_held_reg <= {GATES{1'b0}};
    else if (!gate_drain_reg[1]) gate_held_reg <= gate_level;
  end

  // The coincidence unit sees a change sampled at the edge of RUN = 0 four
  // cycles later, and its registered idle drops a cycle after that. The list
  // flush and the drain end therefore wait for gate_settled as well.
  assign gate_settled = !(run_state == `BCP_STATE_DRAINING && !gate_drain_reg[GATE_SETTLE-1]);
  assign coinc_finished = coinc_idle & gate_settled;

  // coincidence
  bcp_coinc coinc (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_state        (unit_run_state[STATE_W*`BCP_COPY_COINC+:STATE_W]),
      .coinc_win        (coinc_win),
      .delay_ofs        (delay_ofs),
      .policy           (policy),
      .min_mod_sep      (min_mod_sep),
      .s_valid          (calib_valid),
      .s_single         (calib_single),
      .s_ready          (calib_ready),
      .s_bound          (calib_bound),
      .s_bound_valid    (calib_bound_valid),
      .s_closed         (calib_closed),
      .seed_valid       (seed_valid_reg),
      .seed_coarse      (seed_coarse),
      .gate_in          (gate_held_reg),
      .m_valid          (token_valid),
      .m_token          (token),
      .m_ready          (token_ready),
      .prompt_pair      (prompt_pair),
      .delayed_pair     (delayed_pair),
      .prompt_multiple  (prompt_multiple),
      .delayed_multiple (delayed_multiple),
      .prompt_truncated (prompt_truncated),
      .delayed_truncated(delayed_truncated),
      .delay_overflow   (delay_overflow),
      .idle             (coinc_idle)
  );

  // Event words wait for the LOR unit while histogramming is on. Marks and
  // gate words never wait, and the list writer sees every token once, when
  // it leaves the coincidence unit.
  assign token_event = ~token[`BCP_WORD_IS_EVENT_N];
  assign lor_valid   = token_valid & token_event & hist_en;
  assign token_ready = ~(token_event & hist_en) | lor_ready;
  assign token_taken = token_valid & token_ready;

  // lor unit
  bcp_lor lor (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_state   (unit_run_state[STATE_W*`BCP_COPY_LOR+:STATE_W]),
      .hist_base   (hist_base),
      .radial_bins (radial_bins),
      .tof_bins    (tof_bins),
      .tof_bin_w   (tof_bin_w),
      .num_planes  (num_planes),
      .delay_mode  (delay_mode),
      .s_valid     (lor_valid),
      .s_token     (token),
      .s_ready     (lor_ready),
      .m_valid     (increment_valid),
      .m_address   (increment_address),
      .m_lane      (increment_lane),
      .m_negative  (increment_negative),
      .m_ready     (increment_ready),
      .out_of_range(out_of_range),
      .lut_request (lut_request),
      .lut_write   (lut_write),
      .lut_addr    (lut_addr),
      .lut_wdata   (lut_wdata),
      .lut_done    (lut_done),
      .lut_rdata   (lut_rdata),
      .idle        (lor_idle)
  );

  // histogrammer
  bcp_hist hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_state    (unit_run_state[STATE_W*`BCP_COPY_HIST+:STATE_W]),
      .delay_mode   (delay_mode),
      .s_valid      (increment_valid),
      .s_address    (increment_address),
      .s_lane       (increment_lane),
      .s_negative   (increment_negative),
      .s_ready      (increment_ready),
      .m_axi_arvalid(hist_arvalid),
      .m_axi_arready(hist_arready),
      .m_axi_araddr (hist_araddr),
      .m_axi_rvalid (hist_rvalid),
      .m_axi_rready (hist_rready),
      .m_axi_rdata  (hist_rdata),
      .m_axi_rresp  (hist_rresp),
      .m_axi_awvalid(hist_awvalid),
      .m_axi_awready(hist_awready),
      .m_axi_awaddr (hist_awaddr),
      .m_axi_wvalid (hist_wvalid),
      .m_axi_wready (hist_wready),
      .m_axi_wdata  (hist_wdata),
      .m_axi_bvalid (hist_bvalid),
      .m_axi_bready (hist_bready),
      .m_axi_bresp  (hist_bresp),
      .saturated    (saturated),
      .idle         (hist_unit_idle)
  );

  assign hist_idle  = lor_idle & hist_unit_idle;

  // list writer
  assign list_flush = (run_state == `BCP_STATE_DRAINING) & coinc_finished;

  bcp_list list (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_state    (unit_run_state[STATE_W*`BCP_COPY_LIST+:STATE_W]),
      .list_en      (list_en),
      .list_base    (list_base),
      .list_size    (list_size),
      .list_tail    (list_tail),
      .s_valid      (token_taken),
      .s_word       (token),
      .flush        (list_flush),
      .list_head    (list_head),
      .lost         (list_lost),
      .idle         (list_idle),
      .m_axi_awvalid(list_awvalid),
      .m_axi_awready(list_awready),
      .m_axi_awaddr (list_awaddr),
      .m_axi_awlen  (list_awlen),
      .m_axi_wvalid (list_wvalid),
      .m_axi_wready (list_wready),
      .m_axi_wdata  (list_wdata),
      .m_axi_wlast  (list_wlast),
      .m_axi_bvalid (list_bvalid),
      .m_axi_bready (list_bready),
      .m_axi_bresp  (list_bresp)
  );

  // axi master
  bcp_axi axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_list_awvalid (list_awvalid),
      .s_list_awready (list_awready),
      .s_list_awaddr  (list_awaddr),
      .s_list_awlen   (list_awlen),
      .s_list_wvalid  (list_wvalid),
      .s_list_wready  (list_wready),
      .s_list_wdata   (list_wdata),
      .s_list_wlast   (list_wlast),
      .s_list_bvalid  (list_bvalid),
      .s_list_bready  (list_bready),
      .s_list_bresp   (list_bresp),
      .s_hist_awvalid (hist_awvalid),
      .s_hist_awready (hist_awready),
      .s_hist_awaddr  (hist_awaddr),
      .s_hist_wvalid  (hist_wvalid),
      .s_hist_wready  (hist_wready),
      .s_hist_wdata   (hist_wdata),
      .s_hist_bvalid  (hist_bvalid),
      .s_hist_bready  (hist_bready),
      .s_hist_bresp   (hist_bresp),
      .s_hist_arvalid (hist_arvalid),
      .s_hist_arready (hist_arready),
      .s_hist_araddr  (hist_araddr),
      .s_hist_rvalid  (hist_rvalid),
      .s_hist_rready  (hist_rready),
      .s_hist_rdata   (hist_rdata),
      .s_hist_rresp   (hist_rresp),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (axi_rready),
      .bus_error_write(bus_error_write),
      .bus_error_read (bus_error_read),
      .idle           (axi_idle)
  );

  // registers
  bcp_regs regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (apb_ready),
      .s_apb_pslverr    (apb_error),
      .run_state        (run_state),
      .lane_run_state   (lane_run_state),
      .unit_run_state   (unit_run_state),
      .us_tick          (us_tick),
      .list_en          (list_en),
      .hist_en          (hist_en),
      .delay_mode       (delay_mode),
      .module_en        (module_en),
      .link_timeout     (link_timeout),
      .coinc_win        (coinc_win),
      .delay_ofs        (delay_ofs),
      .policy           (policy),
      .min_mod_sep      (min_mod_sep),
      .e_lo             (e_lo),
      .e_hi             (e_hi),
      .hist_base        (hist_base),
      .radial_bins      (radial_bins),
      .tof_bins         (tof_bins),
      .tof_bin_w        (tof_bin_w),
      .num_planes       (num_planes),
      .list_base        (list_base),
      .list_size        (list_size),
      .list_tail        (list_tail),
      .list_irq_level   (list_irq_level),
      .cal_request      (cal_request),
      .cal_write        (cal_write),
      .cal_addr         (cal_addr),
      .cal_wdata        (cal_wdata),
      .cal_done         (cal_done),
      .cal_rdata        (cal_rdata),
      .lut_request      (lut_request),
      .lut_write        (lut_write),
      .lut_addr         (lut_addr),
      .lut_wdata        (lut_wdata),
      .lut_done         (lut_done),
      .lut_rdata        (lut_rdata),
      .list_head        (list_head),
      .single_in        (single_in),
      .drop             (drop),
      .overflow         (overflow),
      .link_error       (link_error),
      .event_link       (event_link),
      .timeout          (timeout),
      .accepted         (accepted),
      .rejected         (rejected),
      .resort_drop      (resort_drop),
      .prompt_pair      (prompt_pair),
      .delayed_pair     (delayed_pair),
      .prompt_multiple  (prompt_multiple),
      .delayed_multiple (delayed_multiple),
      .prompt_truncated (prompt_truncated),
      .delayed_truncated(delayed_truncated),
      .delay_overflow   (delay_overflow),
      .out_of_range     (out_of_range),
      .saturated        (saturated),
      .list_lost        (list_lost),
      .bus_error_write  (bus_error_write),
      .bus_error_read   (bus_error_read),
      .merge_closed     (root_closed),
      .coinc_idle       (coinc_finished),
      .list_idle        (list_idle),
      .hist_idle        (hist_idle),
      .axi_idle         (axi_idle),
      .irq              (irq)
  );

  // No port completes a transfer in reset. PSLVERR is gated the same way, so
  // it is never seen without PREADY.
  assign s_axis_tready = lane_tready & {LANES{rst_n}};
  assign m_axi_awvalid = axi_awvalid & rst_n;
  assign m_axi_wvalid  = axi_wvalid & rst_n;
  assign m_axi_arvalid = axi_arvalid & rst_n;
  assign m_axi_bready  = axi_bready & rst_n;
  assign m_axi_rready  = axi_rready & rst_n;
  assign s_apb_pready  = apb_ready & rst_n;
  assign s_apb_pslverr = apb_error & rst_n;

endmodule
