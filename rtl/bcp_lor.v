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
  localparam RINGS = 16;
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
  localparam EDGE_W = 18;
  localparam EDGES = 15;
  localparam EDGE_ADDR_W = 4;
  localparam LUT_ADDR_W = 8;
  localparam LUT_DATA_W = 9;
  localparam LUT_DEPTH = 256;
  localparam FIFO_DEPTH = 8;
  localparam OCCUPANCY_W = 4;
  localparam STEP_W = 6;
  localparam WORD_OFFSET_W = 3;
  localparam WORD_ADDR_W = ADDR_W - WORD_OFFSET_W;
  localparam INCREMENT_W = WORD_ADDR_W + LANE_W + 1;

  localparam [SUM_W-1:0] CRYSTALS = 10'd384;
  localparam [SUM_W:0] HALF_TURN = 11'd768;
  localparam [POSITION_W-1:0] QUARTER_TURN = 11'd192;

  // Build steps of the edge ladder. The span TOF_BINS x TOF_BIN_W is summed
  // in steps 0 to 15, the lower edge follows, then one edge a step. The last
  // edge settles for a cycle in the register file before the ladder is used.
  localparam [STEP_W-1:0] STEP_LOWER = 6'd16;
  localparam [STEP_W-1:0] STEP_FIRST_EDGE = STEP_LOWER + 6'd1;
  localparam [STEP_W-1:0] EDGE_STEPS = EDGES;
  localparam [STEP_W-1:0] STEP_LAST_EDGE = STEP_LOWER + EDGE_STEPS;
  localparam [STEP_W-1:0] STEP_READY = STEP_LAST_EDGE + 6'd2;
  localparam [BIN_W-1:0] LAST_BIN = EDGES;

  localparam [OCCUPANCY_W-1:0] OCCUPANCY_LIMIT = FIFO_DEPTH;

  integer                                n;

  // derived configuration
  reg         [          POSITION_W-1:0] radial_offset_reg;
  reg         [             WORDS_W-1:0] tof_words_reg;
  reg         [            STRIDE_W-1:0] stride_reg;
  reg         [            STRIDE_W-1:0] stride_next;

  // edge ladder
  reg         [              STEP_W-1:0] step_reg;
  reg         [              STEP_W-1:0] step_next;
  reg signed  [              EDGE_W-1:0] ladder_reg;
  reg signed  [              EDGE_W-1:0] edge_lower_reg;
  reg signed  [              EDGE_W-1:0] edge_upper_reg;
  wire                                   summing;
  wire                                   span_term;
  wire signed [              EDGE_W-1:0] bin_width_edge;
  wire signed [              EDGE_W-1:0] ladder_step;
  wire signed [              EDGE_W-1:0] ladder_next;
  wire signed [              EDGE_W-1:0] half_span;
  wire                                   edge_write;
  wire        [         EDGE_ADDR_W-1:0] edge_row;
  wire        [        EDGES*EDGE_W-1:0] edge_rows;
  wire signed [              EDGE_W-1:0] edge_value          [1:EDGES];
  wire                                   ladder_ready;

  // stage 1: crystal sum
  reg                                    valid1_reg;
  reg         [               SUM_W-1:0] sum1_reg;
  reg         [             INDEX_W-1:0] index_a1_reg;
  reg         [              RING_W-1:0] ring_a1_reg;
  reg         [              RING_W-1:0] ring_b1_reg;
  reg         [                DT_W-1:0] dt1_reg;
  reg                                    delayed1_reg;

  // stage 2: view, u_a and table select
  reg                                    valid2_reg;
  reg         [               SUM_W-1:0] ua2_reg;
  reg                                    a_first2_reg;
  reg         [              VIEW_W-1:0] view2_reg;
  reg         [                DT_W-1:0] dt2_reg;
  reg                                    delayed2_reg;
  reg         [               RINGS-1:0] first_select_reg;
  reg         [               RINGS-1:0] second_select_reg;

  // stage 3: radial position, ToF coordinate, table entry
  reg                                    valid3_reg;
  reg signed  [          POSITION_W-1:0] radial3_reg;
  reg signed  [       DT_SINOGRAM_W-1:0] dt3_reg;
  reg         [              VIEW_W-1:0] view3_reg;
  reg                                    delayed3_reg;
  reg         [          LUT_DATA_W-1:0] entry3_reg;

  // stage 4: range checks, ToF bin, plane
  reg                                    valid4_reg;
  reg                                    radial_ok4_reg;
  reg                                    tof_ok4_reg;
  reg                                    plane_ok4_reg;
  reg         [               BIN_W-1:0] bin4_reg;
  reg         [              TERM_W-1:0] term4_reg;
  reg         [              VIEW_W-1:0] view4_reg;
  reg         [         SET_PLANE_W-1:0] set_plane4_reg;
  reg                                    delayed4_reg;

  // stage 5: multiplier input
  reg                                    valid5_reg;
  reg                                    keep5_reg;
  reg         [               ROW_W-1:0] row5_reg;
  reg         [              TERM_W-1:0] offset5_reg;
  reg         [              LANE_W-1:0] lane5_reg;
  reg                                    negative5_reg;

  // stage 6: multiplier output
  reg                                    valid6_reg;
  reg                                    keep6_reg;
  reg         [           PRODUCT_W-1:0] product6_reg;
  reg         [              LANE_W-1:0] lane6_reg;
  reg                                    negative6_reg;

  reg                                    out_of_range_reg;
  reg         [         OCCUPANCY_W-1:0] occupancy_reg;
  reg         [         OCCUPANCY_W-1:0] occupancy_next;

  // table port
  reg                                    table_busy_reg;
  reg                                    table_busy_next;
  reg                                    table_read_reg;
  reg                                    lut_done_reg;

  // stage 1 logic
  wire                                   accept;
  wire        [             GXTAL_W-1:0] crystal_a;
  wire        [             GXTAL_W-1:0] crystal_b;
  wire        [             INDEX_W-1:0] index_a;
  wire        [             INDEX_W-1:0] index_b;
  wire        [               SUM_W-1:0] sum;

  // stage 2 logic
  wire                                   wrap;
  wire        [             INDEX_W-1:0] folded;
  wire signed [                 SUM_W:0] difference;
  wire        [               SUM_W-1:0] ua;
  wire                                   a_first;
  wire        [               RINGS-1:0] ring_a_select;
  wire        [               RINGS-1:0] ring_b_select;
  reg         [               RINGS-1:0] first_select_next;
  reg         [               RINGS-1:0] second_select_next;

  // stage 3 logic
  wire        [               SUM_W-1:0] distance;
  wire signed [          POSITION_W-1:0] radial;
  wire signed [       DT_SINOGRAM_W-1:0] dt_extended;
  wire signed [       DT_SINOGRAM_W-1:0] dt_sinogram;
  wire        [             PLANE_W-1:0] plane;
  wire                                   plane_ok;
  wire                                   set_one;
  wire        [         SET_PLANE_W-1:0] set_plane;

  // stage 4 logic
  wire signed [              EDGE_W-1:0] dt_wide;
  reg         [                 EDGES:1] at_or_above;
  reg         [               BIN_W-1:0] bin;
  wire                                   radial_ok;
  wire                                   tof_ok;
  wire        [            RADIAL_W-1:0] radial_index;
  reg         [              TERM_W-1:0] term;

  // stage 5 logic
  wire        [               ROW_W-1:0] row;
  wire        [              TERM_W-1:0] word_offset;

  // stage 6 and output
  wire        [           PRODUCT_W-1:0] product;
  wire        [         WORD_ADDR_W-1:0] word_address;
  wire        [         WORD_ADDR_W-1:0] m_word_address;
  // HIST_BASE is a multiple of 8
  (* maybe_unused *)
  wire        [       WORD_OFFSET_W-1:0] unused_base_bits;
  wire                                   push;
  wire                                   drop;
  wire                                   pull;
  // the occupancy count keeps room in the queue for every token in flight
  (* maybe_unused *)
  wire                                   unused_fifo_ready;
  (* maybe_unused *)
  wire        [         OCCUPANCY_W-1:0] unused_fifo_count;
  // the energies and the word type bit are not needed
  (* maybe_unused *)
  wire        [                    24:0] unused_token_fields;
  // both tables are read through their rows
  (* maybe_unused *)
  wire        [              EDGE_W-1:0] unused_edge_data;
  (* maybe_unused *)
  wire        [          LUT_DATA_W-1:0] unused_lut_data;

  // plane table
  wire                                   table_issue;
  wire                                   table_write;
  wire                                   table_read;
  wire        [LUT_DEPTH*LUT_DATA_W-1:0] lut_rows;
  reg         [          LUT_DATA_W-1:0] entry;
  integer                                first;
  integer                                second;

  wire                                   idle_state;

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
  assign summing = (step_reg < STEP_LOWER);
  assign span_term = ({1'b0, step_reg[BIN_W-1:0]} < tof_bins);
  assign bin_width_edge = $signed({{(EDGE_W - BIN_WIDTH_W) {1'b0}}, tof_bin_w});
  assign ladder_step = (summing && !span_term) ? $signed({EDGE_W{1'b0}}) : bin_width_edge;
  assign ladder_next = ladder_reg + ladder_step;
  assign half_span = $signed({1'b0, ladder_reg[EDGE_W-1:1]});
  assign ladder_ready = (step_reg == STEP_READY) && !idle_state;
  assign edge_write = !idle_state && (step_reg >= STEP_FIRST_EDGE) && (step_reg <= STEP_LAST_EDGE);
  assign edge_row = step_reg[EDGE_ADDR_W-1:0] - STEP_FIRST_EDGE[EDGE_ADDR_W-1:0];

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
    if (idle_state) begin
      ladder_reg <= {EDGE_W{1'b0}};
    end else if (step_reg == STEP_LOWER) begin
      ladder_reg     <= -half_span;
      edge_lower_reg <= -half_span;
      edge_upper_reg <= ladder_reg - half_span;
    end else if (step_reg <= STEP_LAST_EDGE) begin
      ladder_reg <= ladder_next;
    end
  end

  bcp_latch_rf #(
      .DEPTH(EDGES),
      .WIDTH(EDGE_W)
  ) edge_table (
      .clk    (clk),
      .wr_en  (edge_write),
      .wr_addr(edge_row),
      .wr_data($unsigned(ladder_next)),
      .rd_en  (1'b0),
      .rd_addr({EDGE_ADDR_W{1'b0}}),
      .rd_data(unused_edge_data),
      .rows   (edge_rows)
  );

  genvar rung;
  for (rung = 1; rung <= EDGES; rung = rung + 1) begin : g_edge
    assign edge_value[rung] = $signed(edge_rows[(rung-1)*EDGE_W+:EDGE_W]);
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

  // The table is addressed by two one-hot ring selects, so that no flop
  // drives the whole read mux. A select of zero reads nothing.
  assign ring_a_select = {{(RINGS - 1) {1'b0}}, 1'b1} << ring_a1_reg;
  assign ring_b_select = {{(RINGS - 1) {1'b0}}, 1'b1} << ring_b1_reg;

  always @* begin
    first_select_next  = {RINGS{1'b0}};
    second_select_next = {RINGS{1'b0}};
    if (valid1_reg) begin
      first_select_next  = a_first ? ring_a_select : ring_b_select;
      second_select_next = a_first ? ring_b_select : ring_a_select;
    end else if (table_read) begin
      first_select_next  = {{(RINGS - 1) {1'b0}}, 1'b1} << lut_addr[RING_W+:RING_W];
      second_select_next = {{(RINGS - 1) {1'b0}}, 1'b1} << lut_addr[0+:RING_W];
    end
  end

  always @(posedge clk) begin
    ua2_reg           <= ua;
    a_first2_reg      <= a_first;
    view2_reg         <= folded[INDEX_W-1:1];
    dt2_reg           <= dt1_reg;
    delayed2_reg      <= delayed1_reg;
    first_select_reg  <= first_select_next;
    second_select_reg <= second_select_next;
  end

  // table read
  always @* begin
    entry = {LUT_DATA_W{1'b0}};
    for (first = 0; first < RINGS; first = first + 1) begin
      for (second = 0; second < RINGS; second = second + 1) begin
        if (first_select_reg[first] && second_select_reg[second]) begin
          entry = entry | lut_rows[(first*RINGS+second)*LUT_DATA_W+:LUT_DATA_W];
        end
      end
    end
  end

  // stage 3: radial position, ToF coordinate, plane
  assign distance    = a_first2_reg ? ua2_reg : HALF_TURN[SUM_W-1:0] - ua2_reg;
  assign radial      = $signed({1'b0, distance}) + $signed(radial_offset_reg);
  assign dt_extended = $signed({dt2_reg[DT_W-1], dt2_reg});
  assign dt_sinogram = a_first2_reg ? dt_extended : -dt_extended;

  always @(posedge clk) begin
    radial3_reg  <= radial;
    dt3_reg      <= dt_sinogram;
    view3_reg    <= view2_reg;
    delayed3_reg <= delayed2_reg;
    entry3_reg   <= entry;
  end

  assign plane = entry3_reg[PLANE_W-1:0];
  assign plane_ok = entry3_reg[PLANE_W] && ({1'b0, plane} < num_planes);
  assign set_one = delayed3_reg & delay_mode;
  assign set_plane = (set_one ? num_planes : {PLANES_W{1'b0}}) + {1'b0, plane};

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
      at_or_above[n] = (dt_wide >= edge_value[n]);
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
    plane_ok4_reg  <= plane_ok;
    bin4_reg       <= bin;
    term4_reg      <= term;
    view4_reg      <= view3_reg;
    set_plane4_reg <= set_plane;
    delayed4_reg   <= delayed3_reg;
  end

  // stage 5: (set x NUM_PLANES + plane) x 192 + view
  assign row = {1'b0, set_plane4_reg, 7'd0} + {2'b00, set_plane4_reg, 6'd0} + {9'd0, view4_reg};
  assign word_offset = term4_reg + {9'd0, bin4_reg[BIN_W-1:LANE_W]};

  always @(posedge clk) begin
    keep5_reg     <= radial_ok4_reg & tof_ok4_reg & plane_ok4_reg;
    row5_reg      <= row;
    offset5_reg   <= word_offset;
    lane5_reg     <= bin4_reg[LANE_W-1:0];
    negative5_reg <= delayed4_reg & ~delay_mode;
  end

  // stage 6: x RADIAL_BINS x ceil(TOF_BINS / 4), plus the word within the bin row
  assign product = {{STRIDE_W{1'b0}}, row5_reg} * {{ROW_W{1'b0}}, stride_reg} +
      {{(PRODUCT_W - TERM_W) {1'b0}}, offset5_reg};

  always @(posedge clk) begin
    keep6_reg     <= keep5_reg;
    product6_reg  <= product;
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
  assign word_address = hist_base[ADDR_W-1:WORD_OFFSET_W] +
      {{(WORD_ADDR_W - PRODUCT_W) {1'b0}}, product6_reg};
  assign unused_base_bits = hist_base[WORD_OFFSET_W-1:0];
  assign push = valid6_reg & keep6_reg;
  assign drop = valid6_reg & ~keep6_reg;

  bcp_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(INCREMENT_W)
  ) queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(push),
      .s_ready(unused_fifo_ready),
      .s_data ({word_address, lane6_reg, negative6_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_word_address, m_lane, m_negative}),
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

  // plane table port, the pipeline has priority
  assign table_issue = lut_request & ~table_busy_reg & ~lut_done_reg & ~valid1_reg;
  assign table_write = table_issue & lut_write;
  assign table_read = table_issue & ~lut_write;

  bcp_latch_rf #(
      .DEPTH(LUT_DEPTH),
      .WIDTH(LUT_DATA_W)
  ) plane_table (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(lut_addr),
      .wr_data(lut_wdata),
      .rd_en  (1'b0),
      .rd_addr({LUT_ADDR_W{1'b0}}),
      .rd_data(unused_lut_data),
      .rows   (lut_rows)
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
      table_read_reg <= table_read;
      lut_done_reg   <= table_write | table_read_reg;
    end
  end

  assign m_address    = {m_word_address, {WORD_OFFSET_W{1'b0}}};
  assign lut_done     = lut_done_reg;
  assign lut_rdata    = entry3_reg;
  assign out_of_range = out_of_range_reg;
  assign idle         = (occupancy_reg == {OCCUPANCY_W{1'b0}}) & ~out_of_range_reg;

endmodule
