`include "bcp_defs.vh"
`include "bcp_build.vh"

module bcp_coinc_delay #(
    parameter DEPTH = 128,
    parameter WIDTH = `BCP_SINGLE_W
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
    input              pop
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam POINTER_W = ADDR_W + 1;
  localparam [POINTER_W-1:0] DEPTH_COUNT = DEPTH;

  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [POINTER_W-1:0] total_reg;
  reg                  issued_reg;
  reg                  returning_reg;
  reg  [          1:0] queue_count_reg;
  reg  [    WIDTH-1:0] queue_data_reg    [0:1];
  wire [POINTER_W-1:0] stored;
  wire [          2:0] committed;
  wire                 read_issue;
  wire [    WIDTH-1:0] read_data;
  wire                 queue_pop;
  wire                 returning_pop;
  wire                 returning_keep;
  wire [          1:0] queue_kept;

  // Entries leave the RAM when their read is issued, and total counts every
  // entry until it is popped, so a write never lands on an unread address.
  assign stored = write_pointer_reg - read_pointer_reg;
  assign full = (total_reg == DEPTH_COUNT);
  assign empty = (total_reg == {POINTER_W{1'b0}});

  // Two queue entries cover the two reads in flight, so a read is issued
  // every cycle in which the head is popped.
  assign committed = {1'b0, queue_count_reg} + {2'b00, issued_reg} + {2'b00, returning_reg} -
      {2'b00, pop};
  assign read_issue = (stored != {POINTER_W{1'b0}}) && (committed < 3'd2);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      total_reg         <= {POINTER_W{1'b0}};
      issued_reg        <= 1'b0;
      returning_reg     <= 1'b0;
    end else begin
      if (push) write_pointer_reg <= write_pointer_reg + 1'b1;
      if (read_issue) read_pointer_reg <= read_pointer_reg + 1'b1;
      if (push && !pop) total_reg <= total_reg + 1'b1;
      if (!push && pop) total_reg <= total_reg - 1'b1;
      issued_reg    <= read_issue;
      returning_reg <= issued_reg;
    end
  end

  bcp_ram_2p #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(`BCP_MACRO_DEFAULT)
  ) storage (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_pointer_reg[ADDR_W-1:0]),
      .wr_data(push_data),
      .rd_en  (read_issue),
      .rd_addr(read_pointer_reg[ADDR_W-1:0]),
      .rd_data(read_data)
  );

  // prefetch queue, with the returning word usable as the head
  assign head_valid = (queue_count_reg != 2'd0) || returning_reg;
  assign head_data = (queue_count_reg != 2'd0) ? queue_data_reg[0] : read_data;
  assign queue_pop = pop && (queue_count_reg != 2'd0);
  assign returning_pop = pop && (queue_count_reg == 2'd0);
  assign returning_keep = returning_reg && !returning_pop;
  assign queue_kept = queue_count_reg - {1'b0, queue_pop};

  always @(posedge clk) begin
    if (!rst_n || clear) queue_count_reg <= 2'd0;
    else queue_count_reg <= queue_kept + {1'b0, returning_keep};
  end

  always @(posedge clk) begin
    if (queue_pop) queue_data_reg[0] <= queue_data_reg[1];
    if (returning_keep) queue_data_reg[queue_kept[0]] <= read_data;
  end

endmodule
