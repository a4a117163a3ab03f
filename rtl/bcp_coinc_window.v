`include "bcp_defs.vh"

module bcp_coinc_window (
    input  [  `BCP_POLICY_W-1:0] policy,
    input  [     `BCP_SEP_W-1:0] min_mod_sep,
    input  [     `BCP_WIN_W-1:0] coinc_win,
    input  [    `BCP_TIME_W-1:0] opener_time,
    input  [     `BCP_MOD_W-1:0] opener_module,
    input                        bound_passed,
    input  [                8:0] examined_present,
    input  [  9*`BCP_TIME_W-1:0] examined_time,
    input  [   8*`BCP_MOD_W-1:0] examined_module,
    input  [8*`BCP_ENERGY_W-1:0] examined_energy,
    input  [                7:0] examined_repeat,
    output                       complete,
    output [                7:0] emit_mask,
    output                       multiple,
    output                       truncated
);

  localparam TIME_W = `BCP_TIME_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam EXAMINED = 8;
  localparam [MOD_W-1:0] RING = `BCP_NUM_MOD;
  localparam [MOD_W-1:0] HALF_RING = `BCP_NUM_MOD / 2;

  wire [  EXAMINED:0] in_range;
  wire [EXAMINED-1:0] followers;
  wire [EXAMINED-1:0] good;
  wire [EXAMINED-1:0] good_followers;
  wire [EXAMINED-1:0] beyond;
  wire                several;
  reg  [EXAMINED-1:0] richest;
  reg  [EXAMINED-1:0] policy_mask;

  // range and pair quality per examined single
  genvar position;
  generate
    for (position = 0; position <= EXAMINED; position = position + 1) begin : g_range
      wire [TIME_W-1:0] distance = examined_time[position*TIME_W+:TIME_W] - opener_time;
      assign in_range[position] = ~|distance[TIME_W-1:WIN_W] && (distance[WIN_W-1:0] <= coinc_win);
    end

    for (position = 0; position < EXAMINED; position = position + 1) begin : g_pair
      wire [MOD_W-1:0] module_number = examined_module[position*MOD_W+:MOD_W];
      wire [MOD_W-1:0] separation = (module_number > opener_module) ?
          module_number - opener_module : opener_module - module_number;
      wire [MOD_W-1:0] ring_distance = (separation > HALF_RING) ? RING - separation : separation;
      assign good[position] = (separation != {MOD_W{1'b0}}) && (ring_distance >= {1'b0, min_mod_sep});
    end
  endgenerate

  // followers and decision
  assign followers = examined_present[EXAMINED-1:0] & in_range[EXAMINED-1:0] & ~examined_repeat;
  assign good_followers = followers & good;
  assign beyond = examined_present[EXAMINED-1:0] & ~in_range[EXAMINED-1:0];
  assign truncated = examined_present[EXAMINED] & in_range[EXAMINED];
  assign complete = bound_passed | examined_present[EXAMINED] | (|beyond);
  assign several = |(followers & (followers - 1'b1));
  assign multiple = several | truncated;

  // Highest energy among the good followers, earliest on a tie. A binary tree
  // keeps the left entry on equal energy, so the earlier follower wins.
  reg                    level_valid [0:14];
  reg     [ENERGY_W-1:0] level_energy[0:14];
  reg     [         2:0] level_index [0:14];
  integer                node;

  always @* begin
    for (node = 0; node < EXAMINED; node = node + 1) begin
      level_valid[node]  = good_followers[node];
      level_energy[node] = examined_energy[node*ENERGY_W+:ENERGY_W];
      level_index[node]  = node[2:0];
    end
    for (node = EXAMINED; node < 2 * EXAMINED - 1; node = node + 1) begin
      if (level_valid[2*(node-EXAMINED)] &&
          (!level_valid[2*(node-EXAMINED)+1] ||
           level_energy[2*(node-EXAMINED)] >= level_energy[2*(node-EXAMINED)+1])) begin
        level_valid[node]  = 1'b1;
        level_energy[node] = level_energy[2*(node-EXAMINED)];
        level_index[node]  = level_index[2*(node-EXAMINED)];
      end else begin
        level_valid[node]  = level_valid[2*(node-EXAMINED)+1];
        level_energy[node] = level_energy[2*(node-EXAMINED)+1];
        level_index[node]  = level_index[2*(node-EXAMINED)+1];
      end
    end
    richest = {EXAMINED{1'b0}};
    if (level_valid[2*EXAMINED-2]) richest[level_index[2*EXAMINED-2]] = 1'b1;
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

endmodule
