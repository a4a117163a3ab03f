module bcp_latch_rf_checker #(
    parameter int DEPTH = 8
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

  // addresses
  write_address_known :
  assert property (@(posedge clk) disable iff (!started) wr_en |-> !$isunknown(wr_addr))
  else $error("write with unknown address");

  write_address_in_range :
  assert property (@(posedge clk) disable iff (!started) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("write address %0d beyond depth %0d", wr_addr, DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) disable iff (!started) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("read address %0d beyond depth %0d", rd_addr, DEPTH);

  // a row is still open in the cycle after its write
  no_read_while_settling :
  assert property (@(posedge clk) disable iff (!started) wr_en |=> !(rd_en && (rd_addr == $past(
      wr_addr
  ))))
  else $error("row %0d read in the cycle after its write", $past(wr_addr));

endmodule

bind bcp_latch_rf bcp_latch_rf_checker #(
    .DEPTH(DEPTH)
) checks (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
