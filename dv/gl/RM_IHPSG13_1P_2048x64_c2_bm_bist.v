module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [10:0] A_ADDR,
    input  [63:0] A_DIN,
    input         A_DLY,
    output [63:0] A_DOUT,
    input  [63:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [10:0] A_BIST_ADDR,
    input  [63:0] A_BIST_DIN,
    input  [63:0] A_BIST_BM
);

  bcp_gl_sram_1p #(
      .ADDR_W(11),
      .WIDTH (64)
  ) array (
      .clk     (A_CLK),
      .men     (A_MEN),
      .wen     (A_WEN),
      .ren     (A_REN),
      .addr    (A_ADDR),
      .din     (A_DIN),
      .bit_mask(A_BM),
      .dout    (A_DOUT)
  );

endmodule
