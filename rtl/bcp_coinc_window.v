`include "bcp_defs.vh"

module bcp_coinc_window #(
    parameter RICHEST = 1
) (
    input  [`BCP_POLICY_W-1:0] policy,
    input                      bound_passed,
    input  [              8:0] examined_present,
    input  [              8:0] examined_in_range,
    input  [              7:0] examined_good,
    input  [              7:0] examined_repeat,
    input  [             95:0] examined_energy,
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
  wire [EXAMINED-1:0] richest;
  reg  [EXAMINED-1:0] policy_mask;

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

  assign several  = |(followers & seen_before);
  assign multiple = several | truncated;

  // With RICHEST at 0 a MAX_ENERGY multiple keeps all its good followers, and
  // the caller narrows them to the winner a cycle later.
  generate
    if (RICHEST) begin : g_richest
      bcp_coinc_richest tournament (
          .candidates(good_followers),
          .energies  (examined_energy),
          .richest   (richest)
      );
    end else begin : g_deferred
      /* verilator lint_off UNUSEDSIGNAL */
      (* maybe_unused *)
      wire unused_energy = ^examined_energy;
      /* verilator lint_on UNUSEDSIGNAL */

      assign richest = good_followers;
    end
  endgenerate

  // policy outcome
  always @* begin
    case (policy)
      `BCP_POLICY_KILL_MULTIPLES: policy_mask = multiple ? {EXAMINED{1'b0}} : good_followers;
      `BCP_POLICY_MAX_ENERGY:     policy_mask = multiple ? richest : good_followers;
      default:                    policy_mask = good_followers;
    endcase
  end

  assign emit_mask = policy_mask;

  // Pairs to emit are found without the energy tournament, so a decision
  // that waits for a free result slot does not also wait for the winner.
  assign emitting = (|good_followers) && !((policy == `BCP_POLICY_KILL_MULTIPLES) && multiple);

endmodule
