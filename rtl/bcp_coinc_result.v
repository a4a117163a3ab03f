`include "bcp_defs.vh"

module bcp_coinc_result #(
    parameter POINTER_W = 5,
    parameter EXAMINED  = 8
) (
    input                         clk,
    input                         rst_n,
    input                         clear,
    input                         push,
    input  [       POINTER_W-1:0] push_base,
    input  [        EXAMINED-1:0] push_mask,
    input  [     `BCP_TIME_W-1:0] push_key,
    input  [    `BCP_GXTAL_W-1:0] push_gxtal,
    input  [   `BCP_ENERGY_W-1:0] push_energy,
    input                         fix,
    input  [        EXAMINED-1:0] fix_mask,
    input                         take,
    output                        free,
    output                        head_valid,
    output                        head_ready,
    output [       POINTER_W-1:0] head_base,
    output [$clog2(EXAMINED)-1:0] head_pick,
    output [     `BCP_TIME_W-1:0] head_key,
    output [    `BCP_GXTAL_W-1:0] head_gxtal,
    output [   `BCP_ENERGY_W-1:0] head_energy
);

  localparam TIME_W = `BCP_TIME_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam PICK_W = $clog2(EXAMINED);

  reg                     head_valid_reg;
  reg                     tail_valid_reg;
  reg     [POINTER_W-1:0] head_base_reg;
  reg     [ EXAMINED-1:0] head_mask_reg;
  reg     [   TIME_W-1:0] head_key_reg;
  reg     [  GXTAL_W-1:0] head_gxtal_reg;
  reg     [ ENERGY_W-1:0] head_energy_reg;
  reg     [POINTER_W-1:0] tail_base_reg;
  reg     [ EXAMINED-1:0] tail_mask_reg;
  reg     [   TIME_W-1:0] tail_key_reg;
  reg     [  GXTAL_W-1:0] tail_gxtal_reg;
  reg     [ ENERGY_W-1:0] tail_energy_reg;
  reg                     pushed_head_reg;
  reg     [   PICK_W-1:0] pick;
  wire                    head_last;
  wire                    retire;
  wire                    fix_head;
  wire                    fix_tail;
  wire    [ EXAMINED-1:0] tail_mask;
  integer                 position;

  // pairs leave lowest follower first
  always @* begin
    pick = {PICK_W{1'b0}};
    for (position = EXAMINED - 1; position >= 0; position = position - 1) begin
      if (head_mask_reg[position]) pick = position[PICK_W-1:0];
    end
  end

  assign head_last = ~|(head_mask_reg & (head_mask_reg - 1'b1));
  assign retire    = take && head_last;
  assign free      = !tail_valid_reg || retire;

  // A fix replaces the mask of the entry pushed in the previous cycle. That
  // entry cannot be taken before, so a fixed head is held for the cycle.
  assign fix_head   = fix && pushed_head_reg;
  assign fix_tail   = fix && !pushed_head_reg;
  assign tail_mask  = fix_tail ? fix_mask : tail_mask_reg;
  assign head_ready = head_valid_reg && !fix_head;

  always @(posedge clk) begin
    pushed_head_reg <= push && (retire ? !tail_valid_reg : !head_valid_reg);
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else if (retire) begin
      head_valid_reg <= tail_valid_reg || push;
      tail_valid_reg <= tail_valid_reg && push;
    end else if (push) begin
      head_valid_reg <= 1'b1;
      tail_valid_reg <= head_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (retire && tail_valid_reg) begin
      head_base_reg   <= tail_base_reg;
      head_mask_reg   <= tail_mask;
      head_key_reg    <= tail_key_reg;
      head_gxtal_reg  <= tail_gxtal_reg;
      head_energy_reg <= tail_energy_reg;
    end else if (push && (retire || !head_valid_reg)) begin
      head_base_reg   <= push_base;
      head_mask_reg   <= push_mask;
      head_key_reg    <= push_key;
      head_gxtal_reg  <= push_gxtal;
      head_energy_reg <= push_energy;
    end else if (fix_head) begin
      head_mask_reg <= fix_mask;
    end else if (take) begin
      head_mask_reg <= head_mask_reg & (head_mask_reg - 1'b1);
    end
    if (push) begin
      tail_base_reg   <= push_base;
      tail_mask_reg   <= push_mask;
      tail_key_reg    <= push_key;
      tail_gxtal_reg  <= push_gxtal;
      tail_energy_reg <= push_energy;
    end else if (fix_tail) begin
      tail_mask_reg <= fix_mask;
    end
  end

  assign head_valid  = head_valid_reg;
  assign head_base   = head_base_reg;
  assign head_pick   = pick;
  assign head_key    = head_key_reg;
  assign head_gxtal  = head_gxtal_reg;
  assign head_energy = head_energy_reg;

endmodule
