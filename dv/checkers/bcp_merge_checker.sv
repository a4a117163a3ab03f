`include "bcp_defs.vh"

// Lint does not count the uses inside properties, and the payload below the
// time is never read.
/* verilator lint_off UNUSEDSIGNAL */

module bcp_merge_checker #(
    parameter int TIME_W   = `BCP_MERGE_TIME_W,
    parameter int SINGLE_W = `BCP_MERGE_SINGLE_W
) (
    input logic clk,
    input logic rst_n,
    input logic s_left_valid,
    input logic [SINGLE_W-1:0] s_left_single,
    input logic s_left_ready,
    input logic [TIME_W-1:0] s_left_bound,
    input logic s_left_bound_valid,
    input logic s_left_closed,
    input logic s_right_valid,
    input logic [SINGLE_W-1:0] s_right_single,
    input logic s_right_ready,
    input logic [TIME_W-1:0] s_right_bound,
    input logic s_right_bound_valid,
    input logic s_right_closed,
    input logic m_valid,
    input logic [SINGLE_W-1:0] m_single,
    input logic m_ready,
    input logic [TIME_W-1:0] m_bound,
    input logic m_bound_valid,
    input logic m_closed
);

  localparam int TIME_LOW = SINGLE_W - TIME_W;
  localparam logic [TIME_W-1:0] RECENT = 1 << (TIME_W - 2);

  logic [TIME_W-1:0] output_time;
  logic [TIME_W-1:0] left_time;
  logic [TIME_W-1:0] right_time;
  logic [TIME_W-1:0] left_effective;
  logic [TIME_W-1:0] right_effective;
  logic              left_present;
  logic              right_present;
  logic              load;
  logic              left_allowed;
  logic              right_allowed;
  logic              history_clear;
  logic              from_right_reg;
  logic              last_from_right_reg;
  logic              last_output_seen_reg;
  logic [TIME_W-1:0] last_output_time_reg;
  logic              last_bound_seen_reg;
  logic [TIME_W-1:0] last_bound_reg;

  function automatic logic earlier(input logic [TIME_W-1:0] first, input logic [TIME_W-1:0] second);
    logic [TIME_W-1:0] gap;
    gap = second - first;
    return (gap != '0) && !gap[TIME_W-1];
  endfunction

  assign output_time     = m_single[TIME_LOW+:TIME_W];
  assign left_time       = s_left_single[TIME_LOW+:TIME_W];
  assign right_time      = s_right_single[TIME_LOW+:TIME_W];
  assign left_effective  = s_left_valid ? left_time : s_left_bound;
  assign right_effective = s_right_valid ? right_time : s_right_bound;
  assign left_present    = s_left_valid | s_left_bound_valid;
  assign right_present   = s_right_valid | s_right_bound_valid;

  // release rule: ties go left
  assign load            = !m_valid || m_ready;
  assign left_allowed    = s_left_valid &&
      (s_right_closed || (right_present && !earlier(right_effective, left_effective)));
  assign right_allowed   = s_right_valid &&
      (s_left_closed || (left_present && earlier(right_effective, left_effective)));

  // A run ends with the node closed, and in IDLE the lanes report no bound,
  // so either one starts a new history. Within a run a node that has
  // delivered a single keeps its bound.
  assign history_clear   = m_closed | (~m_valid & ~m_bound_valid);

  // history
  always_ff @(posedge clk) begin
    if (!rst_n || history_clear) begin
      last_output_seen_reg <= 1'b0;
      last_bound_seen_reg  <= 1'b0;
    end else begin
      if (m_valid && m_ready) begin
        last_output_seen_reg <= 1'b1;
        last_output_time_reg <= output_time;
        last_from_right_reg  <= from_right_reg;
      end
      if (m_bound_valid) begin
        last_bound_seen_reg <= 1'b1;
        last_bound_reg      <= m_bound;
      end
    end
  end

  // side of the held single
  always_ff @(posedge clk) begin
    if (s_left_ready || s_right_ready) from_right_reg <= s_right_ready;
  end

  // Consecutive outputs far apart alias in the modulo compare, so only recent
  // ones are compared. output_after_last_bound covers the long gaps.
  output_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_ready && last_output_seen_reg &&
        (last_bound_reg - last_output_time_reg < RECENT) |-> !earlier(
      output_time, last_output_time_reg
  ));

  output_after_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_bound_valid |-> !earlier(
      output_time, m_bound
  ));

  output_after_last_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && last_bound_seen_reg |-> !earlier(
      output_time, last_bound_reg
  ));

  // bound
  bound_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && last_bound_seen_reg |-> !earlier(
      m_bound, last_bound_reg
  ));

  bound_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_bound == output_time);

  bound_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_bound_valid);

  // closed and handshake
  closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_closed |-> !m_valid);

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_single
  ));

  one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_left_ready && s_right_ready));

  // two heads, or a head beside a closed side, always let one go
  progress_heads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!m_valid || m_ready) && s_left_valid && s_right_valid |-> s_left_ready || s_right_ready);

  progress_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!m_valid || m_ready) && s_left_valid && s_right_closed |-> s_left_ready);

  progress_right :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!m_valid || m_ready) && s_right_valid && s_left_closed |-> s_right_ready);

  ready_with_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!s_left_ready || s_left_valid) && (!s_right_ready || s_right_valid));

  // The properties below restate the merge4 proof, so that simulation checks
  // them at full width.
  release_left :
  assert property (@(posedge clk) disable iff (!rst_n) s_left_ready == (load && left_allowed));

  release_right :
  assert property (@(posedge clk) disable iff (!rst_n) s_right_ready == (load && right_allowed));

  // nothing lost or duplicated
  taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_left_ready || s_right_ready |=> m_valid &&
        m_single == $past(s_right_ready ? s_right_single : s_left_single));

  nothing_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    load && !s_left_ready && !s_right_ready |=> !m_valid);

  // ties leave the left side first
  tie_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_ready && last_output_seen_reg && output_time == last_output_time_reg &&
        last_from_right_reg && (last_bound_reg - last_output_time_reg < RECENT) |-> from_right_reg);

  head_before_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && from_right_reg && !s_left_closed |-> earlier(output_time, left_effective));

  // held single and bound against the sides. A node keeps its bound and
  // closed flag for a cycle after the lanes reopen at the end of a run, so the
  // bound checks wait for the closed flag to clear.
  head_within_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && !s_left_closed |-> !earlier(left_effective, output_time));

  head_within_right :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && !s_right_closed |-> !earlier(right_effective, output_time));

  bound_within_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && !m_closed && !s_left_closed |-> !earlier(left_effective, m_bound));

  bound_within_right :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && !m_closed && !s_right_closed |-> !earlier(right_effective, m_bound));

  bound_needs_sides :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid && !m_closed |-> (s_left_closed || left_present) && (s_right_closed || right_present));

  closed_sides :
  assert property (@(posedge clk) disable iff (!rst_n) m_closed |-> $past(s_left_closed && s_right_closed));

endmodule

bind bcp_merge_node bcp_merge_checker #(
    .TIME_W  (TIME_W),
    .SINGLE_W(SINGLE_W)
) checks (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_left_valid       (s_left_valid),
    .s_left_single      (s_left_single),
    .s_left_ready       (s_left_ready),
    .s_left_bound       (s_left_bound),
    .s_left_bound_valid (s_left_bound_valid),
    .s_left_closed      (s_left_closed),
    .s_right_valid      (s_right_valid),
    .s_right_single     (s_right_single),
    .s_right_ready      (s_right_ready),
    .s_right_bound      (s_right_bound),
    .s_right_bound_valid(s_right_bound_valid),
    .s_right_closed     (s_right_closed),
    .m_valid            (m_valid),
    .m_single           (m_single),
    .m_ready            (m_ready),
    .m_bound            (m_bound),
    .m_bound_valid      (m_bound_valid),
    .m_closed           (m_closed)
);

/* verilator lint_on UNUSEDSIGNAL */
