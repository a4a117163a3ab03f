interface ram_1p_if #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input logic clk
);
  logic                     en;
  logic                     we;
  logic [$clog2(DEPTH)-1:0] addr;
  logic [        WIDTH-1:0] wdata;
  logic [        WIDTH-1:0] rdata;
endinterface

module tb_bcp_ram_1p;

  parameter int DEPTH = 256;
  parameter int WIDTH = 32;
  parameter int USE_MACRO = 0;
  parameter int CYCLES = 40000;

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LATENCY = 2;

  typedef virtual ram_1p_if #(DEPTH, WIDTH) ram_vif;

  class ram_1p_test;
    typedef struct {
      bit               read;
      bit               known;
      logic [WIDTH-1:0] data;
    } access_t;

    ram_vif              vif;
    logic    [WIDTH-1:0] memory[int];
    access_t             in_flight      [ $];
    access_t             expected;
    int                  address_pool   [64];
    int                  cycles;
    int                  enable_percent;
    int                  write_percent;
    int                  reads;
    int                  writes;
    int                  checked;

    function new(ram_vif vif, int cycles);
      this.vif = vif;
      this.cycles = cycles;
    endfunction

    // Most accesses hit a small pool so that reads find written data, the
    // pool includes both ends of the array.
    function void fill_pool();
      foreach (address_pool[i]) address_pool[i] = $urandom_range(0, DEPTH - 1);
      address_pool[0] = 0;
      address_pool[1] = DEPTH - 1;
    endfunction

    function int pick_address();
      if ($urandom_range(0, 9) == 0) return $urandom_range(0, DEPTH - 1);
      return address_pool[$urandom_range(0, $size(address_pool)-1)];
    endfunction

    function void check();
      access_t oldest;
      oldest = in_flight.pop_front();
      if (oldest.read) expected = oldest;
      if (expected.known) begin
        if (vif.rdata !== expected.data)
          $fatal(1, "rdata %0h, expected %0h", vif.rdata, expected.data);
        checked++;
      end
    endfunction

    function void drive();
      access_t access;
      bit enable;
      bit write;
      int address;
      logic [WIDTH-1:0] data;

      enable = ($urandom_range(0, 99) < enable_percent);
      write = ($urandom_range(0, 99) < write_percent);
      address = pick_address();
      data = WIDTH'({$urandom(), $urandom()});

      vif.en <= enable;
      vif.we <= write;
      vif.addr <= ADDR_W'(address);
      vif.wdata <= data;

      access = '{read: enable && !write, known: 1'b0, data: 'x};
      if (enable && write) begin
        memory[address] = data;
        writes++;
      end else if (enable) begin
        access.known = memory.exists(address);
        if (access.known) access.data = memory[address];
        reads++;
      end
      in_flight.push_back(access);
    endfunction

    task run();
      vif.en <= 1'b0;
      vif.we <= 1'b0;
      vif.addr <= '0;
      vif.wdata <= '0;
      fill_pool();
      expected = '{read: 1'b0, known: 1'b0, data: 'x};
      repeat (LATENCY) in_flight.push_back(expected);
      repeat (2) @(negedge vif.clk);

      for (int cycle = 0; cycle < cycles; cycle++) begin
        if (cycle % 500 == 0) begin
          enable_percent = $urandom_range(10, 100);
          write_percent  = $urandom_range(10, 90);
        end
        @(negedge vif.clk);
        check();
        drive();
      end
      if (reads < cycles / 20 || writes < cycles / 20 || checked < cycles / 4)
        $fatal(1, "weak traffic: %0d reads, %0d writes, %0d checks", reads, writes, checked);
      $display("%0d reads, %0d writes, %0d cycles checked", reads, writes, checked);
    endtask
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ram_1p_if #(DEPTH, WIDTH) bus (.clk(clk));

  bcp_ram_1p #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(USE_MACRO)
  ) dut (
      .clk  (clk),
      .en   (bus.en),
      .we   (bus.we),
      .addr (bus.addr),
      .wdata(bus.wdata),
      .rdata(bus.rdata)
  );

  initial begin
    ram_1p_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_ram_1p";
    process::self().srandom(seed);

    test = new(bus, CYCLES);
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
