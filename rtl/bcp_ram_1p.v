`include "bcp_build.vh"

module bcp_ram_1p #(
    parameter DEPTH     = 256,
    parameter WIDTH     = 32,
    parameter USE_MACRO = `BCP_MACRO_DEFAULT
) (
    input                      clk,
    input                      en,
    input                      we,
    input  [$clog2(DEPTH)-1:0] addr,
    input  [        WIDTH-1:0] wdata,
    output [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);

  wire             read;
  wire             write;
  wire [WIDTH-1:0] array_rdata;
  reg              read_pending_reg;
  reg  [WIDTH-1:0] rdata_reg;

  assign read  = en & ~we;
  assign write = en & we;

  // The array output is registered once more because the macros need about
  // 9 ns from clock to data in the slow corner.
  always @(posedge clk) begin
    read_pending_reg <= read;
    if (read_pending_reg) rdata_reg <= array_rdata;
  end

  assign rdata = rdata_reg;

  generate
    if (USE_MACRO == 0) begin : g_behavioral
      reg [WIDTH-1:0] memory_reg[0:DEPTH-1];
      reg [WIDTH-1:0] array_rdata_reg;

      always @(posedge clk) begin
        if (write) memory_reg[addr] <= wdata;
        if (read) array_rdata_reg <= memory_reg[addr];
      end

      assign array_rdata = array_rdata_reg;
    end else if ((DEPTH == 6144) && (WIDTH == 32)) begin : g_6144x32
      // Two entries share a 64-bit word and a write touches one half through
      // the bit mask. Words 0-2047 are in the 2048x64 macro, 2048-3071 in the
      // 1024x64 macro.
      localparam MACRO_W = 64;
      localparam LOWER_ADDR_W = 11;
      localparam UPPER_ADDR_W = 10;
      localparam [MACRO_W-1:0] LOWER_HALF = {{WIDTH{1'b0}}, {WIDTH{1'b1}}};

      wire [LOWER_ADDR_W-1:0] word;
      wire                    select_upper;
      wire                    upper_half;
      wire                    lower_enable;
      wire                    upper_enable;
      wire [     MACRO_W-1:0] write_data;
      wire [     MACRO_W-1:0] bit_mask;
      wire [     MACRO_W-1:0] lower_dout;
      wire [     MACRO_W-1:0] upper_dout;
      wire [     MACRO_W-1:0] selected_dout;
      reg                     select_upper_reg;
      reg                     upper_half_reg;

      assign word         = addr[ADDR_W-2:1];
      assign select_upper = addr[ADDR_W-1];
      assign upper_half   = addr[0];
      assign lower_enable = en & ~select_upper;
      assign upper_enable = en & select_upper;
      assign write_data   = {wdata, wdata};
      assign bit_mask     = upper_half ? ~LOWER_HALF : LOWER_HALF;

      // remember where the read went for the output select
      always @(posedge clk) begin
        if (read) begin
          select_upper_reg <= select_upper;
          upper_half_reg   <= upper_half;
        end
      end

      assign selected_dout = select_upper_reg ? upper_dout : lower_dout;
      assign array_rdata   = upper_half_reg ? selected_dout[MACRO_W-1:WIDTH] :
                                              selected_dout[WIDTH-1:0];

      RM_IHPSG13_1P_2048x64_c2_bm_bist lower_macro (
          .A_CLK      (clk),
          .A_MEN      (lower_enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (word),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (lower_dout),
          .A_BM       (bit_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({LOWER_ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_W{1'b0}}),
          .A_BIST_BM  ({MACRO_W{1'b0}})
      );

      RM_IHPSG13_1P_1024x64_c2_bm_bist upper_macro (
          .A_CLK      (clk),
          .A_MEN      (upper_enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (word[UPPER_ADDR_W-1:0]),
          .A_DIN      (write_data),
          .A_DLY      (1'b1),
          .A_DOUT     (upper_dout),
          .A_BM       (bit_mask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({UPPER_ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_W{1'b0}}),
          .A_BIST_BM  ({MACRO_W{1'b0}})
      );
    end else if ((DEPTH <= 256) && (WIDTH <= 64)) begin : g_256x64
      localparam MACRO_W = 64;
      localparam MACRO_ADDR_W = 8;

      reg  [MACRO_ADDR_W-1:0] macro_addr;
      reg  [     MACRO_W-1:0] macro_din;
      /* verilator lint_off UNUSEDSIGNAL */  // padding bits above WIDTH
      wire [     MACRO_W-1:0] macro_dout;
      /* verilator lint_on UNUSEDSIGNAL */

      always @* begin
        macro_addr             = {MACRO_ADDR_W{1'b0}};
        macro_addr[ADDR_W-1:0] = addr;
        macro_din              = {MACRO_W{1'b0}};
        macro_din[WIDTH-1:0]   = wdata;
      end

      RM_IHPSG13_1P_256x64_c2_bm_bist macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_din),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_dout),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_W{1'b0}}),
          .A_BIST_BM  ({MACRO_W{1'b0}})
      );

      assign array_rdata = macro_dout[WIDTH-1:0];
    end else begin : g_unmapped
      // no macro mapping for this DEPTH and WIDTH, stop elaboration here
      bcp_ram_1p_has_no_macro_mapping unmapped ();
    end
  endgenerate

endmodule
