class bcp_env;
  virtual bcp_sys_if sys;
  virtual bcp_link_bus_if bus;

  bcp_link_model links[BCP_LANES];
  bcp_link_monitor monitor;
  bcp_dram_model dram;
  bcp_apb_driver apb;
  bcp_gate_driver gate;
  bcp_watchdog watchdog;
  bcp_singles_gen gen;

  longint unsigned time_base = 0;
  bit allow_lost_singles = 0;
  longint unsigned reset_release_cycle;

  // the block's run state as far as the register writes tell
  bit running;

  protected bit started;

  function new(virtual bcp_sys_if sys, virtual bcp_link_bus_if bus, virtual bcp_axi_if axi,
               virtual bcp_apb_if apb_vif, virtual bcp_gate_if gate_vif);
    this.sys = sys;
    this.bus = bus;
    foreach (links[i]) links[i] = new(i);
    monitor = new(bus);
    dram = new(axi);
    apb = new(apb_vif);
    gate = new(gate_vif);
    watchdog = new();
    gen = new();
  endfunction

  // detector coarse time at cycle 0, for the links and the generator
  function void set_time_base(longint unsigned base);
    time_base = base;
    gen.time_base = base;
    foreach (links[i]) links[i].time_base = base;
  endfunction

  task start();
    if (started) return;
    started = 1;
    fork
      step_links();
      monitor.run();
      dram.run();
      gate.run();
      watchdog.run();
    join_none
  endtask

  // One process steps every link and drives the 24 lanes as one bus, since
  // each clocking block and each waiting process costs Verilator time in
  // every cycle.
  protected task step_links();
    logic [BCP_LANES*64-1:0] tdata;
    logic [BCP_LANES*8-1:0] tuser;
    logic [BCP_LANES-1:0] tvalid;
    logic [BCP_LANES*64-1:0] driven_tdata;
    logic [BCP_LANES*8-1:0] driven_tuser;
    logic [BCP_LANES-1:0] driven_tvalid;
    driven_tdata = bus.tdata;
    driven_tuser = bus.tuser;
    driven_tvalid = bus.tvalid;
    forever begin
      longint unsigned cycle;
      logic [BCP_LANES-1:0] tready;
      @(bus.cb);
      cycle = bcp_cycle();
      tready = bus.cb.tready;
      foreach (links[i]) begin
        links[i].step(cycle, tready[i]);
        tvalid[i] = links[i].out_valid;
        tdata[64*i+:64] = links[i].out_word[63:0];
        tuser[8*i+:8] = links[i].out_word[71:64];
      end
      if (tvalid != driven_tvalid) bus.cb.tvalid <= tvalid;
      if (tdata != driven_tdata) bus.cb.tdata <= tdata;
      if (tuser != driven_tuser) bus.cb.tuser <= tuser;
      driven_tvalid = tvalid;
      driven_tdata = tdata;
      driven_tuser = tuser;
    end
  endtask

  task reset(int unsigned cycles = 8);
    @(sys.cb);
    sys.cb.rst_n <= 1'b0;
    if (running) monitor.stop_run(bcp_cycle(), 1);
    running = 0;
    repeat (cycles) @(sys.cb);
    sys.cb.rst_n <= 1'b1;
    @(sys.cb);
    reset_release_cycle = bcp_cycle();
  endtask

  task wait_cycles(longint unsigned cycles);
    for (longint unsigned i = 0; i < cycles; i++) @(sys.cb);
  endtask

  task wait_cycle(longint unsigned cycle);
    while (bcp_cycle() < cycle) @(sys.cb);
  endtask

  function void enable_links(logic [BCP_LANES-1:0] lanes = '1);
    foreach (links[i]) links[i].enabled = lanes[i];
  endfunction

  // hands the generated singles to the links and empties the generator
  function void load_links();
    foreach (links[i]) begin
      links[i].load(gen.singles[i]);
      gen.singles[i].delete();
    end
  endfunction

  function bit links_idle();
    foreach (links[i]) if (!links[i].idle()) return 0;
    return 1;
  endfunction

  // Poll in every cycle. An idle link makes a heartbeat every 16 cycles that
  // waits one cycle in its buffer, so a poll every 16 cycles can meet it each
  // time and never see the links idle.
  task wait_links_idle(longint unsigned max_cycles = 1_000_000);
    longint unsigned limit;
    limit = bcp_cycle() + max_cycles;
    while (!links_idle()) begin
      if (bcp_cycle() >= limit) begin
        foreach (links[i]) if (!links[i].idle()) bcp_info("env", links[i].summary());
        bcp_fail("links still hold words");
      end
      @(sys.cb);
    end
  endtask

  // registers; RUN writes open and close the run records
  task write_reg(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    apb.write(addr, data, slverr);
    if (addr == BCP_REG_RUN && !slverr) begin
      if (data[0] && !running) begin
        void'(monitor.start_run(apb.last_cycle));
        running = 1;
        bcp_info("env", $sformatf("run %0d started", monitor.runs.size() - 1));
      end else if (!data[0] && running) begin
        monitor.stop_run(apb.last_cycle);
        running = 0;
        bcp_info("env", $sformatf("run %0d drain started", monitor.runs.size() - 1));
      end
    end
  endtask

  task read_reg(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    apb.read(addr, data, slverr);
  endtask

  task write_expect(logic [11:0] addr, logic [31:0] data, bit expect_slverr = 0);
    bit slverr;
    write_reg(addr, data, slverr);
    if (slverr != expect_slverr)
      bcp_error("env", $sformatf("write %h to %h: PSLVERR %0d, expected %0d", data, addr, slverr,
                                 expect_slverr));
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                   bit expect_slverr = 0);
    logic [31:0] data;
    bit slverr;
    read_reg(addr, data, slverr);
    if (slverr != expect_slverr)
      bcp_error("env", $sformatf("read of %h: PSLVERR %0d, expected %0d", addr, slverr,
                                 expect_slverr));
    else if (!slverr && (data & mask) != (expected & mask))
      bcp_error("env", $sformatf("read of %h gave %h, expected %h (mask %h)", addr, data, expected,
                                 mask));
  endtask

  // bits 31..1 of RUN are reserved, so a test may set them
  task start_run(logic [31:0] value = 32'd1);
    write_expect(BCP_REG_RUN, value);
  endtask

  task stop_run(logic [31:0] value = 32'd0);
    write_expect(BCP_REG_RUN, value);
  endtask

  // polls STATUS until the drain has ended with DONE
  task wait_done(longint unsigned max_cycles = 1_000_000, int unsigned poll = 32);
    logic [31:0] status;
    bit slverr;
    longint unsigned limit;
    limit = bcp_cycle() + max_cycles;
    forever begin
      read_reg(BCP_REG_STATUS, status, slverr);
      if (!slverr && status[1:0] == `BCP_STATE_IDLE && status[2]) begin
        // DONE waits for every burst and B response, so the memory side is quiet
        if (!dram.idle()) bcp_fail("DONE while AXI transactions are still open");
        break;
      end
      if (bcp_cycle() >= limit) bcp_fail($sformatf("no DONE after %0d cycles", max_cycles));
      wait_cycles(64'(poll));
    end
  endtask

  function bcp_run_record last_run();
    return monitor.current_run();
  endfunction

  // Every list burst runs to its 128-byte boundary, except the last one of a
  // drain, which takes the words left once the coincidence unit has finished.
  // A request belongs to the run whose RUN = 1 edge came last before it was
  // first seen. A short burst is allowed only after that run's RUN = 0 edge,
  // and no burst of the run may follow it.
  function void check_list_bursts();
    int run;
    int short_at;
    run = -1;
    short_at = -1;
    foreach (dram.list_requests[i]) begin
      bcp_dram_request_t request;
      int unsigned room;
      request = dram.list_requests[i];
      while (run + 1 < monitor.runs.size() && monitor.runs[run+1].start_cycle < request.first_cycle) begin
        run++;
        short_at = -1;
      end
      if (short_at >= 0)
        bcp_error("list bursts", $sformatf(
                  "burst of %0d beats at %h, first seen at cycle %0d, follows the short burst of %0d beats at %h in the drain of run %0d",
                  request.len + 1, request.addr, request.first_cycle,
                  dram.list_requests[short_at].len + 1, dram.list_requests[short_at].addr, run));
      room = (128 - int'(request.addr[6:0])) / 8;
      if (request.len + 1 >= room) continue;
      if (run < 0)
        bcp_error("list bursts", $sformatf("burst of %0d beats at %h, first seen at cycle %0d, before any run",
                                           request.len + 1, request.addr, request.first_cycle));
      else if (!monitor.runs[run].stopped || request.first_cycle <= monitor.runs[run].stop_cycle)
        bcp_error("list bursts", $sformatf(
                  "burst of %0d beats at %h, %0d short of its 128-byte boundary, first seen at cycle %0d while run %0d was running",
                  request.len + 1, request.addr, room - request.len - 1, request.first_cycle, run));
      short_at = i;
    end
  endfunction

  // end-of-test checks shared by every test
  function void check();
    int unsigned lost;
    lost = 0;
    foreach (links[i]) begin
      lost += links[i].lost_singles;
      if (links[i].lost_singles != 0) bcp_info("env", links[i].summary());
    end
    if (lost != 0 && !allow_lost_singles)
      bcp_error("env", $sformatf("%0d singles lost in full link buffers", lost));
    check_list_bursts();
  endfunction

  function void finish();
    check();
    if (bcp_error_count != 0) bcp_fail($sformatf("%0d errors", bcp_error_count));
    $display("TEST %s PASSED", bcp_test_name);
    $finish;
  endfunction
endclass

class bcp_base_test;
  bcp_env env;
  longint unsigned cycle_budget = 100_000;

  function new(bcp_env env);
    this.env = env;
  endfunction

  // knobs that must be set before the models start
  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  virtual function void check();
  endfunction

  task run();
    configure();
    env.watchdog.budget = cycle_budget;
    env.start();
    env.reset();
    body();
    check();
    env.finish();
  endtask
endclass
