`timescale 1ns / 1ps
`include "bcp_defs.vh"

module bcp_gl_reset_tb;

  localparam real CLK_PERIOD = 15.625;
  localparam RESET_CYCLES = 4;
  localparam CHECK_CYCLES = 16;

  reg                                    clk;
  reg                                    rst_n;
  reg     [`BCP_NUM_MOD*`BCP_DATA_W-1:0] s_axis_tdata;
  reg     [          `BCP_NUM_MOD*8-1:0] s_axis_tuser;
  reg     [            `BCP_NUM_MOD-1:0] s_axis_tvalid;
  wire    [            `BCP_NUM_MOD-1:0] s_axis_tready;
  wire    [               `BCP_ID_W-1:0] m_axi_awid;
  wire    [             `BCP_ADDR_W-1:0] m_axi_awaddr;
  wire    [                         7:0] m_axi_awlen;
  wire    [                         2:0] m_axi_awsize;
  wire    [                         1:0] m_axi_awburst;
  wire                                   m_axi_awvalid;
  wire    [             `BCP_DATA_W-1:0] m_axi_wdata;
  wire    [                         7:0] m_axi_wstrb;
  wire                                   m_axi_wlast;
  wire                                   m_axi_wvalid;
  wire                                   m_axi_bready;
  wire    [               `BCP_ID_W-1:0] m_axi_arid;
  wire    [             `BCP_ADDR_W-1:0] m_axi_araddr;
  wire    [                         7:0] m_axi_arlen;
  wire    [                         2:0] m_axi_arsize;
  wire    [                         1:0] m_axi_arburst;
  wire                                   m_axi_arvalid;
  wire                                   m_axi_rready;
  wire    [                        31:0] s_apb_prdata;
  wire                                   s_apb_pready;
  wire                                   s_apb_pslverr;
  wire                                   irq;
  integer                                unknown;
  integer                                not_low;
  integer                                lane;
  integer                                cycle;

  bcp_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    ({`BCP_ID_W{1'b0}}),
      .m_axi_bresp  (2'b00),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid    ({`BCP_ID_W{1'b0}}),
      .m_axi_rdata  ({`BCP_DATA_W{1'b0}}),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  ({`BCP_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata (32'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .gate_in      (4'd0),
      .irq          (irq)
  );

  task automatic check_known(input string name, input integer cycle, input value);
    if (value !== 1'b0 && value !== 1'b1) begin
      $display("cycle %0d after reset: %0s = %b", cycle, name, value);
      unknown = unknown + 1;
    end
  endtask

  task automatic check_low(input string name, input integer cycle, input value);
    if (value !== 1'b0) begin
      $display("reset cycle %0d: %0s = %b", cycle, name, value);
      not_low = not_low + 1;
    end
  endtask

  task automatic check_reset_outputs(input integer cycle);
    for (lane = 0; lane < `BCP_NUM_MOD; lane = lane + 1)
      check_low($sformatf("s_axis_tready[%0d]", lane), cycle, s_axis_tready[lane]);
    check_low("m_axi_awvalid", cycle, m_axi_awvalid);
    check_low("m_axi_wvalid", cycle, m_axi_wvalid);
    check_low("m_axi_bready", cycle, m_axi_bready);
    check_low("m_axi_arvalid", cycle, m_axi_arvalid);
    check_low("m_axi_rready", cycle, m_axi_rready);
    check_low("s_apb_pready", cycle, s_apb_pready);
  endtask

  task automatic check_outputs(input integer cycle);
    for (lane = 0; lane < `BCP_NUM_MOD; lane = lane + 1)
      check_known($sformatf("s_axis_tready[%0d]", lane), cycle, s_axis_tready[lane]);
    check_known("m_axi_awvalid", cycle, m_axi_awvalid);
    check_known("m_axi_wvalid", cycle, m_axi_wvalid);
    check_known("m_axi_bready", cycle, m_axi_bready);
    check_known("m_axi_arvalid", cycle, m_axi_arvalid);
    check_known("m_axi_rready", cycle, m_axi_rready);
    check_known("s_apb_pready", cycle, s_apb_pready);
    check_known("s_apb_pslverr", cycle, s_apb_pslverr);
    check_known("irq", cycle, irq);
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2.0) clk = ~clk;
  end

  initial begin
    unknown       = 0;
    not_low       = 0;
    rst_n         = 1'b0;
    s_axis_tdata  = {(`BCP_NUM_MOD * `BCP_DATA_W) {1'b0}};
    s_axis_tuser  = {(`BCP_NUM_MOD * 8) {1'b0}};
    s_axis_tvalid = {`BCP_NUM_MOD{1'b0}};

    // Every ready and valid must be low from the first reset edge on, as the
    // reset is synchronous and the state is X until that edge.
    @(posedge clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      #(CLK_PERIOD / 4.0);
      check_reset_outputs(cycle);
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Sample late in each cycle, before its closing edge. Cycle 0 is the
    // first one that ends with rst_n high, the rest keep the inputs idle.
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      #(CLK_PERIOD / 4.0);
      check_outputs(cycle);
      @(negedge clk);
    end

    if (unknown != 0 || not_low != 0)
      $fatal(1, "RESET-X FAILED: %0d unknown, %0d not low in reset", unknown, not_low);
    $display("RESET-X PASSED: %0d outputs low in reset, %0d known in %0d cycles after reset",
             `BCP_NUM_MOD + 7, `BCP_NUM_MOD + 8, CHECK_CYCLES);
    $finish;
  end

endmodule
