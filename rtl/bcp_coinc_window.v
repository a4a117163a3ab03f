`include "bcp_defs.vh"

module bcp_coinc_window (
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
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam PICK_W = 3;

  wire [EXAMINED-1:0] followers;
  wire [EXAMINED-1:0] good_followers;
  wire [EXAMINED-1:0] beyond;
  wire [EXAMINED-1:0] seen_before;
  wire                several;
  reg  [EXAMINED-1:0] richest;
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

  // highest energy, earlier follower on a tie
  wire [         3:0] pair_valid;
  wire [ENERGY_W-1:0] pair_energy  [0:3];
  wire [         3:0] pair_pick;
  wire [         1:0] quad_valid;
  wire [ENERGY_W-1:0] quad_energy  [0:1];
  wire [  PICK_W-2:0] quad_pick    [0:1];
  wire                winner_valid;
  wire [  PICK_W-1:0] winner;

  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_pair
      wire [ENERGY_W-1:0] early_energy = examined_energy[(2*slot)*ENERGY_W+:ENERGY_W];
      wire [ENERGY_W-1:0] late_energy = examined_energy[(2*slot+1)*ENERGY_W+:ENERGY_W];
      wire                take_late;

      assign take_late = good_followers[2*slot+1] &&
          (!good_followers[2*slot] || (late_energy > early_energy));
      assign pair_valid[slot] = good_followers[2*slot] | good_followers[2*slot+1];
      assign pair_energy[slot] = take_late ? late_energy : early_energy;
      assign pair_pick[slot] = take_late;
    end

    for (slot = 0; slot < 2; slot = slot + 1) begin : g_quad
      wire take_late;

      assign take_late = pair_valid[2*slot+1] &&
          (!pair_valid[2*slot] || (pair_energy[2*slot+1] > pair_energy[2*slot]));
      assign quad_valid[slot] = pair_valid[2*slot] | pair_valid[2*slot+1];
      assign quad_energy[slot] = take_late ? pair_energy[2*slot+1] : pair_energy[2*slot];
      assign quad_pick[slot] = take_late ? {1'b1, pair_pick[2*slot+1]} : {1'b0, pair_pick[2*slot]};
    end
  endgenerate

  wire final_late;

  assign final_late = quad_valid[1] && (!quad_valid[0] || (quad_energy[1] > quad_energy[0]));
  assign winner_valid = quad_valid[0] | quad_valid[1];
  assign winner = final_late ? {1'b1, quad_pick[1]} : {1'b0, quad_pick[0]};

  always @* begin
    richest = {EXAMINED{1'b0}};
    richest[winner] = winner_valid;
  end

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
