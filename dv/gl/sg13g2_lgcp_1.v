module sg13g2_lgcp_1 (
    input  CLK,
    input  GATE,
    output GCLK
);

  reg gate_latch;

  // enable latch, transparent while CLK is low
  /* verilator lint_off LATCH */
  always @* begin
    if (!CLK) gate_latch = GATE;
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK & gate_latch;

endmodule
