`include "bcp_defs.vh"

module bcp_coinc_gate #(
    parameter INPUTS = 4
) (
    input                      clk,
    input                      rst_n,
    input                      clear,
    input  [       INPUTS-1:0] gate_in,
    input                      time_valid,
    input  [`BCP_COARSE_W-1:0] coarse_time,
    input                      drop_untimed,
    input                      take,
    output                     word_valid,
    output [  `BCP_WORD_W-1:0] word,
    output                     pending
);

  localparam COARSE_W = `BCP_COARSE_W;
  localparam WORD_W = `BCP_WORD_W;
  localparam INPUT_W = 2;
  localparam PAD_W = WORD_W - 3 - 1 - INPUT_W - COARSE_W;
  localparam ARM_W = 3;
  localparam [ARM_W-1:0] ARM_CYCLES = 3'd5;

  wire    [  INPUTS-1:0] level;
  reg     [  INPUTS-1:0] previous_reg;
  wire    [  INPUTS-1:0] edge_seen;
  wire    [  INPUTS-1:0] edge_taken;
  reg     [   ARM_W-1:0] arm_count_reg;
  wire                   armed;
  reg     [  INPUTS-1:0] held_reg;
  reg     [  INPUTS-1:0] held_level_reg;
  reg     [  INPUTS-1:0] held_timed_reg;
  reg     [COARSE_W-1:0] held_time_reg   [0:INPUTS-1];
  reg     [ INPUT_W-1:0] first_reg;
  reg     [  INPUTS-1:0] ready;
  reg     [  INPUTS-1:0] chosen;
  reg     [ INPUT_W-1:0] chosen_input;
  reg     [ INPUT_W-1:0] candidate_input;
  integer                offset;
  integer                held_input;
  integer                level_input;

  bcp_sync2 #(
      .WIDTH(INPUTS)
  ) synchronizer (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(gate_in),
      .sync_out(level)
  );

  // The previous level is tracked in every state, so the first cycle of a run
  // does not see a false edge.
  always @(posedge clk) begin
    if (!rst_n) previous_reg <= {INPUTS{1'b0}};
    else previous_reg <= level;
  end

  assign edge_seen = level ^ previous_reg;

  // Edges count from the fifth cycle of a run. In the top a change sampled at
  // the pins at the edge at which RUN = 1 takes effect arrives here four
  // cycles later and belongs to the levels the run starts with.
  always @(posedge clk) begin
    if (!rst_n || clear) arm_count_reg <= {ARM_W{1'b0}};
    else if (arm_count_reg != ARM_CYCLES) arm_count_reg <= arm_count_reg + 1'b1;
  end

  assign armed = (arm_count_reg == ARM_CYCLES);
  assign edge_taken = edge_seen & {INPUTS{armed}};

  // round robin among the ready inputs
  always @* begin
    ready        = held_reg & held_timed_reg;
    chosen       = {INPUTS{1'b0}};
    chosen_input = {INPUT_W{1'b0}};
    for (offset = INPUTS - 1; offset >= 0; offset = offset - 1) begin
      candidate_input = first_reg + offset[INPUT_W-1:0];
      if (ready[candidate_input]) begin
        chosen                  = {INPUTS{1'b0}};
        chosen[candidate_input] = 1'b1;
        chosen_input            = candidate_input;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) first_reg <= {INPUT_W{1'b0}};
    else if (take) first_reg <= chosen_input + 1'b1;
  end

  // held words
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      held_reg <= {INPUTS{1'b0}};
    end else begin
      for (held_input = 0; held_input < INPUTS; held_input = held_input + 1) begin
        if (edge_taken[held_input]) held_reg[held_input] <= 1'b1;
        else if (take && chosen[held_input]) held_reg[held_input] <= 1'b0;
        else if (drop_untimed && !held_timed_reg[held_input]) held_reg[held_input] <= 1'b0;
      end
    end
  end

  // An edge on a held input only replaces the level, unless the held word
  // leaves in the same cycle and the edge starts a new one.
  always @(posedge clk) begin
    for (level_input = 0; level_input < INPUTS; level_input = level_input + 1) begin
      if (edge_taken[level_input]) held_level_reg[level_input] <= level[level_input];
      if (edge_taken[level_input] && (!held_reg[level_input] || (take && chosen[level_input]))) begin
        held_timed_reg[level_input] <= time_valid;
        held_time_reg[level_input]  <= coarse_time;
      end else if (held_reg[level_input] && !held_timed_reg[level_input] && time_valid) begin
        held_timed_reg[level_input] <= 1'b1;
        held_time_reg[level_input]  <= coarse_time;
      end
    end
  end

  assign word_valid = |ready;
  assign word = {
    `BCP_TYPE_GATE,
    {PAD_W{1'b0}},
    held_level_reg[chosen_input],
    chosen_input,
    held_time_reg[chosen_input]
  };
  // An edge counts as pending in the cycle it is seen, before it is held,
  // because the drain could otherwise end with its word on the way to the list.
  assign pending = (|held_reg) | (|edge_taken);

endmodule
