`include "bcp_defs.vh"

module bcp_coinc_richest (
    input  [ 7:0] candidates,
    input  [95:0] energies,
    output [ 7:0] richest
);

  localparam EXAMINED = 8;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam PICK_W = 3;

  // highest energy, earlier candidate on a tie
  wire [         3:0] pair_valid;
  wire [ENERGY_W-1:0] pair_energy  [0:3];
  wire [         3:0] pair_pick;
  wire [         1:0] quad_valid;
  wire [ENERGY_W-1:0] quad_energy  [0:1];
  wire [  PICK_W-2:0] quad_pick    [0:1];
  wire                final_late;
  wire                winner_valid;
  wire [  PICK_W-1:0] winner;
  reg  [EXAMINED-1:0] winner_mask;

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_pair
      wire [ENERGY_W-1:0] early_energy = energies[(2*slot)*ENERGY_W+:ENERGY_W];
      wire [ENERGY_W-1:0] late_energy = energies[(2*slot+1)*ENERGY_W+:ENERGY_W];
      wire                take_late;

      assign take_late = candidates[2*slot+1] &&
          (!candidates[2*slot] || (late_energy > early_energy));
      assign pair_valid[slot] = candidates[2*slot] | candidates[2*slot+1];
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

  assign final_late = quad_valid[1] && (!quad_valid[0] || (quad_energy[1] > quad_energy[0]));
  assign winner_valid = quad_valid[0] | quad_valid[1];
  assign winner = final_late ? {1'b1, quad_pick[1]} : {1'b0, quad_pick[0]};

  always @* begin
    winner_mask = {EXAMINED{1'b0}};
    winner_mask[winner] = winner_valid;
  end

  assign richest = winner_mask;

endmodule
