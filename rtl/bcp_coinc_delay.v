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
  localparam PREFETCH = 4;
  localparam PREFETCH_COUNT_W = $clog2(PREFETCH + 1);
  localparam [POINTER_W-1:0] DEPTH_COUNT = DEPTH;
  localparam [PREFETCH_COUNT_W-1:0] PREFETCH_LIMIT = PREFETCH;

  reg  [       POINTER_W-1:0] write_pointer_reg;
  reg  [       POINTER_W-1:0] read_pointer_reg;
  reg  [       POINTER_W-1:0] total_reg;
  reg                         issued_reg;
  reg                         returning_reg;
  wire [       POINTER_W-1:0] stored;
  wire [PREFETCH_COUNT_W-1:0] queue_count;
  wire [PREFETCH_COUNT_W-1:0] committed;
  wire                        read_issue;
  wire [           WIDTH-1:0] read_data;
  // the credit check keeps room for every returning read
  (* maybe_unused *)
  wire                        unused_queue_ready;

  // Entries leave the RAM when their read is issued, and total counts every
  // entry until it is popped, so a write never lands on an unread address.
  assign stored = write_pointer_reg - read_pointer_reg;
  assign committed  = queue_count + {{(PREFETCH_COUNT_W - 1) {1'b0}}, issued_reg}
                    + {{(PREFETCH_COUNT_W - 1) {1'b0}}, returning_reg};
  assign read_issue = (stored != {POINTER_W{1'b0}}) && (committed < PREFETCH_LIMIT);
  assign full = (total_reg == DEPTH_COUNT);
  assign empty = (total_reg == {POINTER_W{1'b0}});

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

  // prefetch queue in front of the RAM
  bcp_fifo #(
      .DEPTH(PREFETCH),
      .WIDTH(WIDTH)
  ) prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(returning_reg),
      .s_ready(unused_queue_ready),
      .s_data (read_data),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_data),
      .count  (queue_count)
  );

endmodule
