module bcp_coinc_rotate #(
    parameter DEPTH   = 16,
    parameter INDEX_W = 4,
    parameter WIDTH   = 8,
    parameter OUTPUTS = 9
) (
    input  [  DEPTH*WIDTH-1:0] rows,
    input  [      INDEX_W-1:0] first,
    output [OUTPUTS*WIDTH-1:0] rotated
);

  // log shifter, row first + k lands at output k
  wire [DEPTH*WIDTH-1:0] stage[0:INDEX_W];

  assign stage[0] = rows;

  genvar level;
  genvar row;
  generate
    for (level = 0; level < INDEX_W; level = level + 1) begin : g_level
      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam SOURCE = (row + (1 << level)) % DEPTH;

        assign stage[level+1][row*WIDTH+:WIDTH] = first[level] ?
            stage[level][SOURCE*WIDTH+:WIDTH] : stage[level][row*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign rotated = stage[INDEX_W][OUTPUTS*WIDTH-1:0];

endmodule
