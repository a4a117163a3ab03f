`include "bcp_defs.vh"

module bcp_coinc_narrow #(
    parameter DEPTH   = 16,
    parameter INDEX_W = 4,
    parameter NEAR_W  = 16
) (
    input                         clk,
    input                         write,
    input  [         INDEX_W-1:0] write_row,
    input  [          NEAR_W-1:0] write_time,
    input  [      `BCP_MOD_W-1:0] write_module,
    input                         write_opener,
    input                         write_repeat,
    input                         write_far,
    output [    DEPTH*NEAR_W-1:0] times,
    output [DEPTH*`BCP_MOD_W-1:0] modules,
    output [           DEPTH-1:0] openers,
    output [           DEPTH-1:0] repeats,
    output [           DEPTH-1:0] fars
);

  localparam MOD_W = `BCP_MOD_W;

  // row: {time, module, opener, repeat, far}
  localparam FAR_BIT = 0;
  localparam REPEAT_BIT = 1;
  localparam OPENER_BIT = 2;
  localparam MODULE_LSB = 3;
  localparam TIME_LSB = MODULE_LSB + MOD_W;
  localparam WIDTH = TIME_LSB + NEAR_W;

  wire [DEPTH*WIDTH-1:0] rows;
  (* maybe_unused *)
  wire [      WIDTH-1:0] unused_read;

  // Rows are read in place, from the second cycle after their write.
  bcp_latch_rf #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) storage (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_row),
      .wr_data({write_time, write_module, write_opener, write_repeat, write_far}),
      .rd_en  (1'b0),
      .rd_addr({INDEX_W{1'b0}}),
      .rd_data(unused_read),
      .rows   (rows)
  );

  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      wire [WIDTH-1:0] fields = rows[row*WIDTH+:WIDTH];

      assign times[row*NEAR_W+:NEAR_W] = fields[TIME_LSB+:NEAR_W];
      assign modules[row*MOD_W+:MOD_W] = fields[MODULE_LSB+:MOD_W];
      assign openers[row] = fields[OPENER_BIT];
      assign repeats[row] = fields[REPEAT_BIT];
      assign fars[row] = fields[FAR_BIT];
    end
  endgenerate

endmodule
