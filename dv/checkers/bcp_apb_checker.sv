module bcp_apb_checker #(
    parameter logic [11:0] WINDOW_A  = 12'h03C,
    parameter logic [11:0] WINDOW_B  = 12'h058,
    parameter int          MAX_WAITS = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  logic access;
  logic window_read;
  int   waits;

  assign access = psel && penable;
  assign window_read = !pwrite && (paddr[11:2] == WINDOW_A[11:2] || paddr[11:2] == WINDOW_B[11:2]);

  always @(posedge clk) begin
    if (!rst_n || !access || pready) waits <= 0;
    else waits <= waits + 1;
  end

  // block side
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  waits_only_for_window_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> access && window_read);

  window_read_waits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) waits <= MAX_WAITS);

  // master side
  penable_in_transfer :
  assume property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  setup_then_access :
  assume property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  request_stable :
  assume property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      {pwrite, paddr, pwdata}
  ));

  access_ends :
  assume property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

endmodule
