module bcp_clock_gate (
    input  clk,
    input  enable,
    input  test_enable,
    output gated_clk
);

  wire gate_open;

  assign gate_open = enable | test_enable;

`ifdef BCP_USE_MACROS
  sg13g2_lgcp_1 gate_cell (
      .CLK (clk),
      .GATE(gate_open),
      .GCLK(gated_clk)
  );
`else
  reg enable_latch;

  // transparent while clk is low, as in the library cell
  /* verilator lint_off LATCH */  // intended, models the latch of sg13g2_lgcp_1
  always @* begin
    if (!clk) enable_latch = gate_open;
  end
  /* verilator lint_on LATCH */

  assign gated_clk = clk & enable_latch;
`endif

endmodule
