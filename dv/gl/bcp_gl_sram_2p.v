module bcp_gl_sram_2p #(
    parameter ADDR_W = 8,
    parameter WIDTH  = 32
) (
    input                   a_clk,
    input                   a_men,
    input                   a_wen,
    input                   a_ren,
    input      [ADDR_W-1:0] a_addr,
    input      [ WIDTH-1:0] a_din,
    input      [ WIDTH-1:0] a_bit_mask,
    output reg [ WIDTH-1:0] a_dout,
    /* verilator lint_off UNUSEDSIGNAL */
    input                   b_clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input                   b_men,
    input                   b_wen,
    input                   b_ren,
    input      [ADDR_W-1:0] b_addr,
    input      [ WIDTH-1:0] b_din,
    input      [ WIDTH-1:0] b_bit_mask,
    output reg [ WIDTH-1:0] b_dout
);

  reg [WIDTH-1:0] memory[0:(1<<ADDR_W)-1];

  wire a_write;
  wire b_write;
  wire a_read;
  wire b_read;
  wire same_address;

  assign a_write      = a_men & a_wen;
  assign b_write      = b_men & b_wen;
  assign a_read       = a_men & a_ren & ~a_wen;
  assign b_read       = b_men & b_ren & ~b_wen;
  assign same_address = a_addr == b_addr;

  // Both ports run on A_CLK, because the RAM wrapper drives A_CLK and B_CLK
  // from one clock. A read of the word that the other port writes at the same
  // edge returns X, as the macro leaves it undefined.
  always @(posedge a_clk) begin
    if (a_write) memory[a_addr] <= (memory[a_addr] & ~a_bit_mask) | (a_din & a_bit_mask);
    if (b_write) memory[b_addr] <= (memory[b_addr] & ~b_bit_mask) | (b_din & b_bit_mask);
    if (a_read) a_dout <= (b_write && same_address) ? {WIDTH{1'bx}} : memory[a_addr];
    if (b_read) b_dout <= (a_write && same_address) ? {WIDTH{1'bx}} : memory[b_addr];
  end

endmodule
