module bcp_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32
) (
    input                        clk,
    input                        rst_n,
    input                        clear,
    input                        s_valid,
    output                       s_ready,
    input  [          WIDTH-1:0] s_data,
    output                       m_valid,
    input                        m_ready,
    output [          WIDTH-1:0] m_data,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg  [    WIDTH-1:0] storage_reg        [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] write_pointer_next;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_next;
  reg  [  COUNT_W-1:0] count_reg;
  reg  [  COUNT_W-1:0] count_next;
  wire                 push;
  wire                 pull;

  assign s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign push    = s_valid & s_ready;
  assign pull    = m_valid & m_ready;

  // pointers wrap naturally because DEPTH is a power of two
  always @* begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    count_next         = count_reg;

    if (clear) begin
      write_pointer_next = {POINTER_W{1'b0}};
      read_pointer_next  = {POINTER_W{1'b0}};
      count_next         = {COUNT_W{1'b0}};
    end else begin
      if (push) write_pointer_next = write_pointer_reg + 1'b1;
      if (pull) read_pointer_next = read_pointer_reg + 1'b1;
      if (push && !pull) count_next = count_reg + 1'b1;
      if (!push && pull) count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      count_reg         <= count_next;
    end
  end

  always @(posedge clk) begin
    if (push) storage_reg[write_pointer_reg] <= s_data;
  end

  assign m_data = storage_reg[read_pointer_reg];
  assign count  = count_reg;

endmodule
