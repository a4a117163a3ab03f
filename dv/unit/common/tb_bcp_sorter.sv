interface sorter_if #(
    parameter int DEPTH  = 8,
    parameter int KEY_W  = 18,
    parameter int DATA_W = 32
) (
    input logic clk
);
  logic                       rst_n;
  logic                       clear;
  logic                       insert_valid;
  logic [          KEY_W-1:0] insert_key;
  logic [         DATA_W-1:0] insert_data;
  logic                       pop;
  logic [          KEY_W-1:0] head_key;
  logic [         DATA_W-1:0] head_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic                       empty;
  logic                       full;
endinterface

module tb_bcp_sorter;

  parameter int DEPTH = 8;
  parameter int KEY_W = 18;
  parameter int DATA_W = 24;
  parameter int TIES = 0;
  parameter int CYCLES = 40000;

  typedef virtual sorter_if #(DEPTH, KEY_W, DATA_W) sorter_vif;

  // reference queue, kept in key order
  class sorter_model;
    typedef struct {
      logic [KEY_W-1:0]  key;
      logic [DATA_W-1:0] data;
    } entry_t;

    entry_t entries[$];

    static function bit earlier(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
      logic [KEY_W-1:0] distance;
      distance = b - a;
      return (distance != '0) && !distance[KEY_W-1];
    endfunction

    function void insert(logic [KEY_W-1:0] key, logic [DATA_W-1:0] data);
      int position;
      position = entries.size();
      for (int i = 0; i < entries.size(); i++) begin
        if (earlier(key, entries[i].key)) begin
          position = i;
          break;
        end
      end
      entries.insert(position, '{key: key, data: data});
    endfunction
  endclass

  class sorter_test;
    sorter_vif                vif;
    sorter_model              model;
    string                    name;
    int                       cycles;
    logic        [ KEY_W-1:0] time_base;
    logic        [DATA_W-1:0] serial;
    int                       insert_percent;
    int                       pop_percent;
    int                       spread;
    int                       step;
    int                       inserts;
    int                       pops;
    int                       full_cycles;

    function new(sorter_vif vif, string name, int cycles);
      this.vif = vif;
      this.name = name;
      this.cycles = cycles;
      model = new();
    endfunction

    // Live keys must stay within half the key range for the order to be
    // defined, so the base only moves on inserts and the spread is bounded.
    function void pick_phase();
      int spread_limit;
      spread_limit = 1 << (KEY_W - 3);
      insert_percent = $urandom_range(20, 90);
      pop_percent = $urandom_range(20, 90);
      case ($urandom_range(
          0, 2
      ))
        0: spread = 3;
        1: spread = spread_limit / 16;
        default: spread = spread_limit;
      endcase
      step = (spread_limit / DEPTH > 0) ? $urandom_range(0, spread_limit / DEPTH) : 0;
      // mostly equal keys, to check that ties leave in arrival order
      if (TIES != 0) begin
        spread = $urandom_range(0, 1);
        step   = $urandom_range(0, 1);
      end
    endfunction

    task reset();
      vif.rst_n <= 1'b0;
      vif.clear <= 1'b0;
      vif.insert_valid <= 1'b0;
      vif.pop <= 1'b0;
      vif.insert_key <= '0;
      vif.insert_data <= '0;
      repeat (3) @(negedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    function void check();
      if (int'(vif.count) != model.entries.size())
        $fatal(1, "count %0d, expected %0d", vif.count, model.entries.size());
      if (vif.empty != (model.entries.size() == 0)) $fatal(1, "empty is %0b", vif.empty);
      if (vif.full != (model.entries.size() == DEPTH)) $fatal(1, "full is %0b", vif.full);
      if (model.entries.size() != 0) begin
        if (vif.head_key != model.entries[0].key || vif.head_data != model.entries[0].data)
          $fatal(
              1,
              "head %0h/%0h, expected %0h/%0h",
              vif.head_key,
              vif.head_data,
              model.entries[0].key,
              model.entries[0].data
          );
      end
    endfunction

    function void drive();
      bit do_clear;
      bit do_pop;
      bit do_insert;
      logic [KEY_W-1:0] key;

      do_clear = ($urandom_range(0, 999) == 0);
      do_pop = (model.entries.size() != 0) && ($urandom_range(0, 99) < pop_percent);
      do_insert = ($urandom_range(0, 99) < insert_percent);
      if (model.entries.size() == DEPTH && !do_pop) do_insert = 1'b0;

      key = time_base + KEY_W'($urandom_range(0, spread));
      vif.clear <= do_clear;
      vif.pop <= do_pop;
      vif.insert_valid <= do_insert;
      vif.insert_key <= key;
      vif.insert_data <= serial;

      if (do_pop) begin
        void'(model.entries.pop_front());
        pops++;
      end
      if (do_insert) begin
        model.insert(key, serial);
        time_base += KEY_W'($urandom_range(0, step));
        serial++;
        inserts++;
      end
      if (do_clear) model.entries.delete();
      if (model.entries.size() == DEPTH) full_cycles++;
    endfunction

    task run();
      time_base = KEY_W'($urandom());
      serial = '0;
      reset();
      for (int cycle = 0; cycle < cycles; cycle++) begin
        if (cycle % 1000 == 0) pick_phase();
        @(negedge vif.clk);
        check();
        drive();
      end
      @(negedge vif.clk);
      check();
      if (inserts < cycles / 10 || pops < cycles / 10 || full_cycles == 0)
        $fatal(1, "weak traffic: %0d inserts, %0d pops, %0d full", inserts, pops, full_cycles);
      $display("%0d inserts, %0d pops, %0d cycles full", inserts, pops, full_cycles);
    endtask
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sorter_if #(DEPTH, KEY_W, DATA_W) bus (.clk(clk));

  bcp_sorter #(
      .DEPTH (DEPTH),
      .KEY_W (KEY_W),
      .DATA_W(DATA_W)
  ) dut (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .clear       (bus.clear),
      .insert_valid(bus.insert_valid),
      .insert_key  (bus.insert_key),
      .insert_data (bus.insert_data),
      .pop         (bus.pop),
      .head_key    (bus.head_key),
      .head_data   (bus.head_data),
      .count       (bus.count),
      .empty       (bus.empty),
      .full        (bus.full)
  );

  initial begin
    sorter_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_sorter";
    process::self().srandom(seed);

    test = new(bus, name, CYCLES);
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
