interface ram_2p_if #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input logic clk
);
  logic                     wr_en;
  logic [$clog2(DEPTH)-1:0] wr_addr;
  logic [        WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic [$clog2(DEPTH)-1:0] rd_addr;
  logic [        WIDTH-1:0] rd_data;
endinterface

module tb_bcp_ram_2p;

  parameter int DEPTH = 128;
  parameter int WIDTH = 64;
  parameter int USE_MACRO = 0;
  parameter int CYCLES = 40000;

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LATENCY = 2;

  typedef virtual ram_2p_if #(DEPTH, WIDTH) ram_vif;

  class ram_2p_test;
    typedef struct {
      bit               read;
      bit               known;
      logic [WIDTH-1:0] data;
    } access_t;

    ram_vif              vif;
    logic    [WIDTH-1:0] memory[int];
    access_t             in_flight     [$];
    access_t             expected;
    int                  cycles;
    int                  write_percent;
    int                  read_percent;
    int                  reads;
    int                  writes;
    int                  checked;

    function new(ram_vif vif, int cycles);
      this.vif = vif;
      this.cycles = cycles;
    endfunction

    function void check();
      access_t oldest;
      oldest = in_flight.pop_front();
      if (oldest.read) expected = oldest;
      if (expected.known) begin
        if (vif.rd_data !== expected.data)
          $fatal(1, "rd_data %0h, expected %0h", vif.rd_data, expected.data);
        checked++;
      end
    endfunction

    // A read never targets the address written in the same cycle. It sees
    // the memory as it was before this cycle's write.
    function void drive();
      access_t access;
      bit write;
      bit read;
      int write_address;
      int read_address;
      logic [WIDTH-1:0] data;

      write = ($urandom_range(0, 99) < write_percent);
      read = ($urandom_range(0, 99) < read_percent);
      write_address = $urandom_range(0, DEPTH - 1);
      read_address = $urandom_range(0, DEPTH - 1);
      if (write && read && write_address == read_address) read_address = (read_address + 1) % DEPTH;
      data = WIDTH'({$urandom(), $urandom()});

      vif.wr_en   <= write;
      vif.wr_addr <= ADDR_W'(write_address);
      vif.wr_data <= data;
      vif.rd_en   <= read;
      vif.rd_addr <= ADDR_W'(read_address);

      access = '{read: read, known: 1'b0, data: 'x};
      if (read) begin
        access.known = memory.exists(read_address);
        if (access.known) access.data = memory[read_address];
        reads++;
      end
      if (write) begin
        memory[write_address] = data;
        writes++;
      end
      in_flight.push_back(access);
    endfunction

    task run();
      vif.wr_en   <= 1'b0;
      vif.rd_en   <= 1'b0;
      vif.wr_addr <= '0;
      vif.rd_addr <= '0;
      vif.wr_data <= '0;
      expected = '{read: 1'b0, known: 1'b0, data: 'x};
      repeat (LATENCY) in_flight.push_back(expected);
      repeat (2) @(negedge vif.clk);

      for (int cycle = 0; cycle < cycles; cycle++) begin
        if (cycle % 500 == 0) begin
          write_percent = $urandom_range(5, 100);
          read_percent  = $urandom_range(5, 100);
        end
        @(negedge vif.clk);
        check();
        drive();
      end
      if (reads < cycles / 10 || writes < cycles / 10 || checked < cycles / 2)
        $fatal(1, "weak traffic: %0d reads, %0d writes, %0d checks", reads, writes, checked);
      $display("%0d reads, %0d writes, %0d cycles checked", reads, writes, checked);
    endtask
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ram_2p_if #(DEPTH, WIDTH) bus (.clk(clk));

  bcp_ram_2p #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(USE_MACRO)
  ) dut (
      .clk    (clk),
      .wr_en  (bus.wr_en),
      .wr_addr(bus.wr_addr),
      .wr_data(bus.wr_data),
      .rd_en  (bus.rd_en),
      .rd_addr(bus.rd_addr),
      .rd_data(bus.rd_data)
  );

  initial begin
    ram_2p_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_ram_2p";
    process::self().srandom(seed);

    test = new(bus, CYCLES);
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
