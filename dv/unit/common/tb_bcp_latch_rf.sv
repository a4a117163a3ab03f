interface latch_rf_if #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 32
) (
    input logic clk
);
  logic                     wr_en;
  logic [$clog2(DEPTH)-1:0] wr_addr;
  logic [        WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic [$clog2(DEPTH)-1:0] rd_addr;
  logic [        WIDTH-1:0] rd_data;
  logic [  DEPTH*WIDTH-1:0] rows;
endinterface

module tb_bcp_latch_rf;

  parameter int DEPTH = 8;
  parameter int WIDTH = 38;
  parameter int USE_LATCHES = 0;
  parameter int CYCLES = 40000;

  typedef virtual latch_rf_if #(DEPTH, WIDTH) latch_rf_vif;

  class latch_rf_test;
    latch_rf_vif             vif;
    int                      cycles;
    int                      cycle;
    logic        [WIDTH-1:0] expected        [DEPTH];
    bit                      known           [DEPTH];
    int                      written_cycle   [DEPTH];
    int                      last_write_row;
    int                      write_percent;
    int                      repeat_percent;
    int                      writes;
    int                      reads;
    int                      repeated_writes;
    int                      reads_at_two;
    // +read_settling makes one read in the cycle after a write, which the
    // checker must flag, so that run is expected to stop
    bit                      read_settling;
    bit                      skip_read_check;

    function new(latch_rf_vif vif, int cycles);
      this.vif = vif;
      this.cycles = cycles;
      last_write_row = -1;
      for (int row = 0; row < DEPTH; row++) begin
        known[row] = 1'b0;
        written_cycle[row] = -10;
      end
    endfunction

    function bit settled(int row);
      return known[row] && (written_cycle[row] != cycle - 1);
    endfunction

    // pick a row to read, often the one that settles in this cycle
    function int pick_read_row();
      int candidates[$];
      for (int row = 0; row < DEPTH; row++) begin
        if (settled(row) && written_cycle[row] == cycle - 2 && ($urandom_range(0, 1) != 0))
          return row;
        if (settled(row)) candidates.push_back(row);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(0, candidates.size()-1)];
    endfunction

    function void drive();
      int read_row;
      int write_row;
      bit do_write;
      logic [WIDTH-1:0] data;

      read_row = pick_read_row();
      skip_read_check = 1'b0;
      if (read_settling && cycle > 100 && last_write_row >= 0 &&
          written_cycle[last_write_row] == cycle - 1) begin
        $display("reading row %0d in the cycle after its write", last_write_row);
        read_row = last_write_row;
        read_settling = 1'b0;
        skip_read_check = 1'b1;
      end
      vif.rd_en   <= (read_row >= 0);
      vif.rd_addr <= $clog2(DEPTH)'((read_row >= 0) ? read_row : $urandom_range(0, DEPTH - 1));
      if (read_row >= 0) begin
        reads++;
        if (written_cycle[read_row] == cycle - 2) reads_at_two++;
      end

      do_write = ($urandom_range(0, 99) < write_percent);
      if (last_write_row >= 0 && written_cycle[last_write_row] == cycle - 1 && $urandom_range(
              0, 99
          ) < repeat_percent)
        write_row = last_write_row;
      else write_row = $urandom_range(0, DEPTH - 1);
      data = WIDTH'({$urandom(), $urandom()});
      vif.wr_en   <= do_write;
      vif.wr_addr <= $clog2(DEPTH)'(write_row);
      vif.wr_data <= data;
      if (do_write) begin
        if (written_cycle[write_row] == cycle - 1) repeated_writes++;
        writes++;
      end
    endfunction

    // a row written in this cycle still shows its old data
    function void check(int read_row, bit read_enabled);
      for (int row = 0; row < DEPTH; row++) begin
        if (settled(row) && vif.rows[row*WIDTH+:WIDTH] != expected[row])
          $fatal(
              1,
              "cycle %0d: row %0d is %0h, expected %0h",
              cycle,
              row,
              vif.rows[row*WIDTH+:WIDTH],
              expected[row]
          );
      end
      if (read_enabled && !skip_read_check && vif.rd_data != expected[read_row])
        $fatal(
            1,
            "cycle %0d: rd_data of row %0d is %0h, expected %0h",
            cycle,
            read_row,
            vif.rd_data,
            expected[read_row]
        );
      if (!read_enabled && vif.rd_data != '0)
        $fatal(1, "cycle %0d: rd_data is %0h without rd_en", cycle, vif.rd_data);
    endfunction

    task run();
      vif.wr_en   <= 1'b0;
      vif.rd_en   <= 1'b0;
      vif.wr_addr <= '0;
      vif.rd_addr <= '0;
      vif.wr_data <= '0;
      repeat (3) @(negedge vif.clk);

      for (cycle = 0; cycle < cycles; cycle++) begin
        if (cycle % 1000 == 0) begin
          write_percent  = $urandom_range(10, 100);
          repeat_percent = $urandom_range(0, 80);
        end
        @(negedge vif.clk);
        drive();
        #1;
        check(int'(vif.rd_addr), vif.rd_en);
        update();
      end
      if (repeated_writes < cycles / 100 || reads_at_two < cycles / 100)
        $fatal(
            1,
            "weak traffic: %0d back-to-back writes, %0d reads at N+2",
            repeated_writes,
            reads_at_two
        );
      $display("%0d writes, %0d reads, %0d back-to-back writes, %0d reads at N+2", writes, reads,
               repeated_writes, reads_at_two);
    endtask

    function void update();
      if (vif.wr_en) begin
        expected[vif.wr_addr] = vif.wr_data;
        known[vif.wr_addr] = 1'b1;
        written_cycle[vif.wr_addr] = cycle;
        last_write_row = int'(vif.wr_addr);
      end
    endfunction
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  latch_rf_if #(DEPTH, WIDTH) bus (.clk(clk));

  bcp_latch_rf #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .USE_LATCHES(USE_LATCHES)
  ) dut (
      .clk    (clk),
      .wr_en  (bus.wr_en),
      .wr_addr(bus.wr_addr),
      .wr_data(bus.wr_data),
      .rd_en  (bus.rd_en),
      .rd_addr(bus.rd_addr),
      .rd_data(bus.rd_data),
      .rows   (bus.rows)
  );

  initial begin
    latch_rf_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_latch_rf";
    process::self().srandom(seed);

    test = new(bus, CYCLES);
    test.read_settling = $test$plusargs("read_settling");
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
