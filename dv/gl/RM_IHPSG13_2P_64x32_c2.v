module RM_IHPSG13_2P_64x32_c2 (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [ 5:0] A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input         B_CLK,
    input         B_MEN,
    input         B_WEN,
    input         B_REN,
    input  [ 5:0] B_ADDR,
    input  [31:0] B_DIN,
    input         B_DLY,
    output [31:0] B_DOUT
);

  bcp_gl_sram_2p #(
      .ADDR_W(6),
      .WIDTH (32)
  ) array (
      .a_clk     (A_CLK),
      .a_men     (A_MEN),
      .a_wen     (A_WEN),
      .a_ren     (A_REN),
      .a_addr    (A_ADDR),
      .a_din     (A_DIN),
      .a_bit_mask({32{1'b1}}),
      .a_dout    (A_DOUT),
      .b_clk     (B_CLK),
      .b_men     (B_MEN),
      .b_wen     (B_WEN),
      .b_ren     (B_REN),
      .b_addr    (B_ADDR),
      .b_din     (B_DIN),
      .b_bit_mask({32{1'b1}}),
      .b_dout    (B_DOUT)
  );

endmodule
