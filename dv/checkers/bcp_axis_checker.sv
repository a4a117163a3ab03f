module bcp_axis_checker #(
    parameter int LANES = 24
) (
    input logic                clk,
    input logic                rst_n,
    input logic [LANES*64-1:0] tdata,
    input logic [ LANES*8-1:0] tuser,
    input logic [   LANES-1:0] tvalid,
    input logic [   LANES-1:0] tready
);

  // block side
  tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> tready == '0);

  // link side: a word once offered stays until taken
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    tvalid_held :
    assume property (@(posedge clk) disable iff (!rst_n) tvalid[i] && !tready[i] |=> tvalid[i]);

    word_stable :
    assume property (@(posedge clk) disable iff (!rst_n) tvalid[i] && !tready[i] |=> $stable(
        {tuser[8*i+:8], tdata[64*i+:64]}
    ));
  end

endmodule
