`include "bcp_defs.vh"

module bcp_coinc_window (
    input  [`BCP_POLICY_W-1:0] policy,
    input                      bound_passed,
    input  [              8:0] examined_present,
    input  [              8:0] examined_in_range,
    input  [              7:0] examined_good,
    input  [              7:0] examined_repeat,
    output                     complete,
    output [              7:0] emit_mask,
    output                     multiple,
    output                     truncated,
    output                     emitting
);

  localparam EXAMINED = 8;

  wire [EXAMINED-1:0] followers;
  wire [EXAMINED-1:0] good_followers;
  wire [EXAMINED-1:0] beyond;
  wire [EXAMINED-1:0] seen_before;
  wire                several;

  assign followers = examined_present[EXAMINED-1:0] & examined_in_range[EXAMINED-1:0] &
      ~examined_repeat;
  assign good_followers = followers & examined_good;
  assign beyond = examined_present[EXAMINED-1:0] & ~examined_in_range[EXAMINED-1:0];
  assign truncated = examined_present[EXAMINED] & examined_in_range[EXAMINED];
  assign complete = bound_passed | examined_present[EXAMINED] | (|beyond);

  // two or more followers
  genvar slot;
  generate
    for (slot = 0; slot < EXAMINED; slot = slot + 1) begin : g_seen
      if (slot == 0) begin : g_first
        assign seen_before[slot] = 1'b0;
      end else begin : g_later
        assign seen_before[slot] = |followers[slot-1:0];
      end
    end
  endgenerate

  assign several = |(followers & seen_before);
  assign multiple = several | truncated;

  // KILL_MULTIPLES drops a multiple. A MAX_ENERGY multiple keeps all its
  // good followers here, and the energy tournament narrows them to the
  // winner a cycle later.
  assign emit_mask = ((policy == `BCP_POLICY_KILL_MULTIPLES) && multiple) ? {EXAMINED{1'b0}} :
      good_followers;
  assign emitting = |emit_mask;

endmodule
