`include "bcp_defs.vh"

module bcp_lor (
    input                         clk,
    input                         rst_n,
    input  [`BCP_RUN_STATE_W-1:0] run_state,
    input  [     `BCP_ADDR_W-1:0] hist_base,
    input  [                 8:0] radial_bins,
    input  [                 4:0] tof_bins,
    input  [                11:0] tof_bin_w,
    input  [                 8:0] num_planes,
    input                         delay_mode,
    input                         s_valid,
    input  [     `BCP_WORD_W-1:0] s_token,
    output                        s_ready,
    output                        m_valid,
    output [     `BCP_ADDR_W-1:0] m_address,
    output [                 1:0] m_lane,
    output                        m_negative,
    input                         m_ready,
    output                        out_of_range,
    input                         lut_request,
    input                         lut_write,
    input  [                 7:0] lut_addr,
    input  [                 8:0] lut_wdata,
    output                        lut_done,
    output [                 8:0] lut_rdata,
    output                        idle
);

  localparam ADDR_W = `BCP_ADDR_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam DT_W = `BCP_DT_W;
  localparam RING_W = 4;
  localparam COLUMN_W = 4;
  localparam INDEX_W = 9;
  localparam SUM_W = 10;
  localparam VIEW_W = 8;
  localparam RADIAL_W = 9;
  localparam POSITION_W = 11;
  localparam DT_SINOGRAM_W = DT_W + 1;
  localparam TOF_BINS_W = 5;
  localparam BIN_WIDTH_W = 12;
  localparam BIN_W = 4;
  localparam LANE_W = 2;
  localparam WORDS_W = 3;
  localparam PLANES_W = 9;
  localparam PLANE_W = 8;
  localparam SET_PLANE_W = 9;
  localparam ROW_W = 17;
  localparam STRIDE_W = 11;
  localparam PRODUCT_W = ROW_W + STRIDE_W;
  localparam TERM_W = 11;
  localparam SPAN_W = 17;
  localparam EDGE_W = 18;
  localparam EDGES = 15;
  localparam LUT_ADDR_W = 8;
  localparam LUT_DATA_W = 9;
  localparam LUT_DEPTH = 256;
  localparam FIFO_DEPTH = 8;
  localparam OCCUPANCY_W = 4;
  localparam STEP_W = 5;
  localparam INCREMENT_W = ADDR_W + LANE_W + 1;

  localparam [SUM_W-1:0] CRYSTALS = 10'd384;
  localparam [SUM_W:0] HALF_TURN = 11'd768;
  localparam [POSITION_W-1:0] QUARTER_TURN = 11'd192;

  // build steps of the edge ladder
  localparam [STEP_W-1:0] STEP_PARTIAL = 5'd0;
  localparam [STEP_W-1:0] STEP_SPAN = 5'd1;
  localparam [STEP_W-1:0] STEP_LOWER = 5'd2;
  localparam [STEP_W-1:0] STEP_FIRST_EDGE = 5'd3;
  localparam [BIN_W-1:0] LAST_BIN = EDGES;
  localparam [STEP_W-1:0] STEP_READY = STEP_FIRST_EDGE + {1'b0, LAST_BIN};

  localparam [OCCUPANCY_W-1:0] OCCUPANCY_LIMIT = FIFO_DEPTH;

  integer                         i;
  integer                         j;
  integer                         n;

  // derived configuration
  reg         [   POSITION_W-1:0] radial_offset_reg;
  reg         [      WORDS_W-1:0] tof_words_reg;
  reg         [     STRIDE_W-1:0] stride_reg;
  reg         [     STRIDE_W-1:0] stride_next;

  // edge ladder
  reg         [       STEP_W-1:0] step_reg;
  reg         [       STEP_W-1:0] step_next;
  reg         [       SPAN_W-1:0] span_low_reg;
  reg         [       SPAN_W-1:0] span_high_reg;
  reg         [       SPAN_W-1:0] span_reg;
  reg signed  [       EDGE_W-1:0] edge_lower_reg;
  reg signed  [       EDGE_W-1:0] edge_upper_reg;
  reg signed  [       EDGE_W-1:0] ladder_reg;
  reg signed  [       EDGE_W-1:0] edge_reg            [1:EDGES];
  reg         [       SPAN_W-1:0] partial_low;
  reg         [       SPAN_W-1:0] partial_high;
  wire signed [       EDGE_W-1:0] ladder_next;
  wire signed [       EDGE_W-1:0] bin_width_edge;
  wire                            ladder_ready;

  // stage 1: crystal sum
  reg                             valid1_reg;
  reg         [        SUM_W-1:0] sum1_reg;
  reg         [      INDEX_W-1:0] index_a1_reg;
  reg         [       RING_W-1:0] ring_a1_reg;
  reg         [       RING_W-1:0] ring_b1_reg;
  reg         [         DT_W-1:0] dt1_reg;
  reg                             delayed1_reg;

  // stage 2: view and u_a
  reg                             valid2_reg;
  reg         [        SUM_W-1:0] ua2_reg;
  reg                             a_first2_reg;
  reg         [       VIEW_W-1:0] view2_reg;
  reg         [   LUT_ADDR_W-1:0] ring_pair2_reg;
  reg         [         DT_W-1:0] dt2_reg;
  reg                             delayed2_reg;

  // stage 3: radial position and ToF coordinate
  reg                             valid3_reg;
  reg signed  [   POSITION_W-1:0] radial3_reg;
  reg signed  [DT_SINOGRAM_W-1:0] dt3_reg;
  reg         [       VIEW_W-1:0] view3_reg;
  reg                             delayed3_reg;

  // stage 4: range checks and ToF bin
  reg                             valid4_reg;
  reg                             radial_ok4_reg;
  reg                             tof_ok4_reg;
  reg         [        BIN_W-1:0] bin4_reg;
  reg         [       TERM_W-1:0] term4_reg;
  reg         [       VIEW_W-1:0] view4_reg;
  reg                             delayed4_reg;

  // stage 5: plane, multiplier input
  reg                             valid5_reg;
  reg                             keep5_reg;
  reg         [        ROW_W-1:0] row5_reg;
  reg         [       ADDR_W-1:0] base5_reg;
  reg         [       LANE_W-1:0] lane5_reg;
  reg                             negative5_reg;

  // stage 6: multiplier output
  reg                             valid6_reg;
  reg                             keep6_reg;
  reg         [    PRODUCT_W-1:0] product6_reg;
  reg         [       ADDR_W-1:0] base6_reg;
  reg         [       LANE_W-1:0] lane6_reg;
  reg                             negative6_reg;

  reg                             out_of_range_reg;
  reg         [  OCCUPANCY_W-1:0] occupancy_reg;
  reg         [  OCCUPANCY_W-1:0] occupancy_next;

  // table port
  reg                             table_busy_reg;
  reg                             table_busy_next;
  reg                             table_read_reg;
  reg                             lut_done_reg;

  // stage 1 logic
  wire                            accept;
  wire        [      GXTAL_W-1:0] crystal_a;
  wire        [      GXTAL_W-1:0] crystal_b;
  wire        [      INDEX_W-1:0] index_a;
  wire        [      INDEX_W-1:0] index_b;
  wire        [        SUM_W-1:0] sum;

  // stage 2 logic
  wire                            wrap;
  wire        [      INDEX_W-1:0] folded;
  wire signed [          SUM_W:0] difference;
  wire        [        SUM_W-1:0] ua;
  wire                            a_first;
  wire        [   LUT_ADDR_W-1:0] ring_pair;

  // stage 3 logic
  wire        [        SUM_W-1:0] distance;
  wire signed [   POSITION_W-1:0] radial;
  wire signed [DT_SINOGRAM_W-1:0] dt_extended;
  wire signed [DT_SINOGRAM_W-1:0] dt_sinogram;

  // stage 4 logic
  wire signed [       EDGE_W-1:0] dt_wide;
  reg         [          EDGES:1] at_or_above;
  reg         [        BIN_W-1:0] bin;
  wire                            radial_ok;
  wire                            tof_ok;
  wire        [     RADIAL_W-1:0] radial_index;
  reg         [       TERM_W-1:0] term;

  // stage 5 logic
  wire        [   LUT_DATA_W-1:0] lut_entry;
  wire        [      PLANE_W-1:0] plane;
  wire                            plane_ok;
  wire                            set_one;
  wire        [  SET_PLANE_W-1:0] set_plane;
  wire        [        ROW_W-1:0] row;
  wire        [       TERM_W-1:0] word_offset;
  wire        [       ADDR_W-1:0] base;

  // stage 6 and output
  wire        [    PRODUCT_W-1:0] product;
  wire        [       ADDR_W-1:0] address;
  wire                            push;
  wire                            drop;
  wire                            pull;
  // the occupancy count keeps room in the queue for every token in flight
  (* maybe_unused *)
  wire                            unused_fifo_ready;
  (* maybe_unused *)
  wire        [  OCCUPANCY_W-1:0] unused_fifo_count;
  // the energies and the word type bit are not needed
  (* maybe_unused *)
  wire        [             24:0] unused_token_fields;

  // plane table port
  wire                            pipe_read;
  wire                            table_issue;
  wire                            ram_enable;
  wire                            ram_write;
  wire        [   LUT_ADDR_W-1:0] ram_addr;
  wire        [   LUT_DATA_W-1:0] ram_rdata;

  wire                            idle_state;

  assign idle_state = (run_state == `BCP_STATE_IDLE);
  assign unused_token_fields = {
    s_token[`BCP_WORD_IS_EVENT_N], s_token[`BCP_WORD_ENERGY_A], s_token[`BCP_WORD_ENERGY_B]
  };

  // derived configuration
  always @* begin
    case (tof_words_reg)
      3'd1: stride_next = {2'b00, radial_bins};
      3'd2: stride_next = {1'b0, radial_bins, 1'b0};
      3'd3: stride_next = {1'b0, radial_bins, 1'b0} + {2'b00, radial_bins};
      default: stride_next = {radial_bins, 2'b00};
    endcase
  end

  always @(posedge clk) begin
    radial_offset_reg <= {3'b000, radial_bins[RADIAL_W-1:1]} - QUARTER_TURN;
    tof_words_reg     <= tof_bins[TOF_BINS_W-1:2] + {2'b00, |tof_bins[1:0]};
    stride_reg        <= stride_next;
  end

  // edge ladder
  always @* begin
    partial_low  = {SPAN_W{1'b0}};
    partial_high = {SPAN_W{1'b0}};
    for (i = 0; i < 3; i = i + 1) begin
      if (tof_bins[i]) partial_low = partial_low + ({5'b00000, tof_bin_w} << i);
    end
    for (i = 3; i < TOF_BINS_W; i = i + 1) begin
      if (tof_bins[i]) partial_high = partial_high + ({5'b00000, tof_bin_w} << i);
    end
  end

  assign bin_width_edge = $signed({{(EDGE_W - BIN_WIDTH_W) {1'b0}}, tof_bin_w});
  assign ladder_next    = ladder_reg + bin_width_edge;
  assign ladder_ready   = (step_reg == STEP_READY) && !idle_state;

  always @* begin
    step_next = step_reg;
    if (idle_state) step_next = {STEP_W{1'b0}};
    else if (!ladder_ready) step_next = step_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) step_reg <= {STEP_W{1'b0}};
    else step_reg <= step_next;
  end

  always @(posedge clk) begin
    if (!idle_state) begin
      if (step_reg == STEP_PARTIAL) begin
        span_low_reg  <= partial_low;
        span_high_reg <= partial_high;
      end
      if (step_reg == STEP_SPAN) span_reg <= span_low_reg + span_high_reg;
      if (step_reg == STEP_LOWER) begin
        edge_lower_reg <= -$signed({2'b00, span_reg[SPAN_W-1:1]});
        ladder_reg     <= -$signed({2'b00, span_reg[SPAN_W-1:1]});
      end
      if (step_reg == STEP_FIRST_EDGE) edge_upper_reg <= edge_lower_reg + $signed({1'b0, span_reg});
      if ((step_reg >= STEP_FIRST_EDGE) && !ladder_ready) begin
        ladder_reg <= ladder_next;
        for (j = 1; j <= EDGES; j = j + 1) begin
          if (step_reg == STEP_LOWER + j[STEP_W-1:0]) edge_reg[j] <= ladder_next;
        end
      end
    end
  end

  // stage 1: decode and crystal sum
  assign accept    = s_valid & s_ready;
  assign crystal_a = s_token[`BCP_WORD_XTAL_A];
  assign crystal_b = s_token[`BCP_WORD_XTAL_B];
  assign index_a   = {crystal_a[GXTAL_W-1:8], crystal_a[COLUMN_W-1:0]};
  assign index_b   = {crystal_b[GXTAL_W-1:8], crystal_b[COLUMN_W-1:0]};
  assign sum       = {1'b0, index_a} + {1'b0, index_b};

  always @(posedge clk) begin
    sum1_reg     <= sum;
    index_a1_reg <= index_a;
    ring_a1_reg  <= crystal_a[COLUMN_W+:RING_W];
    ring_b1_reg  <= crystal_b[COLUMN_W+:RING_W];
    dt1_reg      <= s_token[`BCP_WORD_DT];
    delayed1_reg <= s_token[`BCP_WORD_DELAYED];
  end

  // stage 2: view, u_a = (2a - c) mod 768, sinogram order
  assign wrap = (sum1_reg >= CRYSTALS);
  assign folded = wrap ? sum1_reg[INDEX_W-1:0] - CRYSTALS[INDEX_W-1:0] : sum1_reg[INDEX_W-1:0];
  assign difference = $signed({1'b0, index_a1_reg, 1'b0}) - $signed({2'b00, folded});
  assign ua         = difference[SUM_W] ? difference[SUM_W-1:0] + HALF_TURN[SUM_W-1:0] :
                                          difference[SUM_W-1:0];
  assign a_first = (ua != {SUM_W{1'b0}}) && (ua < CRYSTALS);
  assign ring_pair = a_first ? {ring_a1_reg, ring_b1_reg} : {ring_b1_reg, ring_a1_reg};

  // The ring pair is registered here because it addresses the plane table in
  // stage 3, and the 256:1 read mux behind it leaves no time for the order.
  always @(posedge clk) begin
    ua2_reg        <= ua;
    a_first2_reg   <= a_first;
    view2_reg      <= folded[INDEX_W-1:1];
    ring_pair2_reg <= ring_pair;
    dt2_reg        <= dt1_reg;
    delayed2_reg   <= delayed1_reg;
  end

  // stage 3: radial position, ToF coordinate, table read
  assign distance    = a_first2_reg ? ua2_reg : HALF_TURN[SUM_W-1:0] - ua2_reg;
  assign radial      = $signed({1'b0, distance}) + $signed(radial_offset_reg);
  assign dt_extended = $signed({dt2_reg[DT_W-1], dt2_reg});
  assign dt_sinogram = a_first2_reg ? dt_extended : -dt_extended;

  always @(posedge clk) begin
    radial3_reg  <= radial;
    dt3_reg      <= dt_sinogram;
    view3_reg    <= view2_reg;
    delayed3_reg <= delayed2_reg;
  end

  // stage 4: radial range, ToF bin
  assign radial_index = radial3_reg[RADIAL_W-1:0];
  assign radial_ok    = !radial3_reg[POSITION_W-1] && ({1'b0, radial3_reg[POSITION_W-2:0]} <
                                                        {2'b00, radial_bins});
  assign dt_wide = $signed({{(EDGE_W - DT_SINOGRAM_W) {dt3_reg[DT_SINOGRAM_W-1]}}, dt3_reg});
  assign tof_ok = (dt_wide >= edge_lower_reg) && (dt_wide < edge_upper_reg);

  // The comparisons form a thermometer code because the edges rise, so the
  // bin is the index of its last set bit. Edges at and past TOF_BINS lie at
  // or above the upper edge and never count for a pair inside the span.
  always @* begin
    for (n = 1; n <= EDGES; n = n + 1) begin
      at_or_above[n] = (dt_wide >= edge_reg[n]);
    end
    bin = {BIN_W{1'b0}};
    for (n = 1; n < EDGES; n = n + 1) begin
      if (at_or_above[n] && !at_or_above[n+1]) bin = bin | n[BIN_W-1:0];
    end
    if (at_or_above[EDGES]) bin = bin | LAST_BIN;
  end

  // r x ceil(TOF_BINS / 4)
  always @* begin
    case (tof_words_reg)
      3'd1: term = {2'b00, radial_index};
      3'd2: term = {1'b0, radial_index, 1'b0};
      3'd3: term = {1'b0, radial_index, 1'b0} + {2'b00, radial_index};
      default: term = {radial_index, 2'b00};
    endcase
  end

  always @(posedge clk) begin
    radial_ok4_reg <= radial_ok;
    tof_ok4_reg    <= tof_ok;
    bin4_reg       <= bin;
    term4_reg      <= term;
    view4_reg      <= view3_reg;
    delayed4_reg   <= delayed3_reg;
  end

  // stage 5: plane check, (set x NUM_PLANES + plane) x 192 + view
  assign lut_entry   = ram_rdata;
  assign plane       = lut_entry[PLANE_W-1:0];
  assign plane_ok    = lut_entry[PLANE_W] && ({1'b0, plane} < num_planes);
  assign set_one     = delayed4_reg & delay_mode;
  assign set_plane   = (set_one ? num_planes : {PLANES_W{1'b0}}) + {1'b0, plane};
  assign row         = {1'b0, set_plane, 7'd0} + {2'b00, set_plane, 6'd0} + {9'd0, view4_reg};
  assign word_offset = term4_reg + {9'd0, bin4_reg[BIN_W-1:LANE_W]};
  assign base        = hist_base + {{(ADDR_W - TERM_W - 3) {1'b0}}, word_offset, 3'b000};

  always @(posedge clk) begin
    keep5_reg     <= radial_ok4_reg & tof_ok4_reg & plane_ok;
    row5_reg      <= row;
    base5_reg     <= base;
    lane5_reg     <= bin4_reg[LANE_W-1:0];
    negative5_reg <= delayed4_reg & ~delay_mode;
  end

  // stage 6: x RADIAL_BINS x ceil(TOF_BINS / 4)
  assign product = {{STRIDE_W{1'b0}}, row5_reg} * {{ROW_W{1'b0}}, stride_reg};

  always @(posedge clk) begin
    keep6_reg     <= keep5_reg;
    product6_reg  <= product;
    base6_reg     <= base5_reg;
    lane6_reg     <= lane5_reg;
    negative6_reg <= negative5_reg;
  end

  // stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg       <= 1'b0;
      valid2_reg       <= 1'b0;
      valid3_reg       <= 1'b0;
      valid4_reg       <= 1'b0;
      valid5_reg       <= 1'b0;
      valid6_reg       <= 1'b0;
      out_of_range_reg <= 1'b0;
    end else begin
      valid1_reg       <= accept;
      valid2_reg       <= valid1_reg;
      valid3_reg       <= valid2_reg;
      valid4_reg       <= valid3_reg;
      valid5_reg       <= valid4_reg;
      valid6_reg       <= valid5_reg;
      out_of_range_reg <= drop;
    end
  end

  // output queue
  assign address = base6_reg + {{(ADDR_W - PRODUCT_W - 3) {1'b0}}, product6_reg, 3'b000};
  assign push    = valid6_reg & keep6_reg;
  assign drop    = valid6_reg & ~keep6_reg;

  bcp_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(INCREMENT_W)
  ) queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(push),
      .s_ready(unused_fifo_ready),
      .s_data ({address, lane6_reg, negative6_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_address, m_lane, m_negative}),
      .count  (unused_fifo_count)
  );

  // The pipeline never stalls, so a token is only taken when the queue has
  // room for it and for every token ahead of it.
  assign pull = m_valid & m_ready;

  always @* begin
    occupancy_next = occupancy_reg + {{(OCCUPANCY_W - 1) {1'b0}}, accept} -
        {{(OCCUPANCY_W - 1) {1'b0}}, pull} - {{(OCCUPANCY_W - 1) {1'b0}}, drop};
  end

  always @(posedge clk) begin
    if (!rst_n) occupancy_reg <= {OCCUPANCY_W{1'b0}};
    else occupancy_reg <= occupancy_next;
  end

  assign s_ready = ladder_ready && (occupancy_reg < OCCUPANCY_LIMIT);

  // plane table, the pipeline has priority
  assign pipe_read   = valid2_reg;
  assign table_issue = lut_request & ~table_busy_reg & ~lut_done_reg & ~pipe_read;
  assign ram_enable  = pipe_read | table_issue;
  assign ram_write   = table_issue & lut_write;
  assign ram_addr    = pipe_read ? ring_pair2_reg : lut_addr;

  bcp_ram_1p #(
      .DEPTH    (LUT_DEPTH),
      .WIDTH    (LUT_DATA_W),
      .USE_MACRO(0)
  ) plane_table (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(lut_wdata),
      .rdata(ram_rdata)
  );

  always @* begin
    table_busy_next = table_busy_reg;
    if (table_issue) table_busy_next = 1'b1;
    else if (lut_done_reg) table_busy_next = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_busy_reg <= 1'b0;
      table_read_reg <= 1'b0;
      lut_done_reg   <= 1'b0;
    end else begin
      table_busy_reg <= table_busy_next;
      table_read_reg <= table_issue & ~lut_write;
      lut_done_reg   <= ram_write | table_read_reg;
    end
  end

  assign lut_done     = lut_done_reg;
  assign lut_rdata    = ram_rdata;
  assign out_of_range = out_of_range_reg;
  assign idle         = (occupancy_reg == {OCCUPANCY_W{1'b0}}) & ~out_of_range_reg;

endmodule
