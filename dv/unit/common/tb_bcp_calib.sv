`include "bcp_defs.vh"

interface calib_if (
    input logic clk
);
  logic                        rst_n;
  logic [`BCP_RUN_STATE_W-1:0] run_state;
  logic [   `BCP_ENERGY_W-1:0] e_lo;
  logic [   `BCP_ENERGY_W-1:0] e_hi;
  logic                        s_valid;
  logic [   `BCP_SINGLE_W-1:0] s_single;
  logic                        s_ready;
  logic [     `BCP_TIME_W-1:0] s_bound;
  logic                        s_bound_valid;
  logic                        s_closed;
  logic                        m_valid;
  logic [   `BCP_SINGLE_W-1:0] m_single;
  logic                        m_ready;
  logic [     `BCP_TIME_W-1:0] m_bound;
  logic                        m_bound_valid;
  logic                        m_closed;
  logic                        cal_request;
  logic                        cal_write;
  logic [    `BCP_GXTAL_W-1:0] cal_addr;
  logic [                25:0] cal_wdata;
  logic                        cal_done;
  logic [                25:0] cal_rdata;
  logic                        accepted;
  logic                        rejected;
  logic                        resort_drop;
endinterface

module tb_bcp_calib;

  parameter int SINGLES = 4000;
  parameter int CRYSTALS = 64;
  parameter int CYCLES = 400000;

  localparam int TIME_W = `BCP_TIME_W;
  localparam int ENERGY_W = `BCP_ENERGY_W;
  localparam int GXTAL_W = `BCP_GXTAL_W;
  localparam int GAIN_W = 16;
  localparam int OFFSET_W = 10;
  localparam int GAIN_SHIFT = 14;

  typedef virtual calib_if calib_vif;

  typedef struct {
    logic [TIME_W-1:0]   time_value;
    logic [GXTAL_W-1:0]  gxtal;
    logic [ENERGY_W-1:0] energy;
  } single_t;

  class calib_test;
    calib_vif                vif;
    string                   name;
    int                      cycles;

    logic     [  GAIN_W-1:0] gain       [CRYSTALS];
    logic     [OFFSET_W-1:0] offset     [CRYSTALS];
    single_t                 sent       [       $];
    single_t                 expected   [       $];
    int                      received;
    int                      stalls;
    int                      held_takes;

    function new(calib_vif vif, string name, int cycles);
      this.vif    = vif;
      this.name   = name;
      this.cycles = cycles;
    endfunction

    function single_t calibrate(single_t single);
      single_t                       result;
      logic    [ENERGY_W+GAIN_W-1:0] product;
      int                            index;
      index = int'(single.gxtal);
      product = {{GAIN_W{1'b0}}, single.energy} * {{ENERGY_W{1'b0}}, gain[index]};
      product = product >> GAIN_SHIFT;
      result.gxtal = single.gxtal;
      result.energy = (product >= (1 << ENERGY_W)) ? '1 : product[ENERGY_W-1:0];
      result.time_value = single.time_value +
          {{(TIME_W - OFFSET_W) {offset[index][OFFSET_W-1]}}, offset[index]};
      return result;
    endfunction

    task automatic reset();
      vif.rst_n = 1'b0;
      vif.run_state = `BCP_STATE_IDLE;
      vif.e_lo = '0;
      vif.e_hi = '1;
      vif.s_valid = 1'b0;
      vif.s_single = '0;
      vif.s_bound = '0;
      vif.s_bound_valid = 1'b0;
      vif.s_closed = 1'b0;
      vif.m_ready = 1'b0;
      vif.cal_request = 1'b0;
      vif.cal_write = 1'b0;
      vif.cal_addr = '0;
      vif.cal_wdata = '0;
      repeat (4) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (2) @(negedge vif.clk);
    endtask

    task automatic table_access(bit write, int address, logic [25:0] data);
      vif.cal_request = 1'b1;
      vif.cal_write = write;
      vif.cal_addr = GXTAL_W'(address);
      vif.cal_wdata = data;
      do @(negedge vif.clk); while (!vif.cal_done);
      if (!write && vif.cal_rdata !== data)
        $fatal(1, "table entry %0d reads %h, written %h", address, vif.cal_rdata, data);
      @(negedge vif.clk);
      vif.cal_request = 1'b0;
      @(negedge vif.clk);
    endtask

    // Gains lie between 0.5 and 1.5 so that neighbouring crystals differ, and
    // offsets span the whole signed field.
    task automatic load_table();
      for (int i = 0; i < CRYSTALS; i++) begin
        gain[i]   = GAIN_W'($urandom_range(24576, 8192));
        offset[i] = OFFSET_W'($urandom);
        table_access(1'b1, i, {offset[i], gain[i]});
      end
      for (int i = 0; i < CRYSTALS; i++) table_access(1'b0, i, {offset[i], gain[i]});
    endtask

    // Singles are spaced by more than the offset range, so calibration keeps
    // their order and the re-sort neither reorders nor drops any.
    function void make_singles();
      logic [TIME_W-1:0] time_value;
      time_value = TIME_W'(20000);
      for (int i = 0; i < SINGLES; i++) begin
        single_t single;
        time_value = time_value + TIME_W'($urandom_range(3000, 1100));
        single.time_value = time_value;
        single.gxtal = GXTAL_W'($urandom_range(CRYSTALS - 1, 0));
        single.energy = ENERGY_W'($urandom);
        sent.push_back(single);
        expected.push_back(calibrate(single));
      end
    endfunction

    task automatic drive();
      bit taken;
      foreach (sent[i]) begin
        while ($urandom_range(9, 0) == 0) @(negedge vif.clk);
        vif.s_valid  = 1'b1;
        vif.s_single = {sent[i].time_value, sent[i].gxtal, sent[i].energy};
        do begin
          #1;
          taken = vif.s_ready;
          @(negedge vif.clk);
        end while (!taken);
        vif.s_valid = 1'b0;
        vif.s_bound = sent[i].time_value;
        vif.s_bound_valid = 1'b1;
      end
      vif.s_closed = 1'b1;
    endtask

    // Ready comes in short bursts to keep the re-sort full, which stalls the
    // pipeline in the cycle after a take.
    task automatic sink();
      bit took;
      bit stall;
      took = 1'b0;
      forever begin
        @(negedge vif.clk);
        vif.m_ready = ($urandom_range(3, 0) == 0);
        #1;
        if (vif.rejected) $fatal(1, "single rejected with the window open");
        if (vif.resort_drop) $fatal(1, "single dropped with singles in order");
        stall = !vif.s_ready && !vif.m_ready;
        if (stall) stalls++;
        if (took && stall) held_takes++;
        took = vif.s_valid && vif.s_ready;
        if (vif.m_valid && vif.m_ready) begin
          single_t single;
          single_t model;
          single = '{
              time_value: vif.m_single[`BCP_SINGLE_TIME],
              gxtal: vif.m_single[`BCP_SINGLE_GXTAL],
              energy: vif.m_single[`BCP_SINGLE_ENERGY]
          };
          if (expected.size() == 0) $fatal(1, "output single %0d not sent", received);
          model = expected.pop_front();
          if (single != model)
            $fatal(
                1,
                "single %0d: time %0d crystal %0d energy %0d, expected time %0d crystal %0d energy %0d",
                received,
                single.time_value,
                single.gxtal,
                single.energy,
                model.time_value,
                model.gxtal,
                model.energy
            );
          received++;
        end
      end
    endtask

    task automatic run();
      reset();
      load_table();
      make_singles();
      vif.run_state = `BCP_STATE_RUNNING;
      @(negedge vif.clk);

      fork
        drive();
        sink();
      join_none

      fork
        begin
          wait (received == SINGLES && vif.m_closed);
        end
        begin
          repeat (cycles) @(posedge vif.clk);
          $fatal(1, "watchdog: %0d of %0d singles out", received, SINGLES);
        end
      join_any
      disable fork;

      if (held_takes < 50) $fatal(1, "weak traffic: %0d takes held by a stall", held_takes);
      $display("%0d singles, %0d stall cycles, %0d takes held by a stall", received, stalls,
               held_takes);
    endtask
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  calib_if bus (.clk(clk));

  bcp_calib dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .run_state    (bus.run_state),
      .e_lo         (bus.e_lo),
      .e_hi         (bus.e_hi),
      .s_valid      (bus.s_valid),
      .s_single     (bus.s_single),
      .s_ready      (bus.s_ready),
      .s_bound      (bus.s_bound),
      .s_bound_valid(bus.s_bound_valid),
      .s_closed     (bus.s_closed),
      .m_valid      (bus.m_valid),
      .m_single     (bus.m_single),
      .m_ready      (bus.m_ready),
      .m_bound      (bus.m_bound),
      .m_bound_valid(bus.m_bound_valid),
      .m_closed     (bus.m_closed),
      .cal_request  (bus.cal_request),
      .cal_write    (bus.cal_write),
      .cal_addr     (bus.cal_addr),
      .cal_wdata    (bus.cal_wdata),
      .cal_done     (bus.cal_done),
      .cal_rdata    (bus.cal_rdata),
      .accepted     (bus.accepted),
      .rejected     (bus.rejected),
      .resort_drop  (bus.resort_drop)
  );

  initial begin
    calib_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_calib";
    process::self().srandom(seed);

    test = new(bus, name, CYCLES);
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
