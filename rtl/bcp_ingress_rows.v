`include "bcp_build.vh"

module bcp_ingress_rows #(
    parameter DEPTH       = 8,
    parameter WIDTH       = 38,
    parameter USE_LATCHES = `BCP_MACRO_DEFAULT
) (
    input                      clk,
    input                      wr_en,
    input  [$clog2(DEPTH)-1:0] wr_addr,
    input  [        WIDTH-1:0] wr_data,
    output [  DEPTH*WIDTH-1:0] rows
);

  localparam ADDR_W = $clog2(DEPTH);

  // The write data comes from a register outside, loaded at the edge that
  // ends the wr_en cycle and shared with the other links of the group. It is
  // stable through the next cycle, while the row latch is open, and the row
  // is read from the cycle after that.
  generate
    if (USE_LATCHES == 0) begin : g_behavioral
      reg [ WIDTH-1:0] memory_reg        [0:DEPTH-1];
      reg              write_pending_reg;
      reg [ADDR_W-1:0] write_row_reg;
      genvar row;

      always @(posedge clk) begin
        write_pending_reg <= wr_en;
        write_row_reg     <= wr_addr;
        if (write_pending_reg) memory_reg[write_row_reg] <= wr_data;
      end

      // A row being written reads back inverted, so a consumer that uses it
      // before it has settled fails in simulation.
      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW = row;
        wire settling;

        assign settling = write_pending_reg & (write_row_reg == ROW);
        assign rows[row*WIDTH+:WIDTH] = memory_reg[row] ^ {WIDTH{settling}};
      end
    end else begin : g_latches
      genvar row;

      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW = row;
        wire             row_clk;
        reg  [WIDTH-1:0] row_latch;

        bcp_clock_gate gate (
            .clk        (clk),
            .enable     (wr_en & (wr_addr == ROW)),
            .test_enable(1'b0),
            .gated_clk  (row_clk)
        );

        /* verilator lint_off LATCH */  // intended, one level-sensitive latch per bit
        always @* begin
          if (row_clk) row_latch = wr_data;
        end
        /* verilator lint_on LATCH */

        assign rows[row*WIDTH+:WIDTH] = row_latch;
      end
    end
  endgenerate

endmodule
