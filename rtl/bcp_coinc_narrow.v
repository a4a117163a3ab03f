`include "bcp_defs.vh"

module bcp_coinc_narrow #(
    parameter DEPTH   = 16,
    parameter INDEX_W = 4,
    parameter NEAR_W  = 16
) (
    input                             clk,
    input                             write,
    input      [         INDEX_W-1:0] write_row,
    input      [          NEAR_W-1:0] write_time,
    input      [      `BCP_MOD_W-1:0] write_module,
    input                             write_opener,
    input                             write_repeat,
    input                             write_far,
    output     [    DEPTH*NEAR_W-1:0] times,
    output     [DEPTH*`BCP_MOD_W-1:0] modules,
    output reg [           DEPTH-1:0] openers,
    output reg [           DEPTH-1:0] repeats,
    output reg [           DEPTH-1:0] fars
);

  localparam MOD_W = `BCP_MOD_W;

  reg [NEAR_W-1:0] time_reg  [0:DEPTH-1];
  reg [ MOD_W-1:0] module_reg[0:DEPTH-1];

  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      localparam [INDEX_W-1:0] ROW = row;

      always @(posedge clk) begin
        if (write && (write_row == ROW)) begin
          time_reg[row]   <= write_time;
          module_reg[row] <= write_module;
          openers[row]    <= write_opener;
          repeats[row]    <= write_repeat;
          fars[row]       <= write_far;
        end
      end

      assign times[row*NEAR_W+:NEAR_W] = time_reg[row];
      assign modules[row*MOD_W+:MOD_W] = module_reg[row];
    end
  endgenerate

endmodule
