module bcp_sync2 #(
    parameter WIDTH = 1
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] async_in,
    output [WIDTH-1:0] sync_out
);

  reg [WIDTH-1:0] capture_reg;
  reg [WIDTH-1:0] stable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_reg <= {WIDTH{1'b0}};
      stable_reg  <= {WIDTH{1'b0}};
    end else begin
      capture_reg <= async_in;
      stable_reg  <= capture_reg;
    end
  end

  assign sync_out = stable_reg;

endmodule
