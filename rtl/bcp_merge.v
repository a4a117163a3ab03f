`include "bcp_defs.vh"

module bcp_merge (
    input                                         clk,
    input                                         rst_n,
    input  [                `BCP_RUN_STATE_W-1:0] run_state,
    input  [                     `BCP_TIME_W-1:0] run_clock,
    input                                         run_clock_valid,
    input  [                    `BCP_NUM_MOD-1:0] s_valid,
    input  [`BCP_NUM_MOD*`BCP_MERGE_SINGLE_W-1:0] s_single,
    output [                    `BCP_NUM_MOD-1:0] s_ready,
    input  [  `BCP_NUM_MOD*`BCP_MERGE_TIME_W-1:0] s_bound,
    input  [                    `BCP_NUM_MOD-1:0] s_bound_valid,
    input  [                    `BCP_NUM_MOD-1:0] s_closed,
    output                                        m_valid,
    output [                   `BCP_SINGLE_W-1:0] m_single,
    input                                         m_ready,
    output [                     `BCP_TIME_W-1:0] m_bound,
    output                                        m_bound_valid,
    output                                        m_closed
);

  localparam LANES = `BCP_NUM_MOD;
  localparam NODES = LANES - 1;
  localparam STREAMS = LANES + NODES;
  localparam TIME_W = `BCP_MERGE_TIME_W;
  localparam SINGLE_W = `BCP_MERGE_SINGLE_W;
  localparam FULL_TIME_W = `BCP_TIME_W;
  localparam UPPER_W = FULL_TIME_W - TIME_W;

  // Streams 0 to 23 are the lanes and stream 24 + n is the output of node n.
  // Node n merges streams 2n and 2n + 1, so the levels hold 12, 6, 3, 1 and 1
  // nodes and the last stream is the root output.
  wire [         STREAMS-1:0] stream_valid;
  wire [STREAMS*SINGLE_W-1:0] stream_single;
  wire [         STREAMS-1:0] stream_ready;
  wire [  STREAMS*TIME_W-1:0] stream_bound;
  wire [         STREAMS-1:0] stream_bound_valid;
  wire [         STREAMS-1:0] stream_closed;

  // lanes
  assign stream_valid[LANES-1:0]           = s_valid;
  assign stream_single[LANES*SINGLE_W-1:0] = s_single;
  assign s_ready                           = stream_ready[LANES-1:0];
  assign stream_bound[LANES*TIME_W-1:0]    = s_bound;
  assign stream_bound_valid[LANES-1:0]     = s_bound_valid;
  assign stream_closed[LANES-1:0]          = s_closed;

  // nodes clear in IDLE
  wire                run_idle;

  assign run_idle = (run_state == `BCP_STATE_IDLE);

  // root
  wire [SINGLE_W-1:0] root_single;
  wire [  TIME_W-1:0] root_bound;
  wire                root_bound_valid;

  // full-time reference
  reg                 reference_valid_reg;
  reg                 reference_valid_next;
  reg  [ UPPER_W-1:0] reference_upper_reg;
  reg                 reference_top_reg;
  wire [    TIME_W:0] clock_difference;
  wire                clock_behind;
  wire                clock_borrow;
  wire [ UPPER_W-1:0] clock_upper;
  wire                bound_wraps;
  wire [ UPPER_W-1:0] bound_upper;

  assign root_single = stream_single[(STREAMS-1)*SINGLE_W+:SINGLE_W];
  assign root_bound = stream_bound[(STREAMS-1)*TIME_W+:TIME_W];
  assign root_bound_valid = stream_bound_valid[STREAMS-1];
  assign stream_ready[STREAMS-1] = m_ready;

  // The first bound of a run lies within 2^26 of R, either side, and is
  // extended from R by the borrow or carry of the difference. The reference
  // is dropped whenever the bound is, and in IDLE.
  assign clock_difference = {1'b0, root_bound} - {1'b0, run_clock[TIME_W-1:0]};
  assign clock_behind = clock_difference[TIME_W-1];
  assign clock_borrow = clock_difference[TIME_W];
  assign clock_upper = run_clock[FULL_TIME_W-1:TIME_W] +
      {{(UPPER_W - 1) {clock_behind & ~clock_borrow}}, clock_behind ^ clock_borrow};

  // Later bounds never fall and move less than 2^26 from one cycle to the
  // next, so a wrap of the narrow bound shows as its top bit falling.
  assign bound_wraps = reference_top_reg & ~root_bound[TIME_W-1];
  assign bound_upper = reference_valid_reg ?
      reference_upper_reg + {{(UPPER_W - 1) {1'b0}}, bound_wraps} : clock_upper;

  always @* begin
    reference_valid_next = reference_valid_reg;

    if ((run_state == `BCP_STATE_IDLE) | ~root_bound_valid) reference_valid_next = 1'b0;
    else if (run_clock_valid) reference_valid_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) reference_valid_reg <= 1'b0;
    else reference_valid_reg <= reference_valid_next;
  end

  always @(posedge clk) begin
    if (root_bound_valid) begin
      reference_upper_reg <= bound_upper;
      reference_top_reg   <= root_bound[TIME_W-1];
    end
  end

  // A node holding a single shows its time as the bound, so both share the
  // upper bits.
  assign m_valid       = stream_valid[STREAMS-1];
  assign m_single      = {bound_upper, root_single};
  assign m_bound       = {bound_upper, root_bound};
  assign m_bound_valid = root_bound_valid;
  assign m_closed      = stream_closed[STREAMS-1];

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : gen_node
      // The third level passes lanes 16 to 23 (stream 44) up to the last
      // node, which takes lanes 0 to 15 (stream 45) on its left to keep the
      // lower lanes first.
      localparam LEFT = (node == NODES - 1) ? 2 * node + 1 : 2 * node;
      localparam RIGHT = (node == NODES - 1) ? 2 * node : 2 * node + 1;
      localparam OUTPUT = LANES + node;
      localparam SIDES_ARE_NODES = (node >= LANES / 2) ? 1 : 0;

      bcp_merge_node #(
          .SIDES_ARE_NODES(SIDES_ARE_NODES)
      ) merge_node (
          .clk                (clk),
          .rst_n              (rst_n),
          .clear              (run_idle),
          .s_left_valid       (stream_valid[LEFT]),
          .s_left_single      (stream_single[LEFT*SINGLE_W+:SINGLE_W]),
          .s_left_ready       (stream_ready[LEFT]),
          .s_left_bound       (stream_bound[LEFT*TIME_W+:TIME_W]),
          .s_left_bound_valid (stream_bound_valid[LEFT]),
          .s_left_closed      (stream_closed[LEFT]),
          .s_right_valid      (stream_valid[RIGHT]),
          .s_right_single     (stream_single[RIGHT*SINGLE_W+:SINGLE_W]),
          .s_right_ready      (stream_ready[RIGHT]),
          .s_right_bound      (stream_bound[RIGHT*TIME_W+:TIME_W]),
          .s_right_bound_valid(stream_bound_valid[RIGHT]),
          .s_right_closed     (stream_closed[RIGHT]),
          .m_valid            (stream_valid[OUTPUT]),
          .m_single           (stream_single[OUTPUT*SINGLE_W+:SINGLE_W]),
          .m_ready            (stream_ready[OUTPUT]),
          .m_bound            (stream_bound[OUTPUT*TIME_W+:TIME_W]),
          .m_bound_valid      (stream_bound_valid[OUTPUT]),
          .m_closed           (stream_closed[OUTPUT])
      );
    end
  endgenerate

endmodule
