`include "bcp_defs.vh"

module bcp_stall_monitor (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   coinc_valid,
    input logic [`BCP_WORD_W-1:0] coinc_token,
    input logic                   coinc_ready,
    input logic                   lor_ready
);

  logic event_held;

  assign event_held = coinc_valid && !coinc_token[`BCP_WORD_IS_EVENT_N] && !coinc_ready && !lor_ready;

  always @(posedge clk) begin
    if (rst_n && event_held)
      bcp_monitor_pkg::coinc_stall_cycles <= bcp_monitor_pkg::coinc_stall_cycles + 1;
  end

endmodule

bind bcp_top bcp_stall_monitor coinc_stall_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .coinc_valid(coinc.m_valid),
    .coinc_token(coinc.m_token),
    .coinc_ready(coinc.m_ready),
    .lor_ready  (lor.s_ready)
);
