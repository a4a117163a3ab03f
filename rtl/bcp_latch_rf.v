`include "bcp_build.vh"

module bcp_latch_rf #(
    parameter DEPTH       = 8,
    parameter WIDTH       = 32,
    parameter USE_LATCHES = `BCP_MACRO_DEFAULT
) (
    input                      clk,
    input                      wr_en,
    input  [$clog2(DEPTH)-1:0] wr_addr,
    input  [        WIDTH-1:0] wr_data,
    input                      rd_en,
    input  [$clog2(DEPTH)-1:0] rd_addr,
    output [        WIDTH-1:0] rd_data,
    output [  DEPTH*WIDTH-1:0] rows
);

  localparam ADDR_W = $clog2(DEPTH);

  reg     [WIDTH-1:0] rd_data_or;
  integer             i;

  // read select
  always @* begin
    rd_data_or = {WIDTH{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (rd_en && (rd_addr == i[ADDR_W-1:0])) rd_data_or = rd_data_or | rows[i*WIDTH+:WIDTH];
    end
  end

  assign rd_data = rd_data_or;

  generate
    if (USE_LATCHES == 0) begin : g_behavioral
      reg [ WIDTH-1:0] memory_reg        [0:DEPTH-1];
      reg              write_pending_reg;
      reg [ADDR_W-1:0] write_row_reg;
      genvar row;

      always @(posedge clk) begin
        write_pending_reg <= wr_en;
        write_row_reg     <= wr_addr;
        if (wr_en) memory_reg[wr_addr] <= wr_data;
      end

      // A row written in the previous cycle reads back inverted, so a
      // consumer that uses it before it has settled fails in simulation.
      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW = row;
        wire settling;

        assign settling = write_pending_reg & (write_row_reg == ROW);
        assign rows[row*WIDTH+:WIDTH] = memory_reg[row] ^ {WIDTH{settling}};
      end
    end else begin : g_latches
      reg [WIDTH-1:0] write_data_reg;
      genvar row;

      // Shared by every row and loaded every cycle, so it is stable while a
      // row latch is open in the first half of the next cycle.
      always @(posedge clk) begin
        write_data_reg <= wr_data;
      end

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
          if (row_clk) row_latch = write_data_reg;
        end
        /* verilator lint_on LATCH */

        assign rows[row*WIDTH+:WIDTH] = row_latch;
      end
    end
  endgenerate

endmodule
