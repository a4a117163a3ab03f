`include "bcp_defs.vh"
`include "bcp_regmap.vh"

// The bound checker holds the expected counter values. The lane inputs are
// left open, so that the bench does not depend on their form.
module tb_bcp_regs_count;

  parameter int CYCLES = 200000;

  localparam int COUNTER_W = `BCP_COUNTER_W;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 run_start;
  logic                                 accepted;
  logic                                 rejected;
  logic                                 resort_drop;
  logic                                 prompt_pair;
  logic                                 delayed_pair;
  logic                                 prompt_multiple;
  logic                                 delayed_multiple;
  logic                                 prompt_truncated;
  logic                                 delayed_truncated;
  logic                                 delay_overflow;
  logic                                 out_of_range;
  logic [                          7:0] saturated;
  logic                                 list_lost;
  logic                                 bus_error_write;
  logic                                 bus_error_read;
  logic [`BCP_COUNTERS*COUNTER_W-1:0] counters;
  logic                                 event_pending;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bcp_regs_count dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .accepted         (accepted),
      .rejected         (rejected),
      .resort_drop      (resort_drop),
      .prompt_pair      (prompt_pair),
      .delayed_pair     (delayed_pair),
      .prompt_multiple  (prompt_multiple),
      .delayed_multiple (delayed_multiple),
      .prompt_truncated (prompt_truncated),
      .delayed_truncated(delayed_truncated),
      .delay_overflow   (delay_overflow),
      .out_of_range     (out_of_range),
      .saturated        (saturated),
      .list_lost        (list_lost),
      .bus_error_write  (bus_error_write),
      .bus_error_read   (bus_error_read),
      .counters         (counters),
      .event_pending    (event_pending)
  );

  initial begin
    int seed;
    string name;
    int percent;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_regs_count";
    process::self().srandom(seed);

    // no reset at first, so the counters start from random values
    rst_n = 1'b1;
    run_start = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 1000 == 0) percent = $urandom_range(0, 100);
      rst_n = $urandom_range(0, 9999) != 0;
      run_start = $urandom_range(0, 9999) == 0;
      {accepted, rejected, resort_drop, prompt_pair, delayed_pair, prompt_multiple} = 6'($urandom());
      {delayed_multiple, prompt_truncated, delayed_truncated, delay_overflow} = 4'($urandom());
      {out_of_range, list_lost, bus_error_write, bus_error_read} = 4'($urandom());
      saturated = $urandom_range(0, 99) < percent ? 8'($urandom()) : 8'd0;
    end
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
