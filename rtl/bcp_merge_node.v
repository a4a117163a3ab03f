`include "bcp_defs.vh"

module bcp_merge_node #(
    parameter TIME_W          = `BCP_MERGE_TIME_W,
    parameter SINGLE_W        = `BCP_MERGE_SINGLE_W,
    parameter SIDES_ARE_NODES = 0
) (
    input                 clk,
    input                 rst_n,
    input                 clear,
    input                 s_left_valid,
    input  [SINGLE_W-1:0] s_left_single,
    output                s_left_ready,
    input  [  TIME_W-1:0] s_left_bound,
    input                 s_left_bound_valid,
    input                 s_left_closed,
    input                 s_right_valid,
    input  [SINGLE_W-1:0] s_right_single,
    output                s_right_ready,
    input  [  TIME_W-1:0] s_right_bound,
    input                 s_right_bound_valid,
    input                 s_right_closed,
    output                m_valid,
    output [SINGLE_W-1:0] m_single,
    input                 m_ready,
    output [  TIME_W-1:0] m_bound,
    output                m_bound_valid,
    output                m_closed
);

  // The time is the top field of a single (BCP_MERGE_SINGLE_TIME). The
  // formal proof shrinks both widths.
  localparam TIME_LOW = SINGLE_W - TIME_W;

  reg                 m_valid_reg;
  reg                 m_valid_next;
  reg  [TIME_LOW-1:0] m_payload_reg;
  reg  [TIME_LOW-1:0] m_payload_next;
  reg  [  TIME_W-1:0] m_bound_reg;
  reg  [  TIME_W-1:0] m_bound_next;
  reg                 m_bound_valid_reg;
  reg                 m_bound_valid_next;
  reg                 m_closed_reg;
  reg                 m_closed_next;

  wire [  TIME_W-1:0] left_effective;
  wire [  TIME_W-1:0] right_effective;
  wire                left_present;
  wire                right_present;
  wire [  TIME_W-1:0] distance;
  wire                left_first;
  wire                right_first;
  wire                left_go;
  wire                right_go;
  wire                load_enable;
  wire                hold;
  wire                bound_from_left;

  // A node's bound register holds the time of its single, so a side that is
  // a node needs no select for its effective bound. A lane shows its own
  // bound beside its head.
  assign left_effective  = (s_left_valid && SIDES_ARE_NODES == 0) ?
      s_left_single[TIME_LOW+:TIME_W] : s_left_bound;
  assign right_effective = (s_right_valid && SIDES_ARE_NODES == 0) ?
      s_right_single[TIME_LOW+:TIME_W] : s_right_bound;
  assign left_present = s_left_valid | s_left_bound_valid;
  assign right_present = s_right_valid | s_right_bound_valid;

  // One subtraction serves both orders. The left side wins ties, and the
  // right side needs the left strictly later, which is a distance in the
  // upper half other than its first value.
  assign distance = right_effective - left_effective;
  assign left_first = ~distance[TIME_W-1];
  assign right_first = distance[TIME_W-1] & (|distance[TIME_W-2:0]);

  // release
  assign left_go = s_left_valid & (s_right_closed | (right_present & left_first));
  assign right_go = s_right_valid & (s_left_closed | (left_present & right_first));

  // Keep the ready path to one gate per level, because m_ready can come
  // straight from the parent.
  assign load_enable = ~m_valid_reg | m_ready;
  assign s_left_ready = load_enable & left_go;
  assign s_right_ready = load_enable & right_go;
  assign hold = m_valid_reg & ~m_ready;

  // A released single is always the earlier side, so the bound taken from the
  // sides in that cycle is its time.
  assign bound_from_left = s_right_closed | (~s_left_closed & left_first);

  // payload below the time
  always @* begin
    m_valid_next   = m_valid_reg;
    m_payload_next = m_payload_reg;

    if (load_enable) begin
      m_valid_next   = left_go | right_go;
      m_payload_next = right_go ? s_right_single[TIME_LOW-1:0] : s_left_single[TIME_LOW-1:0];
    end
  end

  // Both sides closed with nothing held keeps the last bound, which the
  // parent ignores anyway.
  always @* begin
    m_bound_next       = m_bound_reg;
    m_bound_valid_next = m_bound_valid_reg;

    if (hold) begin
      m_bound_valid_next = 1'b1;
    end else if (~s_left_closed | ~s_right_closed) begin
      m_bound_next       = bound_from_left ? left_effective : right_effective;
      m_bound_valid_next = (s_left_closed | left_present) & (s_right_closed | right_present);
    end
  end

  always @* begin
    m_closed_next = s_left_closed & s_right_closed & ~m_valid_next;
  end

  // Clear in IDLE, because the quiet lanes of IDLE take a cycle per level to
  // reach the root and the next run can start before they do.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      m_valid_reg       <= 1'b0;
      m_bound_valid_reg <= 1'b0;
      m_closed_reg      <= 1'b0;
    end else begin
      m_valid_reg       <= m_valid_next;
      m_bound_valid_reg <= m_bound_valid_next;
      m_closed_reg      <= m_closed_next;
    end
  end

  always @(posedge clk) begin
    m_payload_reg <= m_payload_next;
    m_bound_reg   <= m_bound_next;
  end

  assign m_valid       = m_valid_reg;
  assign m_single      = {m_bound_reg, m_payload_reg};
  assign m_bound       = m_bound_reg;
  assign m_bound_valid = m_bound_valid_reg;
  assign m_closed      = m_closed_reg;

endmodule
