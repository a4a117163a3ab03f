`include "bcp_defs.vh"

module bcp_ingress_link #(
    parameter MODULE_ID = 0
) (
    input                                                   clk,
    input                                                   rst_n,
    input                                                   run_idle,
    input                                                   run_active,
    input                                                   module_en,
    input  [                            `BCP_TIMEOUT_W-1:0] link_timeout,
    input                                                   us_tick,
    input                                                   write,
    input                                                   insert,
    input  [                                           7:0] insert_ahead,
    input  [                                           2:0] insert_slot,
    input                                                   bound_write,
    input                                                   bound_seed,
    input  [                               `BCP_TIME_W-1:0] bound_value,
    input                                                   kept,
    input                                                   hold,
    input                                                   pick,
    input  [`BCP_SORT_TIME_W+`BCP_XTAL_W+`BCP_ENERGY_W-1:0] write_entry,
    output [                               `BCP_TIME_W-1:0] bound,
    output                                                  bound_valid,
    output                                                  timed_out,
    output [                                           7:0] valid,
    output [                        8*`BCP_SORT_TIME_W-1:0] keys,
    output [                               `BCP_TIME_W-1:0] head_time,
    output                                                  head_ahead,
    output                                                  empty,
    output                                                  full,
    output                                                  m_valid,
    output [                       `BCP_MERGE_SINGLE_W-1:0] m_single,
    input                                                   m_ready,
    output [                         `BCP_MERGE_TIME_W-1:0] m_bound,
    output                                                  m_bound_valid,
    output                                                  m_closed,
    output                                                  timeout
);

  localparam TIME_W = `BCP_TIME_W;
  localparam MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam KEY_W = `BCP_SORT_TIME_W;
  localparam DATA_W = `BCP_XTAL_W + `BCP_ENERGY_W;
  localparam ENTRY_W = KEY_W + DATA_W;
  localparam DEPTH = 8;
  localparam SLOT_W = 3;
  localparam TIMER_W = `BCP_TIMEOUT_W;
  localparam MOD_W = `BCP_MOD_W;
  localparam UPPER_W = TIME_W - KEY_W;
  localparam [MOD_W-1:0] MODULE_NUMBER = MODULE_ID[MOD_W-1:0];

  // order and occupancy
  reg     [       SLOT_W-1:0] rank_reg         [0:DEPTH-1];
  reg     [       SLOT_W-1:0] rank_next        [0:DEPTH-1];
  reg     [       SLOT_W-1:0] rank_stay        [0:DEPTH-1];
  reg     [       SLOT_W-1:0] rank_pop         [0:DEPTH-1];
  reg     [        DEPTH-1:0] valid_reg;
  reg     [        DEPTH-1:0] valid_next;

  // entry storage
  reg     [       SLOT_W-1:0] free_slot;
  reg     [        DEPTH-1:0] insert_select;
  wire                        row_write;
  wire    [DEPTH*ENTRY_W-1:0] rows;

  // head
  reg     [        DEPTH-1:0] head_select;
  reg     [        DEPTH-1:0] head_select_next;
  reg     [       DATA_W-1:0] head_data;
  reg     [        KEY_W-1:0] head_key_next;
  reg     [        KEY_W-1:0] head_key_reg;
  wire                        head_inserted;
  wire                        pop_taken;
  wire    [        DEPTH-1:0] popped;
  wire    [        DEPTH-1:0] stays_ahead;
  reg     [       SLOT_W-1:0] insert_rank;
  wire    [       SLOT_W-1:0] insert_rank_pop;
  wire                        head_stays_ahead;

  // head against B
  wire    [          KEY_W:0] head_difference;
  wire    [        KEY_W-1:0] head_offset;
  wire                        head_below;
  wire                        head_due;
  wire    [      UPPER_W-1:0] head_upper;

  // lane state
  wire                        lane_open;
  wire                        lane_closed;
  reg     [       TIME_W-1:0] bound_reg;
  reg     [       TIME_W-1:0] bound_next;
  reg                         bound_valid_reg;
  reg                         bound_valid_next;
  reg     [      TIMER_W-1:0] timer_reg;
  reg     [      TIMER_W-1:0] timer_next;
  reg                         timed_out_reg;
  reg                         timed_out_next;
  reg                         tick_reg;
  reg                         tick_next;
  reg                         timeout_hit;
  reg                         timeout_reg;
  reg                         closed_reg;
  integer                     i;
  integer                     j;
  integer                     k;
  integer                     m;
  integer                     n;
  integer                     h;

  // Head slot and rank-0 read of the data. A row is written in the cycle of
  // its commit, while it is not yet valid, so every valid row has settled.
  always @* begin
    head_data = {DATA_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      head_select[i] = valid_reg[i] & (rank_reg[i] == {SLOT_W{1'b0}});
      if (head_select[i]) head_data = head_data | rows[i*ENTRY_W+:DATA_W];
    end
  end

  // Every stored time lies within 131,071 LSB of B, so the 18-bit difference
  // to B is exact as a signed number. The upper bits of the entry are those
  // of B moved by the borrow or carry.
  assign head_difference = {1'b0, head_key_reg} - {1'b0, bound_reg[KEY_W-1:0]};
  assign head_offset = head_difference[KEY_W-1:0];
  assign head_below = head_difference[KEY_W];
  assign head_due = ~empty & (~|head_offset | head_offset[KEY_W-1]);
  assign head_ahead = ~empty & ~head_due;
  assign head_upper = bound_reg[TIME_W-1:KEY_W] +
      {{(UPPER_W - 1) {head_offset[KEY_W-1] & ~head_below}}, head_offset[KEY_W-1] ^ head_below};
  assign head_time = {head_upper, head_key_reg};

  assign pop_taken = m_valid & m_ready;
  assign popped = pop_taken ? head_select : {DEPTH{1'b0}};

  // The stage compared the new key with the entries in the cycle before, so
  // only the entries still valid count ahead of it.
  assign stays_ahead = insert_ahead & valid_reg;

  always @* begin
    insert_rank = {SLOT_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      insert_rank = insert_rank + {{(SLOT_W - 1) {1'b0}}, stays_ahead[k]};
    end
  end

  assign head_stays_ahead = |(head_select & stays_ahead);
  assign insert_rank_pop  = insert_rank - {{(SLOT_W - 1) {1'b0}}, head_stays_ahead};

  // The row is opened in the cycle the stage decides to store, into the
  // lowest free slot, and the entry becomes valid a cycle later. The stage
  // never stores into a full sorter, and a slot free then is still free.
  always @* begin
    free_slot = {SLOT_W{1'b0}};
    for (j = DEPTH - 1; j >= 0; j = j - 1) begin
      if (!valid_reg[j]) free_slot = j[SLOT_W-1:0];
    end
    for (j = 0; j < DEPTH; j = j + 1) begin
      insert_select[j] = insert & ~run_idle & (insert_slot == j[SLOT_W-1:0]);
    end
  end

  assign row_write = write & ~run_idle;

  // The pop carries the merge's ready and arrives late, so both outcomes are
  // worked out and it selects at the flops.
  always @* begin
    for (m = 0; m < DEPTH; m = m + 1) begin
      if (insert_select[m]) begin
        rank_stay[m] = insert_rank;
        rank_pop[m]  = insert_rank_pop;
      end else if (insert && !stays_ahead[m]) begin
        rank_stay[m] = rank_reg[m] + 1'b1;
        rank_pop[m]  = rank_reg[m];
      end else begin
        rank_stay[m] = rank_reg[m];
        rank_pop[m]  = rank_reg[m] - 1'b1;
      end
      rank_next[m] = pop_taken ? rank_pop[m] : rank_stay[m];
    end
  end

  always @* begin
    valid_next = (valid_reg & ~popped) | insert_select;
    if (run_idle) valid_next = {DEPTH{1'b0}};
  end

  // The earliest key is read for the next cycle and registered, so that the
  // head time and the merge output start from a flop and not from a row latch
  // that may still be open. The row written in this cycle is still settling,
  // so a new entry that becomes the head gives its key from the write entry.
  always @* begin
    head_key_next = {KEY_W{1'b0}};
    for (h = 0; h < DEPTH; h = h + 1) begin
      head_select_next[h] = valid_next[h] & (rank_next[h] == {SLOT_W{1'b0}});
      if (head_select_next[h] && !insert_select[h]) begin
        head_key_next = head_key_next | rows[h*ENTRY_W+DATA_W+:KEY_W];
      end
    end
    if (head_inserted) head_key_next = write_entry[ENTRY_W-1:DATA_W];
  end

  assign head_inserted = |(head_select_next & insert_select);

  always @(posedge clk) begin
    head_key_reg <= head_key_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      for (n = 0; n < DEPTH; n = n + 1) rank_reg[n] <= {SLOT_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      for (n = 0; n < DEPTH; n = n + 1) rank_reg[n] <= rank_next[n];
    end
  end

  bcp_ingress_rows #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) entries (
      .clk    (clk),
      .wr_en  (row_write),
      .wr_addr(free_slot),
      .wr_data(write_entry),
      .rows   (rows)
  );

  // lane state
  assign lane_open   = run_active & module_en & ~timed_out_reg;
  assign lane_closed = ~run_idle & ~lane_open;

  // A closed lane raises B to its earliest entry, so its entries leave in
  // order. The stage writes B only for an open lane.
  always @* begin
    bound_next       = bound_reg;
    bound_valid_next = bound_valid_reg;

    if (run_idle) begin
      bound_valid_next = 1'b0;
    end else if (lane_closed) begin
      if (head_ahead) bound_next = head_time;
    end else if (bound_write) begin
      bound_next = bound_value;
      if (bound_seed) bound_valid_next = 1'b1;
    end
  end

  // A tick in the cycle a word is picked is carried to the next cycle, where
  // the word's outcome is applied. It is dropped if the word is kept or must
  // wait, and counts if the word is discarded.
  always @* begin
    timer_next     = timer_reg;
    timed_out_next = timed_out_reg;
    tick_next      = 1'b0;
    timeout_hit    = 1'b0;

    if (run_idle) begin
      timer_next     = {TIMER_W{1'b0}};
      timed_out_next = 1'b0;
    end else if (lane_open) begin
      if (kept) begin
        timer_next = {TIMER_W{1'b0}};
      end else if (pick & ~hold) begin
        tick_next = us_tick;
      end else if (~hold & (us_tick | tick_reg)) begin
        timer_next = timer_reg + 1'b1;
        if ((link_timeout != {TIMER_W{1'b0}}) && (timer_next == link_timeout)) begin
          timed_out_next = 1'b1;
          timeout_hit    = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_valid_reg <= 1'b0;
      timer_reg       <= {TIMER_W{1'b0}};
      timed_out_reg   <= 1'b0;
      timeout_reg     <= 1'b0;
      tick_reg        <= 1'b0;
      closed_reg      <= 1'b0;
    end else begin
      bound_valid_reg <= bound_valid_next;
      timer_reg       <= timer_next;
      timed_out_reg   <= timed_out_next;
      timeout_reg     <= timeout_hit;
      tick_reg        <= tick_next;
      closed_reg      <= lane_closed;
    end
  end

  always @(posedge clk) begin
    bound_reg <= bound_next;
  end

  // stage view
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_key
      assign keys[slot*KEY_W+:KEY_W] = rows[slot*ENTRY_W+DATA_W+:KEY_W];
    end
  endgenerate

  assign bound         = bound_reg;
  assign bound_valid   = bound_valid_reg;
  assign timed_out     = timed_out_reg;
  assign valid         = valid_reg;
  assign empty         = ~|valid_reg;
  assign full          = &valid_reg;

  // The merge sees the earliest entry once it is due and B otherwise. The
  // bound is meaningless beside a head, because the node compares the head.
  // A lane reports closed from the cycle after it closes, from a flop, so
  // that the run state reaches these outputs through one gate only.
  assign m_valid       = head_due & ~run_idle;
  assign m_single      = {head_time[MERGE_TIME_W-1:0], MODULE_NUMBER, head_data};
  assign m_bound       = bound_reg[MERGE_TIME_W-1:0];
  assign m_bound_valid = bound_valid_reg & ~run_idle;
  assign m_closed      = closed_reg & empty & ~run_idle;
  assign timeout       = timeout_reg;

endmodule
