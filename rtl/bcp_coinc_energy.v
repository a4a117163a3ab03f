`include "bcp_defs.vh"

module bcp_coinc_energy #(
    parameter DEPTH   = 16,
    parameter INDEX_W = 4
) (
    input                            clk,
    input                            rst_n,
    input                            clear,
    input  [DEPTH*`BCP_ENERGY_W-1:0] slot_energies,
    input                            prompt_request,
    input  [            INDEX_W-1:0] prompt_first,
    input  [                    7:0] prompt_candidates,
    input                            delayed_request,
    input  [            INDEX_W-1:0] delayed_first,
    input  [                    7:0] delayed_candidates,
    output                           prompt_fix,
    output                           delayed_fix,
    output [                    7:0] fix_mask
);

  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam EXAMINED = 8;

  // One tournament serves both sides, a cycle after the decision. The
  // delayed side has it first, and the prompt side does not decide a
  // MAX_ENERGY multiple in a cycle in which the delayed side asks.
  reg                prompt_due_reg;
  reg                delayed_due_reg;
  reg [ INDEX_W-1:0] first_reg;
  reg [EXAMINED-1:0] candidates_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prompt_due_reg  <= 1'b0;
      delayed_due_reg <= 1'b0;
    end else begin
      prompt_due_reg  <= prompt_request && !delayed_request;
      delayed_due_reg <= delayed_request;
    end
  end

  always @(posedge clk) begin
    if (delayed_request) begin
      first_reg      <= delayed_first;
      candidates_reg <= delayed_candidates;
    end else begin
      first_reg      <= prompt_first;
      candidates_reg <= prompt_candidates;
    end
  end

  // The tournament runs over the rows where they sit. Each row carries its
  // place in the window, which breaks ties toward the earlier follower and
  // names the winner.
  localparam RANK_W = INDEX_W;
  localparam KEY_W = 1 + ENERGY_W + RANK_W;
  localparam LEVELS = INDEX_W;

  wire [DEPTH*KEY_W-1:0] level_keys[0:LEVELS];

  genvar row;
  genvar level;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      localparam [INDEX_W-1:0] ROW = row;
      wire [RANK_W-1:0] rank = ROW - first_reg;
      wire candidate = !rank[RANK_W-1] && candidates_reg[rank[RANK_W-2:0]];

      // {valid, energy, inverted rank}
      assign level_keys[0][row*KEY_W+:KEY_W] = {
        candidate, slot_energies[row*ENERGY_W+:ENERGY_W], ~rank
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam NODES = DEPTH >> (level + 1);

      for (row = 0; row < NODES; row = row + 1) begin : g_node
        wire [KEY_W-1:0] left = level_keys[level][(2*row)*KEY_W+:KEY_W];
        wire [KEY_W-1:0] right = level_keys[level][(2*row+1)*KEY_W+:KEY_W];

        assign level_keys[level+1][row*KEY_W+:KEY_W] = (right > left) ? right : left;
      end

      if (NODES < DEPTH) begin : g_upper
        assign level_keys[level+1][DEPTH*KEY_W-1:NODES*KEY_W] = {((DEPTH - NODES) * KEY_W) {1'b0}};
      end
    end
  endgenerate

  wire [KEY_W-1:0] winner = level_keys[LEVELS][KEY_W-1:0];
  wire [RANK_W-2:0] winner_place = ~winner[RANK_W-2:0];
  reg [EXAMINED-1:0] winner_mask;

  always @* begin
    winner_mask = {EXAMINED{1'b0}};
    winner_mask[winner_place] = winner[KEY_W-1];
  end

  assign fix_mask = winner_mask;

  assign prompt_fix = prompt_due_reg;
  assign delayed_fix = delayed_due_reg;

endmodule
