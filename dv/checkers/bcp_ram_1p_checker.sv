module bcp_ram_1p_checker #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // The wrapper has no reset, so the first edge, at which the callers' own
  // synchronous reset is only being applied, is not checked.
  bit started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  address_in_range :
  assert property (@(posedge clk) disable iff (!started) en |-> int'(addr) < DEPTH)
  else $error("address %0d beyond depth %0d", addr, DEPTH);

endmodule

bind bcp_ram_1p bcp_ram_1p_checker #(
    .DEPTH(DEPTH)
) checks (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
