`include "bcp_build.vh"

module bcp_ram_2p #(
    parameter DEPTH     = 128,
    parameter WIDTH     = 64,
    parameter USE_MACRO = `BCP_MACRO_DEFAULT
) (
    input                      clk,
    input                      wr_en,
    input  [$clog2(DEPTH)-1:0] wr_addr,
    input  [        WIDTH-1:0] wr_data,
    input                      rd_en,
    input  [$clog2(DEPTH)-1:0] rd_addr,
    output [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_W = 32;
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  wire [WIDTH-1:0] array_rd_data;
  reg              read_pending_reg;
  reg  [WIDTH-1:0] rd_data_reg;

  // The array output is registered once more because the macros need about
  // 9 ns from clock to data in the slow corner.
  always @(posedge clk) begin
    read_pending_reg <= rd_en;
    if (read_pending_reg) rd_data_reg <= array_rd_data;
  end

  assign rd_data = rd_data_reg;

  // A read of the address being written in the same cycle returns undefined
  // data, from the macros and from the behavioral model alike. Callers must
  // avoid it.
  generate
    if (USE_MACRO == 0) begin : g_behavioral
      reg [WIDTH-1:0] memory_reg[0:DEPTH-1];
      reg [WIDTH-1:0] array_rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) memory_reg[wr_addr] <= wr_data;
        if (rd_en) array_rd_data_reg <= memory_reg[rd_addr];
      end

      assign array_rd_data = array_rd_data_reg;
    end else if ((DEPTH == 128 || DEPTH == 64) && (WIDTH <= 2 * MACRO_W)) begin : g_macro
      // port A writes, port B reads
      localparam MACRO_ADDR_W = (DEPTH == 128) ? 8 : 6;

      reg  [   MACRO_ADDR_W-1:0] macro_wr_addr;
      reg  [   MACRO_ADDR_W-1:0] macro_rd_addr;
      reg  [COLUMNS*MACRO_W-1:0] macro_wr_data;
      /* verilator lint_off UNUSEDSIGNAL */  // padding bits above WIDTH
      wire [COLUMNS*MACRO_W-1:0] macro_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_W-1:0] unused_write_port_data;
      genvar column;

      // 128 entries use the lower half of the 256-entry macros
      always @* begin
        macro_wr_addr             = {MACRO_ADDR_W{1'b0}};
        macro_wr_addr[ADDR_W-1:0] = wr_addr;
        macro_rd_addr             = {MACRO_ADDR_W{1'b0}};
        macro_rd_addr[ADDR_W-1:0] = rd_addr;
        macro_wr_data             = {(COLUMNS * MACRO_W) {1'b0}};
        macro_wr_data[WIDTH-1:0]  = wr_data;
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        if (DEPTH == 128) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist macro (
              .A_CLK      (clk),
              .A_MEN      (wr_en),
              .A_WEN      (wr_en),
              .A_REN      (1'b0),
              .A_ADDR     (macro_wr_addr),
              .A_DIN      (macro_wr_data[column*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (unused_write_port_data[column*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}}),
              .B_CLK      (clk),
              .B_MEN      (rd_en),
              .B_WEN      (1'b0),
              .B_REN      (rd_en),
              .B_ADDR     (macro_rd_addr),
              .B_DIN      ({MACRO_W{1'b0}}),
              .B_DLY      (1'b1),
              .B_DOUT     (macro_rd_data[column*MACRO_W+:MACRO_W]),
              .B_BM       ({MACRO_W{1'b0}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
              .B_BIST_DIN ({MACRO_W{1'b0}}),
              .B_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 macro (
              .A_CLK (clk),
              .A_MEN (wr_en),
              .A_WEN (wr_en),
              .A_REN (1'b0),
              .A_ADDR(macro_wr_addr),
              .A_DIN (macro_wr_data[column*MACRO_W+:MACRO_W]),
              .A_DLY (1'b1),
              .A_DOUT(unused_write_port_data[column*MACRO_W+:MACRO_W]),
              .B_CLK (clk),
              .B_MEN (rd_en),
              .B_WEN (1'b0),
              .B_REN (rd_en),
              .B_ADDR(macro_rd_addr),
              .B_DIN ({MACRO_W{1'b0}}),
              .B_DLY (1'b1),
              .B_DOUT(macro_rd_data[column*MACRO_W+:MACRO_W])
          );
        end
      end

      assign array_rd_data = macro_rd_data[WIDTH-1:0];
    end else begin : g_unmapped
      // no macro mapping for this DEPTH and WIDTH, stop elaboration here
      bcp_ram_2p_has_no_macro_mapping unmapped ();
    end
  endgenerate

endmodule
