module bcp_gl_sram_1p #(
    parameter ADDR_W = 11,
    parameter WIDTH  = 64
) (
    input                   clk,
    input                   men,
    input                   wen,
    input                   ren,
    input      [ADDR_W-1:0] addr,
    input      [ WIDTH-1:0] din,
    input      [ WIDTH-1:0] bit_mask,
    output reg [ WIDTH-1:0] dout
);

  reg [WIDTH-1:0] memory[0:(1<<ADDR_W)-1];

  // A write with REN also set returns the written word, as the macro does.
  always @(posedge clk) begin
    if (men && wen) begin
      memory[addr] <= (memory[addr] & ~bit_mask) | (din & bit_mask);
      if (ren) dout <= (memory[addr] & ~bit_mask) | (din & bit_mask);
    end else if (men && ren) begin
      dout <= memory[addr];
    end
  end

endmodule
