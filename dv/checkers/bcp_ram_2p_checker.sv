module bcp_ram_2p_checker #(
    parameter int DEPTH = 128
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // The wrapper has no reset, so the first edge, at which the callers' own
  // synchronous reset is only being applied, is not checked.
  bit started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  write_address_in_range :
  assert property (@(posedge clk) disable iff (!started) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("write address %0d beyond depth %0d", wr_addr, DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) disable iff (!started) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("read address %0d beyond depth %0d", rd_addr, DEPTH);

  // the read data would be undefined
  no_read_of_written_address :
  assert property (@(posedge clk) disable iff (!started) rd_en && wr_en |-> rd_addr != wr_addr)
  else $error("read and write of address %0d in the same cycle", rd_addr);

endmodule

bind bcp_ram_2p bcp_ram_2p_checker #(
    .DEPTH(DEPTH)
) checks (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
