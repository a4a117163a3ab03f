`timescale 1ns / 100fs
`include "bcp_defs.vh"

module bcp_tb_top;
  import bcp_tb_pkg::*;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #(BCP_CLK_PERIOD / 2.0) clk = ~clk;
  end

  bcp_sys_if sys_if (clk);
  bcp_link_bus_if bus_if (clk);
  bcp_axi_if axi_if (
      clk,
      sys_if.rst_n
  );
  bcp_apb_if apb_if (
      clk,
      sys_if.rst_n
  );
  bcp_gate_if gate_if (clk);

  bcp_top dut (
      .clk          (clk),
      .rst_n        (sys_if.rst_n),
      .s_axis_tdata (bus_if.tdata),
      .s_axis_tuser (bus_if.tuser),
      .s_axis_tvalid(bus_if.tvalid),
      .s_axis_tready(bus_if.tready),
      .m_axi_awid   (axi_if.awid),
      .m_axi_awaddr (axi_if.awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_wdata  (axi_if.wdata),
      .m_axi_wstrb  (axi_if.wstrb),
      .m_axi_wlast  (axi_if.wlast),
      .m_axi_wvalid (axi_if.wvalid),
      .m_axi_wready (axi_if.wready),
      .m_axi_bid    (axi_if.bid),
      .m_axi_bresp  (axi_if.bresp),
      .m_axi_bvalid (axi_if.bvalid),
      .m_axi_bready (axi_if.bready),
      .m_axi_arid   (axi_if.arid),
      .m_axi_araddr (axi_if.araddr),
      .m_axi_arlen  (axi_if.arlen),
      .m_axi_arsize (axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),
      .m_axi_rid    (axi_if.rid),
      .m_axi_rdata  (axi_if.rdata),
      .m_axi_rresp  (axi_if.rresp),
      .m_axi_rlast  (axi_if.rlast),
      .m_axi_rvalid (axi_if.rvalid),
      .m_axi_rready (axi_if.rready),
      .s_apb_psel   (apb_if.psel),
      .s_apb_penable(apb_if.penable),
      .s_apb_pwrite (apb_if.pwrite),
      .s_apb_paddr  (apb_if.paddr),
      .s_apb_pwdata (apb_if.pwdata),
      .s_apb_prdata (apb_if.prdata),
      .s_apb_pready (apb_if.pready),
      .s_apb_pslverr(apb_if.pslverr),
      .gate_in      (gate_if.gate_in),
      .irq          (sys_if.irq)
  );

  // protocol checkers
  bind bcp_top bcp_axis_checker #(
      .LANES(`BCP_NUM_MOD)
  ) axis_checks (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (s_axis_tdata),
      .tuser (s_axis_tuser),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready)
  );

  bind bcp_top bcp_axi4_checker axi4_checks (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  bind bcp_top bcp_apb_checker apb_checks (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // test dispatch
  initial begin
    bcp_env env;
    bcp_base_test test;
    string name;
    int unsigned seed;

    $timeformat(-9, 3, " ns", 14);
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("VERBOSITY=%d", bcp_verbosity));
    bcp_test_name = name;
    void'($urandom(seed));
    $display("TEST %s seed %0d", name, seed);

    if ($test$plusargs("TRACE")) begin
`ifdef BCP_GATE_LEVEL
      $dumpfile("build/gl/tb/bcp_tb_top.fst");
`else
      $dumpfile("build/tb/bcp_tb_top.fst");
`endif
      $dumpvars(0, bcp_tb_top);
    end

    env = new(sys_if, bus_if, axi_if, apb_if, gate_if);
    test = bcp_create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    test.run();
  end
endmodule
