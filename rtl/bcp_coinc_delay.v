`include "bcp_defs.vh"
`include "bcp_build.vh"

module bcp_coinc_delay #(
    parameter DEPTH = 128,
    parameter WIDTH = `BCP_SINGLE_W,
    parameter KEY_W = WIDTH
) (
    input              clk,
    input              rst_n,
    input              clear,
    input              push,
    input  [WIDTH-1:0] push_data,
    output             full,
    output             empty,
    output             head_valid,
    output [WIDTH-1:0] head_data,
    output             next_valid,
    output [KEY_W-1:0] next_key,
    input  [      1:0] pop
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam POINTER_W = ADDR_W + 1;
  localparam BANK_DEPTH = DEPTH / 2;
  // two pops a cycle with four reads in flight
  localparam QUEUE = 6;
  localparam COUNT_W = 3;
  localparam [POINTER_W-1:0] DEPTH_COUNT = DEPTH;
  localparam [COUNT_W-1:0] QUEUE_COUNT = QUEUE;
  localparam [QUEUE-1:0] FIRST_SLOT = 1;

  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [POINTER_W-1:0] total_reg;
  reg  [          1:0] issued_reg;
  reg                  issued_bank_reg;
  reg  [          1:0] returning_reg;
  reg                  returning_bank_reg;
  reg  [  COUNT_W-1:0] queue_count_reg;
  reg  [    QUEUE-1:0] head_slot_reg;
  reg  [    QUEUE-1:0] next_slot_reg;
  reg  [    QUEUE-1:0] tail_slot_reg;
  reg  [    WIDTH-1:0] queue_data_reg     [0:QUEUE-1];
  wire [POINTER_W-1:0] stored;
  wire [  COUNT_W-1:0] committed;
  wire [  COUNT_W-1:0] room;
  reg  [          1:0] read_count;
  wire [          1:0] bank_read;
  wire [   ADDR_W-2:0] bank_address       [      0:1];
  wire [    WIDTH-1:0] bank_data          [      0:1];
  wire [    WIDTH-1:0] returning_first;
  wire [    WIDTH-1:0] returning_second;
  wire [  COUNT_W-1:0] count_after        [      0:2];
  wire [POINTER_W-1:0] total_after        [      0:2];
  reg  [    WIDTH-1:0] head_word;
  reg  [    KEY_W-1:0] next_word;

  // Entries leave the RAM when their read is issued, and total counts every
  // entry until it is popped, so a write never lands on an unread address.
  assign stored = write_pointer_reg - read_pointer_reg;
  assign full = (total_reg == DEPTH_COUNT);
  assign empty = (total_reg == {POINTER_W{1'b0}});

  // Reads are issued on registered state only, so the pop, which comes late
  // from the window decision, never reaches the macro enables.
  assign committed = queue_count_reg + {1'b0, issued_reg} + {1'b0, returning_reg};
  assign room = QUEUE_COUNT - committed;

  always @* begin
    read_count = 2'd2;
    if (room < 3'd2) read_count = room[1:0];
    if (stored == {POINTER_W{1'b0}}) read_count = 2'd0;
    else if ((stored == {{(POINTER_W - 1) {1'b0}}, 1'b1}) && read_count[1]) read_count = 2'd1;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      total_reg         <= {POINTER_W{1'b0}};
      issued_reg        <= 2'd0;
      returning_reg     <= 2'd0;
    end else begin
      if (push) write_pointer_reg <= write_pointer_reg + 1'b1;
      read_pointer_reg <= read_pointer_reg + {{(POINTER_W - 2) {1'b0}}, read_count};
      total_reg <= pop[1] ? total_after[2] : pop[0] ? total_after[1] : total_after[0];
      issued_reg <= read_count;
      returning_reg <= issued_reg;
    end
  end

  always @(posedge clk) begin
    issued_bank_reg    <= read_pointer_reg[0];
    returning_bank_reg <= issued_bank_reg;
  end

  // even and odd entries in two banks, so two reads can leave in one cycle
  assign bank_read[0] = (read_count == 2'd2) || ((read_count == 2'd1) && !read_pointer_reg[0]);
  assign bank_read[1] = (read_count == 2'd2) || ((read_count == 2'd1) && read_pointer_reg[0]);
  assign bank_address[0] = read_pointer_reg[ADDR_W-1:1] + {{(ADDR_W - 2) {1'b0}}, read_pointer_reg[0]};
  assign bank_address[1] = read_pointer_reg[ADDR_W-1:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      bcp_ram_2p #(
          .DEPTH    (BANK_DEPTH),
          .WIDTH    (WIDTH),
          .USE_MACRO(`BCP_MACRO_DEFAULT)
      ) storage (
          .clk    (clk),
          .wr_en  (push && (write_pointer_reg[0] == bank)),
          .wr_addr(write_pointer_reg[ADDR_W-1:1]),
          .wr_data(push_data),
          .rd_en  (bank_read[bank]),
          .rd_addr(bank_address[bank]),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  assign returning_first = bank_data[returning_bank_reg];
  assign returning_second = bank_data[!returning_bank_reg];

  // Prefetch queue, a ring of slots named by one-hot registers. Returning
  // reads are written at the tail, which moves on registered state only, and
  // the late pop moves just the head, next and count registers instead of
  // every data bit of the queue.
  always @* begin : head_read
    integer index;
    head_word = {WIDTH{1'b0}};
    next_word = {KEY_W{1'b0}};
    for (index = 0; index < QUEUE; index = index + 1) begin
      head_word = head_word | ({WIDTH{head_slot_reg[index]}} & queue_data_reg[index]);
      next_word = next_word | ({KEY_W{next_slot_reg[index]}} & queue_data_reg[index][WIDTH-1-:KEY_W]);
    end
  end

  assign head_valid = (queue_count_reg != {COUNT_W{1'b0}});
  assign head_data = head_word;
  assign next_valid = (queue_count_reg > 3'd1);
  assign next_key = next_word;

  genvar popped;
  generate
    for (popped = 0; popped < 3; popped = popped + 1) begin : g_count
      localparam [COUNT_W-1:0] POPPED = popped;
      localparam [POINTER_W-1:0] POPPED_TOTAL = popped;

      assign count_after[popped] = queue_count_reg - POPPED + {1'b0, returning_reg};
      assign total_after[popped] = total_reg + {{(POINTER_W - 1) {1'b0}}, push} - POPPED_TOTAL;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_count_reg <= {COUNT_W{1'b0}};
      head_slot_reg   <= FIRST_SLOT;
      next_slot_reg   <= {FIRST_SLOT[QUEUE-2:0], 1'b0};
      tail_slot_reg   <= FIRST_SLOT;
    end else begin
      queue_count_reg <= pop[1] ? count_after[2] : pop[0] ? count_after[1] : count_after[0];
      if (pop[1]) begin
        head_slot_reg <= {head_slot_reg[QUEUE-3:0], head_slot_reg[QUEUE-1:QUEUE-2]};
        next_slot_reg <= {next_slot_reg[QUEUE-3:0], next_slot_reg[QUEUE-1:QUEUE-2]};
      end else if (pop[0]) begin
        head_slot_reg <= {head_slot_reg[QUEUE-2:0], head_slot_reg[QUEUE-1]};
        next_slot_reg <= {next_slot_reg[QUEUE-2:0], next_slot_reg[QUEUE-1]};
      end
      if (returning_reg[1]) tail_slot_reg <= {tail_slot_reg[QUEUE-3:0], tail_slot_reg[QUEUE-1:QUEUE-2]};
      else if (returning_reg[0]) tail_slot_reg <= {tail_slot_reg[QUEUE-2:0], tail_slot_reg[QUEUE-1]};
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin : g_queue
      localparam BEHIND = (slot + QUEUE - 1) % QUEUE;

      always @(posedge clk) begin
        if ((returning_reg != 2'd0) && tail_slot_reg[slot]) queue_data_reg[slot] <= returning_first;
        else if (returning_reg[1] && tail_slot_reg[BEHIND]) queue_data_reg[slot] <= returning_second;
      end
    end
  endgenerate

endmodule
