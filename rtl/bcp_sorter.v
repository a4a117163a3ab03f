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
  localparam SLOT_W = $clog2(DEPTH);
  localparam ENTRY_W = KEY_W + DATA_W;

  // order and occupancy
  reg     [       SLOT_W-1:0] rank_reg         [0:DEPTH-1];
  reg     [       SLOT_W-1:0] rank_next        [0:DEPTH-1];
  reg     [       SLOT_W-1:0] rank_stay        [0:DEPTH-1];
  reg     [       SLOT_W-1:0] rank_pop         [0:DEPTH-1];
  reg     [        DEPTH-1:0] valid_reg;
  reg     [        DEPTH-1:0] valid_next;
  reg     [      COUNT_W-1:0] count_reg;
  reg     [      COUNT_W-1:0] count_next;
  reg     [      COUNT_W-1:0] count_stay;
  reg     [      COUNT_W-1:0] count_pop;

  // the entry written in the previous cycle
  reg     [        DEPTH-1:0] fresh_reg;
  reg     [        KEY_W-1:0] last_key_reg;
  reg     [       DATA_W-1:0] last_data_reg;

  // entry storage
  wire                        write;
  reg     [       SLOT_W-1:0] insert_slot;
  wire    [        DEPTH-1:0] insert_select;
  wire                        read;
  wire    [      ENTRY_W-1:0] stored_head;
  wire    [DEPTH*ENTRY_W-1:0] rows;

  // head and compare
  reg     [        DEPTH-1:0] head_select;
  reg     [       SLOT_W-1:0] head_slot;
  wire                        head_fresh;
  wire                        pop_taken;
  wire    [        DEPTH-1:0] popped;
  reg     [        KEY_W-1:0] stored_key       [0:DEPTH-1];
  reg     [        KEY_W-1:0] distance         [0:DEPTH-1];
  wire    [        KEY_W-1:0] last_distance;
  wire                        last_stays_ahead;
  reg     [        DEPTH-1:0] stays_ahead;
  wire                        head_stays_ahead;
  reg     [       SLOT_W-1:0] insert_rank;
  wire    [       SLOT_W-1:0] insert_rank_pop;
  integer                     i;
  integer                     j;
  integer                     k;
  integer                     m;
  integer                     n;

  // head slot
  always @* begin
    head_slot = {SLOT_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      head_select[i] = valid_reg[i] & (rank_reg[i] == {SLOT_W{1'b0}});
      if (head_select[i]) head_slot = head_slot | i[SLOT_W-1:0];
    end
  end

  // A head inserted in the previous cycle is still settling in its row, so
  // it is taken from the copy of that insert instead. The register file
  // reads zero without rd_en, so the two sources are simply ORed.
  assign head_fresh       = |(head_select & fresh_reg);
  assign read             = |(head_select & ~fresh_reg);
  assign head_key         = stored_head[ENTRY_W-1:DATA_W] | (last_key_reg & {KEY_W{head_fresh}});
  assign head_data        = stored_head[DATA_W-1:0] | (last_data_reg & {DATA_W{head_fresh}});

  assign pop_taken        = pop & ~empty;
  assign popped           = pop_taken ? head_select : {DEPTH{1'b0}};

  // An entry stays ahead of the new key unless the new key is strictly
  // earlier, so equal keys keep their arrival order. The fresh slot compares
  // against the copy of the last insert, not its row. Taking the sign of
  // stored - new - 1 folds the equality test into the subtraction. It is wrong
  // only for keys exactly half the key range apart, which the users' span
  // limits rule out.
  assign last_distance    = last_key_reg + ~insert_key;
  assign last_stays_ahead = last_distance[KEY_W-1];

  always @* begin
    insert_rank = {SLOT_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      stored_key[k] = rows[k*ENTRY_W+DATA_W+:KEY_W];
      distance[k] = stored_key[k] + ~insert_key;
      stays_ahead[k] = valid_reg[k] & (fresh_reg[k] ? last_stays_ahead : distance[k][KEY_W-1]);
      insert_rank = insert_rank + {{(SLOT_W - 1) {1'b0}}, stays_ahead[k]};
    end
  end

  // a popped head no longer counts ahead of the new entry
  assign head_stays_ahead = |(head_select & stays_ahead);
  assign insert_rank_pop  = insert_rank - {{(SLOT_W - 1) {1'b0}}, head_stays_ahead};

  // A full sorter only takes an insert together with a pop, so the new entry
  // reuses the head's slot. Otherwise it goes to the lowest free slot.
  always @* begin
    insert_slot = head_slot;
    for (j = DEPTH - 1; j >= 0; j = j - 1) begin
      if (!valid_reg[j]) insert_slot = j[SLOT_W-1:0];
    end
  end

  assign write = insert_valid & ~clear;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_select
      localparam [SLOT_W-1:0] SLOT = slot;

      assign insert_select[slot] = write & (insert_slot == SLOT);
    end
  endgenerate

  // Ranks and count are worked out for both outcomes of the pop, which then
  // selects at the flops, because the pop carries the ready of the next unit
  // and arrives late in the cycle.
  always @* begin
    for (m = 0; m < DEPTH; m = m + 1) begin
      if (insert_select[m]) begin
        rank_stay[m] = insert_rank;
        rank_pop[m]  = insert_rank_pop;
      end else if (insert_valid && !stays_ahead[m]) begin
        rank_stay[m] = rank_reg[m] + 1'b1;
        rank_pop[m]  = rank_reg[m];
      end else begin
        rank_stay[m] = rank_reg[m];
        rank_pop[m]  = rank_reg[m] - 1'b1;
      end
      rank_next[m] = pop_taken ? rank_pop[m] : rank_stay[m];
    end
  end

  // occupancy
  always @* begin
    count_stay = count_reg + {{(COUNT_W - 1) {1'b0}}, insert_valid};
    count_pop  = count_reg - {{(COUNT_W - 1) {1'b0}}, ~insert_valid};
    valid_next = (valid_reg & ~popped) | insert_select;
    count_next = pop_taken ? count_pop : count_stay;
    if (clear) begin
      valid_next = {DEPTH{1'b0}};
      count_next = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      fresh_reg <= {DEPTH{1'b0}};
      for (n = 0; n < DEPTH; n = n + 1) rank_reg[n] <= {SLOT_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      count_reg <= count_next;
      fresh_reg <= insert_select;
      for (n = 0; n < DEPTH; n = n + 1) rank_reg[n] <= rank_next[n];
    end
  end

  // Loaded every cycle to avoid a hold mux. The same flops sit in the
  // register file, so a flat netlist keeps one copy.
  always @(posedge clk) begin
    last_key_reg  <= insert_key;
    last_data_reg <= insert_data;
  end

  bcp_latch_rf #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) entries (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(insert_slot),
      .wr_data({insert_key, insert_data}),
      .rd_en  (read),
      .rd_addr(head_slot),
      .rd_data(stored_head),
      .rows   (rows)
  );

  assign count = count_reg;
  assign empty = ~|valid_reg;
  assign full  = &valid_reg;

endmodule
