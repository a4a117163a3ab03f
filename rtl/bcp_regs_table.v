`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs_table (
    input                        clk,
    input                        rst_n,
    input                        apb_access,
    input                        apb_write,
    input                        apb_table,
    input                        apb_table_lut,
    input                        apb_error,
    input                        write_accept,
    input  [`BCP_APB_ADDR_W-1:0] write_address,
    input  [`BCP_CAL_DATA_W-1:0] write_data,
    output                       table_hold,
    output [               31:0] table_rdata,
    output [   `BCP_GXTAL_W-1:0] cal_address,
    output [`BCP_LUT_ADDR_W-1:0] lut_address,
    output                       cal_request,
    output                       cal_write,
    output [   `BCP_GXTAL_W-1:0] cal_addr,
    output [`BCP_CAL_DATA_W-1:0] cal_wdata,
    input                        cal_done,
    input  [`BCP_CAL_DATA_W-1:0] cal_rdata,
    output                       lut_request,
    output                       lut_write,
    output [`BCP_LUT_ADDR_W-1:0] lut_addr,
    output [`BCP_LUT_DATA_W-1:0] lut_wdata,
    input                        lut_done,
    input  [`BCP_LUT_DATA_W-1:0] lut_rdata
);

  localparam DATA_W = 32;
  localparam CAL_ADDR_W = `BCP_GXTAL_W;
  localparam CAL_DATA_W = `BCP_CAL_DATA_W;
  localparam LUT_ADDR_W = `BCP_LUT_ADDR_W;
  localparam LUT_DATA_W = `BCP_LUT_DATA_W;

  localparam [DATA_W-1:0] CAL_ADDR_MAX = `BCP_CAL_ADDR_MAX;

  reg  [CAL_ADDR_W-1:0] cal_address_reg;
  reg  [CAL_ADDR_W-1:0] cal_address_next;
  reg  [LUT_ADDR_W-1:0] lut_address_reg;
  reg  [LUT_ADDR_W-1:0] lut_address_next;
  reg                   table_request_reg;
  reg                   table_request_next;
  reg                   table_read_reg;
  reg                   table_read_next;
  reg                   table_lut_reg;
  reg                   table_lut_next;
  reg                   table_write_reg;
  reg                   table_write_next;
  reg  [CAL_ADDR_W-1:0] table_address_reg;
  reg  [CAL_ADDR_W-1:0] table_address_next;
  reg  [CAL_DATA_W-1:0] table_wdata_reg;
  reg  [CAL_DATA_W-1:0] table_wdata_next;
  wire                  table_access;
  wire                  table_done;
  wire                  table_free;
  wire                  table_start;

  // Table writes are posted and complete without wait states. The next
  // access comes two cycles later at the earliest, by when a write has its
  // done, so a back-to-back window access starts in the done cycle and the
  // request stays high into the new operation. A read waits for its data.
  assign table_access = apb_access & apb_table & ~apb_error;
  assign table_done = table_lut_reg ? lut_done : cal_done;
  assign table_free = ~table_request_reg | table_done;
  assign table_start = table_access & ~table_read_reg & table_free;
  assign table_hold = table_access & ~(apb_write ? table_free : (table_read_reg & table_done));
  assign table_rdata = table_lut_reg ? {{(DATA_W - LUT_DATA_W) {1'b0}}, lut_rdata} :
      {{(DATA_W - CAL_DATA_W) {1'b0}}, cal_rdata};

  always @* begin
    table_request_next = table_request_reg & ~table_done;
    table_read_next    = table_read_reg & ~table_done;
    table_lut_next     = table_lut_reg;
    table_write_next   = table_write_reg;
    table_address_next = table_address_reg;
    table_wdata_next   = table_wdata_reg;
    cal_address_next   = cal_address_reg;
    lut_address_next   = lut_address_reg;

    if (table_start) begin
      table_request_next = 1'b1;
      table_read_next    = ~apb_write;
      table_lut_next     = apb_table_lut;
      table_write_next   = apb_write;
      table_wdata_next   = write_data[CAL_DATA_W-1:0];
      if (apb_table_lut) begin
        table_address_next = {{(CAL_ADDR_W - LUT_ADDR_W) {1'b0}}, lut_address_reg};
        lut_address_next   = lut_address_reg + 1'b1;
      end else begin
        table_address_next = cal_address_reg;
        cal_address_next = (cal_address_reg == CAL_ADDR_MAX[CAL_ADDR_W-1:0]) ?
            {CAL_ADDR_W{1'b0}} : cal_address_reg + 1'b1;
      end
    end

    if (write_accept && write_address == `BCP_REG_CAL_ADDR) begin
      cal_address_next = write_data[CAL_ADDR_W-1:0];
    end
    if (write_accept && write_address == `BCP_REG_LUT_ADDR) begin
      lut_address_next = write_data[LUT_ADDR_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_request_reg <= 1'b0;
      table_read_reg    <= 1'b0;
      cal_address_reg   <= {CAL_ADDR_W{1'b0}};
      lut_address_reg   <= {LUT_ADDR_W{1'b0}};
    end else begin
      table_request_reg <= table_request_next;
      table_read_reg    <= table_read_next;
      cal_address_reg   <= cal_address_next;
      lut_address_reg   <= lut_address_next;
    end
  end

  always @(posedge clk) begin
    table_lut_reg     <= table_lut_next;
    table_write_reg   <= table_write_next;
    table_address_reg <= table_address_next;
    table_wdata_reg   <= table_wdata_next;
  end

  assign cal_address = cal_address_reg;
  assign lut_address = lut_address_reg;
  assign cal_request = table_request_reg & ~table_lut_reg;
  assign cal_write   = table_write_reg;
  assign cal_addr    = table_address_reg;
  assign cal_wdata   = table_wdata_reg;
  assign lut_request = table_request_reg & table_lut_reg;
  assign lut_write   = table_write_reg;
  assign lut_addr    = table_address_reg[LUT_ADDR_W-1:0];
  assign lut_wdata   = table_wdata_reg[LUT_DATA_W-1:0];

endmodule
