interface fifo_if #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32
) (
    input logic clk
);
  logic                       rst_n;
  logic                       clear;
  logic                       s_valid;
  logic                       s_ready;
  logic [          WIDTH-1:0] s_data;
  logic                       m_valid;
  logic                       m_ready;
  logic [          WIDTH-1:0] m_data;
  logic [$clog2(DEPTH+1)-1:0] count;
endinterface

module tb_bcp_fifo;

  parameter int DEPTH = 4;
  parameter int WIDTH = 20;
  parameter int CYCLES = 40000;

  typedef virtual fifo_if #(DEPTH, WIDTH) fifo_vif;

  class fifo_test;
    fifo_vif             vif;
    logic    [WIDTH-1:0] model        [$];
    int                  cycles;
    int                  push_percent;
    int                  pull_percent;
    int                  pushes;
    int                  pulls;
    int                  full_cycles;

    function new(fifo_vif vif, int cycles);
      this.vif = vif;
      this.cycles = cycles;
    endfunction

    task reset();
      vif.rst_n   <= 1'b0;
      vif.clear   <= 1'b0;
      vif.s_valid <= 1'b0;
      vif.s_data  <= '0;
      vif.m_ready <= 1'b0;
      repeat (3) @(negedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    // outputs settle after the negedge inputs, so check them before the posedge
    function void check();
      if (int'(vif.count) != model.size())
        $fatal(1, "count %0d, expected %0d", vif.count, model.size());
      if (vif.m_valid != (model.size() != 0)) $fatal(1, "m_valid is %0b", vif.m_valid);
      if (vif.s_ready != (model.size() != DEPTH)) $fatal(1, "s_ready is %0b", vif.s_ready);
      if (vif.m_valid && vif.m_data != model[0])
        $fatal(1, "m_data %0h, expected %0h", vif.m_data, model[0]);
    endfunction

    function void drive();
      bit do_clear;
      bit do_push;
      bit do_pull;
      logic [WIDTH-1:0] data;

      do_clear = ($urandom_range(0, 999) == 0);
      data = WIDTH'($urandom());
      vif.clear   <= do_clear;
      vif.s_valid <= ($urandom_range(0, 99) < push_percent);
      vif.s_data  <= data;
      vif.m_ready <= ($urandom_range(0, 99) < pull_percent);
    endfunction

    function void update();
      if (vif.m_valid && vif.m_ready) begin
        void'(model.pop_front());
        pulls++;
      end
      if (vif.s_valid && vif.s_ready) begin
        model.push_back(vif.s_data);
        pushes++;
      end
      if (vif.clear) model.delete();
      if (model.size() == DEPTH) full_cycles++;
    endfunction

    task run();
      reset();
      for (int cycle = 0; cycle < cycles; cycle++) begin
        if (cycle % 500 == 0) begin
          push_percent = $urandom_range(10, 100);
          pull_percent = $urandom_range(10, 100);
        end
        @(negedge vif.clk);
        drive();
        #1;
        check();
        update();
      end
      if (pushes < cycles / 10 || pulls < cycles / 10 || full_cycles == 0)
        $fatal(1, "weak traffic: %0d pushes, %0d pulls, %0d full", pushes, pulls, full_cycles);
      $display("%0d pushes, %0d pulls, %0d cycles full", pushes, pulls, full_cycles);
    endtask
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_if #(DEPTH, WIDTH) bus (.clk(clk));

  bcp_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (bus.rst_n),
      .clear  (bus.clear),
      .s_valid(bus.s_valid),
      .s_ready(bus.s_ready),
      .s_data (bus.s_data),
      .m_valid(bus.m_valid),
      .m_ready(bus.m_ready),
      .m_data (bus.m_data),
      .count  (bus.count)
  );

  initial begin
    fifo_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_fifo";
    process::self().srandom(seed);

    test = new(bus, CYCLES);
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
