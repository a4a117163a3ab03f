module bcp_sorter #(
    parameter DEPTH  = 8,
    parameter KEY_W  = 18,
    parameter DATA_W = 32
) (
    input                        clk,
    input                        rst_n,
    input                        clear,
    input                        insert_valid,
    input  [          KEY_W-1:0] insert_key,
    input  [         DATA_W-1:0] insert_data,
    input                        pop,
    output [          KEY_W-1:0] head_key,
    output [         DATA_W-1:0] head_data,
    output [$clog2(DEPTH+1)-1:0] count,
    output                       empty,
    output                       full
);

  localparam COUNT_W = $clog2(DEPTH + 1);

  reg     [  KEY_W-1:0] key_reg     [0:DEPTH-1];
  reg     [ DATA_W-1:0] data_reg    [0:DEPTH-1];
  reg     [  KEY_W-1:0] key_next    [0:DEPTH-1];
  reg     [ DATA_W-1:0] data_next   [0:DEPTH-1];
  reg     [  DEPTH-1:0] valid_reg;
  reg     [  DEPTH-1:0] valid_next;
  reg     [COUNT_W-1:0] count_reg;
  reg     [COUNT_W-1:0] count_next;

  // per-slot compare
  reg     [  KEY_W-1:0] distance    [0:DEPTH-1];
  reg     [    DEPTH:0] stays_ahead;
  wire                  pop_taken;
  integer               i;
  integer               j;

  assign pop_taken = pop & valid_reg[0];

  // An entry stays ahead of the new key unless the new key is strictly
  // earlier, so equal keys keep their arrival order.
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      distance[i]    = key_reg[i] - insert_key;
      stays_ahead[i] = valid_reg[i] & ((distance[i] == {KEY_W{1'b0}}) | distance[i][KEY_W-1]);
    end
    stays_ahead[DEPTH] = 1'b0;

    // Slot update. The modulo indices only keep the end slots in range, the
    // wrapped neighbour is never selected.
    for (i = 0; i < DEPTH; i = i + 1) begin
      key_next[i]  = key_reg[i];
      data_next[i] = data_reg[i];

      if (insert_valid) begin
        if (pop_taken) begin
          if (stays_ahead[i+1]) begin
            key_next[i]  = key_reg[(i+1)%DEPTH];
            data_next[i] = data_reg[(i+1)%DEPTH];
          end else if ((i == 0) || stays_ahead[i]) begin
            key_next[i]  = insert_key;
            data_next[i] = insert_data;
          end
        end else if (!stays_ahead[i]) begin
          if ((i == 0) || stays_ahead[(i+DEPTH-1)%DEPTH]) begin
            key_next[i]  = insert_key;
            data_next[i] = insert_data;
          end else begin
            key_next[i]  = key_reg[(i+DEPTH-1)%DEPTH];
            data_next[i] = data_reg[(i+DEPTH-1)%DEPTH];
          end
        end
      end else if (pop_taken && (i < DEPTH - 1)) begin
        key_next[i]  = key_reg[(i+1)%DEPTH];
        data_next[i] = data_reg[(i+1)%DEPTH];
      end
    end
  end

  // occupancy
  always @* begin
    valid_next = valid_reg;
    count_next = count_reg;

    if (clear) begin
      valid_next = {DEPTH{1'b0}};
      count_next = {COUNT_W{1'b0}};
    end else if (insert_valid && !pop_taken) begin
      valid_next = {valid_reg[DEPTH-2:0], 1'b1};
      count_next = count_reg + 1'b1;
    end else if (!insert_valid && pop_taken) begin
      valid_next = {1'b0, valid_reg[DEPTH-1:1]};
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < DEPTH; j = j + 1) begin
      key_reg[j]  <= key_next[j];
      data_reg[j] <= data_next[j];
    end
  end

  assign head_key  = key_reg[0];
  assign head_data = data_reg[0];
  assign count     = count_reg;
  assign empty     = ~valid_reg[0];
  assign full      = valid_reg[DEPTH-1];

endmodule
