// The scoreboard of a run whose RUN = 1 write the test drives on the bus
// itself. The two halves of start_run go before the write and at its edge.
class bcp_restart_scoreboard extends bcp_scoreboard;
  function new(bcp_env env);
    super.new(env);
  endfunction

  function void prepare_start();
    observed.delete();
    observed_failed.delete();
    gates.delete();
    unread.delete();
    beats_seen = env.dram.beats.size();
    head = tail;
    max_unread = 0;
    full_seen = 0;
    errors_at_start = env.dram.read_errors + env.dram.write_errors;
  endfunction

  task follow_start();
    foreach (holding[lane]) holding[lane] = 0;
    foreach (offering[lane]) offering[lane] = 0;
    leave_at.delete();
    offer_at.delete();
    if (!watching) begin
      watching = 1;
      fork
        watch_lanes();
      join_none
    end
    servicing = 1;
    service_stopped = 0;
    fork
      service_loop();
    join_none
  endtask
endclass

// A run with traffic is drained, and the next run starts at a chosen edge
// after the drain ends (X, the edge of DONE). Case A leaves every link silent
// until after X + 12 and changes gate inputs in the first cycles of the new
// run. Case B has lane 0 offer the seed single in the first cycle of the new
// run and writes RUN = 0 a few edges later. Every new run is scored in full.
//
// The drain end is placed by holding the B responses of the first run's last
// list bursts and answering the last one at a chosen edge r. The first run of
// the test measures X - r, from irq with only the DONE source enabled, and
// later runs write RUN = 1 from that figure and check X against irq again.
class bcp_test_run_restart_after_done extends bcp_release_test;
  localparam longint unsigned RELEASE_LEAD = 8;
  localparam longint unsigned SILENT_UNTIL = 12;
  localparam longint unsigned SETTLE_CYCLES = 300;

  bcp_restart_scoreboard restart_sb;
  bcp_axi_counter        axi;
  bit                    level[4];
  longint unsigned       done_lag;

  // outcome of the last placed writes
  bit                    placed_slverr[$];
  longint unsigned       placed_done;

  // runs that failed, for the summary
  string                 failed_runs[$];
  int unsigned           restarts;

  function new(bcp_env env);
    super.new(env, "run_restart_after_done");
    restart_sb = new(env);
    sb = restart_sb;
    hist = sb.hist.model;
    cycle_budget = 1_500_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    env.dram.ready_stall_percent = 0;
    env.dram.response_delay_percent = 0;
    env.dram.response_gap_max = 0;
    bcp_error_limit = 400;
  endfunction

  task toggle_gate(int index, longint unsigned cycle);
    level[index] = !level[index];
    env.gate.set_level(cycle, index, level[index]);
  endtask

  // A first run with generator traffic. Once the traffic has been taken, B
  // responses are held, and a gate word makes sure that a list burst is
  // issued after that.
  task first_run(longint unsigned cycles, logic [23:0] module_en);
    longint unsigned now;
    foreach (env.links[i]) env.links[i].heartbeats_on = 1;
    sb.settings.module_en = module_en;
    sb.load_settings();
    env.dram.response_delay_percent = 0;
    sb.start_run();
    now = bcp_cycle();
    start_traffic(cycles);
    env.wait_cycle(now + cycles);
    env.wait_links_idle(20_000);

    env.dram.response_delay_percent = 100;
    toggle_gate(3, bcp_cycle() + 4);
    env.wait_cycles(40);
    env.stop_run();
    env.enable_links('0);
  endtask

  // Answers the held B responses one at a time until the drain has issued
  // every list burst and exactly one awaits its response.
  task settle_drain(string label);
    longint unsigned aw_before;
    longint unsigned b_before;
    logic [31:0] status;
    forever begin
      aw_before = axi.aw[0];
      b_before = axi.b[0];
      sleep(SETTLE_CYCLES);
      if (axi.aw[0] != aw_before || axi.b[0] != b_before || axi.w_open) continue;
      if (axi.aw[0] == axi.b[0]) begin
        bcp_error(name, $sformatf("%s: no list burst left to hold the drain", label));
        return;
      end
      if (axi.aw[0] - axi.b[0] == 1) break;
      env.dram.response_delay_percent = 0;
      sleep(1);
      env.dram.response_delay_percent = 100;
    end

    // the drain may wait on that B response alone
    sb.read(BCP_REG_STATUS, status);
    if (status[2:0] != {1'b0, `BCP_STATE_DRAINING})
      bcp_error(name, $sformatf("%s: STATUS %h while a list burst awaits its B response", label,
                                status));
  endtask

  // DONE is the only enabled interrupt source, and irq follows IRQ_STATUS by
  // one cycle. The clocking block samples the level before each edge, so
  // irq is first seen high at X + 2.
  task watch_done(longint unsigned limit);
    forever begin
      @(env.sys.cb);
      if (env.sys.cb.irq === 1'b1) begin
        placed_done = bcp_cycle() - 2;
        return;
      end
      if (bcp_cycle() > limit) begin
        bcp_error(name, $sformatf("no DONE by cycle %0d", limit));
        placed_done = 0;
        return;
      end
    end
  endtask

  // Register writes driven on the bus, each completing at its edge. Accesses
  // two edges apart go back to back with PSEL held, which the APB driver
  // cannot do, because it leaves an idle cycle after every access. The
  // scoreboard's service loop must be paused.
  task placed_writes(longint unsigned edges[$], logic [11:0] addrs[$], logic [31:0] values[$]);
    virtual bcp_apb_if vif;
    vif = env.apb.vif;
    placed_slverr.delete();
    if (edges.size() == 0) return;
    if (edges[0] < bcp_cycle() + 3) bcp_fail($sformatf("write at edge %0d placed too late", edges[0]));
    while (bcp_cycle() < edges[0] - 2) @(vif.cb);
    foreach (edges[i]) begin
      bit slverr;
      if (i != 0 && edges[i] != edges[i-1] + 2) while (bcp_cycle() < edges[i] - 2) @(vif.cb);

      // setup, access
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= 1'b1;
      vif.cb.paddr <= addrs[i];
      vif.cb.pwdata <= values[i];
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      @(vif.cb);
      if (vif.cb.pready !== 1'b1 || bcp_cycle() != edges[i])
        bcp_fail($sformatf("write of %h to %h did not complete at edge %0d", values[i], addrs[i],
                           edges[i]));
      slverr = vif.cb.pslverr;
      placed_slverr.push_back(slverr);

      // run records as env.write_reg keeps them
      if (addrs[i] == BCP_REG_RUN && !slverr) begin
        if (values[i][0] && !env.running) begin
          void'(env.monitor.start_run(edges[i]));
          env.running = 1;
          restart_sb.follow_start();
        end else if (!values[i][0] && env.running) begin
          env.monitor.stop_run(edges[i]);
          env.running = 0;
        end
      end
      bcp_info("apb", $sformatf("placed write %h data %h at edge %0d%s", addrs[i], values[i],
                                edges[i], slverr ? " PSLVERR" : ""), 2);
      if (i + 1 == edges.size() || edges[i+1] != edges[i] + 2) begin
        vif.cb.psel <= 1'b0;
        vif.cb.penable <= 1'b0;
      end
    end
  endtask

  // Holds the drain until r, answers the last B response at r and issues the
  // writes. placed_done is X as irq shows it.
  task release_and_write(longint unsigned r, longint unsigned edges[$], logic [11:0] addrs[$],
                         logic [31:0] values[$]);
    fork
      begin
        sleep_until(r - 1);
        env.dram.response_delay_percent = 0;
      end
      watch_done(r + 2_000);
      placed_writes(edges, addrs, values);
    join
  endtask

  // clears DONE of the last drain and returns the release edge
  task arm_release(output longint unsigned r);
    sb.write(BCP_REG_IRQ_STATUS, 32'h1);
    env.wait_cycles(3);
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, "irq still high after DONE was cleared");
    sleep(1);
    r = bcp_cycle() + RELEASE_LEAD;
  endtask

  // The first drain sets the lag from the release to X, and its run is scored
  // in full after DONE.
  task calibrate();
    longint unsigned r;
    longint unsigned no_edges[$];
    logic [11:0] no_addrs[$];
    logic [31:0] no_values[$];
    first_run(2_000, 24'hFF_FFFF);
    settle_drain("first run");
    arm_release(r);
    release_and_write(r, no_edges, no_addrs, no_values);
    if (placed_done == 0) bcp_fail("the first drain never ended");
    done_lag = placed_done - r;
    bcp_info(name, $sformatf("drain ends %0d edges after the last B response is released", done_lag));
    env.read_expect(BCP_REG_STATUS, 32'h4, 32'h7);
    sb.finish_drained();
    sb.check_run("first run");
  endtask

  // Drives the restart S = X + after, with a poll write two edges earlier
  // while that edge is not after X, and any writes the case adds behind it.
  // Returns S.
  task restart(string label, int unsigned after, longint unsigned r, longint unsigned extra_edges[$],
               logic [11:0] extra_addrs[$], logic [31:0] extra_values[$],
               output longint unsigned start);
    longint unsigned done;
    longint unsigned edges[$];
    logic [11:0] addrs[$];
    logic [31:0] values[$];
    bit expected[$];
    bcp_run_record record;

    done = r + done_lag;
    start = done + after;
    if (start - 2 <= done) begin
      edges.push_back(start - 2);
      addrs.push_back(BCP_REG_RUN);
      values.push_back(32'd1);
      expected.push_back(1);
    end
    edges.push_back(start);
    addrs.push_back(BCP_REG_RUN);
    values.push_back(32'd1);
    expected.push_back(0);
    foreach (extra_edges[i]) begin
      edges.push_back(extra_edges[i]);
      addrs.push_back(extra_addrs[i]);
      values.push_back(extra_values[i]);
      expected.push_back(0);
    end

    sb.paused = 1;
    restart_sb.prepare_start();
    release_and_write(r, edges, addrs, values);
    restarts++;

    foreach (edges[i])
      if (placed_slverr[i] != expected[i])
        bcp_error(name, $sformatf("%s: write of %h to %h at X %s %0d got PSLVERR %0d, expected %0d",
                                  label, values[i], addrs[i], edges[i] < done ? "-" : "+",
                                  edges[i] < done ? done - edges[i] : edges[i] - done,
                                  placed_slverr[i], expected[i]));
    if (placed_done != done)
      bcp_error(name, $sformatf("%s: the drain ended at cycle %0d, %0d edges after the release, not %0d",
                                label, placed_done, longint'(placed_done) - longint'(r), done_lag));
    record = env.last_run();
    if (record == null || record.start_cycle != start)
      bcp_error(name, $sformatf("%s: the run did not start at cycle %0d", label, start));
    else
      bcp_info(name, $sformatf("%s: X at cycle %0d, RUN = 1 took effect at X + %0d", label,
                               placed_done, longint'(record.start_cycle) - longint'(placed_done)));
  endtask

  // the first transfers and the gate changes of the run, from X
  function void show_run(string label, longint unsigned done);
    bcp_run_record record;
    string text;
    record = env.last_run();
    text = $sformatf("%s: S = X + %0d, E = X + %0d, first transfers at X +", label,
                     record.start_cycle - done, record.stop_cycle - done);
    for (int i = 0; i < record.xfers.size() && i < 4; i++)
      text = {text, $sformatf(" %0d (lane %0d)", record.xfers[i].cycle - done, record.xfers[i].lane)};
    foreach (env.gate.edges[i])
      if (env.gate.edges[i].cycle + 1 > record.start_cycle && env.gate.edges[i].cycle < record.stop_cycle)
        text = {text, $sformatf(", input %0d sampled at X + %0d", env.gate.edges[i].index,
                                env.gate.edges[i].cycle + 1 - done)};
    bcp_info(name, text);
  endfunction

  // after a failed run the next one starts from reset
  task close_run(string label, int unsigned errors_before);
    if (bcp_error_count == errors_before) return;
    failed_runs.push_back(label);
    env.reset();
    sb.forget_state();
    sb.write(BCP_REG_IRQ_EN, 32'h1);
  endtask

  // Every link silent until after S + 11 (X + 12 for S = X + 1), gate changes
  // sampled at S + offset.
  task case_a(int unsigned after, int offsets[$]);
    string label;
    longint unsigned r;
    longint unsigned start;
    longint unsigned no_edges[$];
    logic [11:0] no_addrs[$];
    logic [31:0] no_values[$];
    int unsigned errors_before;
    label = $sformatf("case A, S = X + %0d, changes sampled at S +", after);
    foreach (offsets[i]) label = {label, $sformatf(" %0d", offsets[i])};
    errors_before = bcp_error_count;

    first_run(1_500, 24'hFF_FFFF);
    settle_drain(label);
    sb.finish_drained();
    arm_release(r);
    foreach (offsets[i]) toggle_gate(i, r + done_lag + after + longint'(offsets[i]) - 1);
    restart(label, after, r, no_edges, no_addrs, no_values, start);

    sleep_until(start + SILENT_UNTIL - 1);
    sb.paused = 0;
    start_traffic(1_500);
    env.wait_cycles(1_500);
    env.wait_links_idle(20_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run(label);
    show_run(label, placed_done);
    close_run(label, errors_before);
  endtask

  // Lane 0 offers its seed single in the first cycle of the run, RUN = 0
  // follows at S + stop.
  task case_b(int unsigned after, int unsigned stop, logic [23:0] module_en);
    string label;
    longint unsigned r;
    longint unsigned start;
    longint unsigned edges[$];
    logic [11:0] addrs[$];
    logic [31:0] values[$];
    bcp_single_t seed;
    logic [31:0] status;
    bit slverr;
    longint unsigned busy_at;
    longint unsigned idle_at;
    int unsigned errors_before;
    label = $sformatf("case B, S = X + %0d, RUN = 0 at S + %0d, MODULE_EN %h", after, stop, module_en);
    errors_before = bcp_error_count;

    first_run(600, module_en);
    settle_drain(label);
    sb.finish_drained();
    arm_release(r);
    start = r + done_lag + after;
    seed.time50 = 50'(((env.time_base + start) << 10) + $urandom_range(1023, 0));
    seed.module_id = 5'd0;
    seed.crystal = 8'($urandom_range(255, 0));
    seed.energy = 12'(1000 + $urandom_range(1000, 0));
    env.links[0].heartbeats_on = 0;
    env.links[0].enabled = 1;
    env.links[0].add_word(start, bcp_single_word(seed));
    edges.push_back(start + stop);
    addrs.push_back(BCP_REG_RUN);
    values.push_back(32'd0);
    restart(label, after, r, edges, addrs, values, start);

    // DONE lies after the setup edge of the last busy read and at or before
    // that of the first idle one
    busy_at = start + stop;
    idle_at = 0;
    while (idle_at == 0) begin
      env.read_reg(BCP_REG_STATUS, status, slverr);
      if (status[2:0] == 3'b100) idle_at = env.apb.last_cycle - 2;
      else busy_at = env.apb.last_cycle - 2;
      if (bcp_cycle() > start + 20_000) bcp_fail($sformatf("%s: no DONE", label));
    end
    bcp_info(name, $sformatf("%s: DONE between X + %0d and X + %0d", label,
                             longint'(busy_at) - longint'(placed_done) + 1,
                             longint'(idle_at) - longint'(placed_done)));
    sb.paused = 0;
    sb.finish_drained();
    sb.check_run(label);
    show_run(label, placed_done);
    env.links[0].enabled = 0;
    close_run(label, errors_before);
  endtask

  task body();
    axi = new(env.dram.vif);
    fork
      axi.run();
    join_none
    sb.write(BCP_REG_IRQ_EN, 32'h1);
    calibrate();

    case_b(1, 3, 24'h00_0001);
    case_a(1, '{1, 2, 3, 4});
    case_a(1, '{5, 6});
    case_a(2, '{1, 2, 3, 4});
    case_a(3, '{1, 2, 3, 4});
    case_a(4, '{1, 2, 3, 4});
    case_a(5, '{1, 2, 3, 4});
    case_a(6, '{1, 2, 3, 4});
    case_a(12, '{1, 2, 3, 4});
    case_a(40, '{1, 2, 3, 4});
    for (int unsigned after = 1; after <= 6; after++)
      for (int unsigned stop = 2; stop <= 8; stop++)
        case_b(after, stop, (after + stop) % 2 == 0 ? 24'h00_0001 : 24'hFF_FFFF);

    bcp_info(name, $sformatf("%0d restarts, %0d with errors", restarts, failed_runs.size()));
    foreach (failed_runs[i]) bcp_info(name, {"failed: ", failed_runs[i]});
  endtask
endclass

function automatic bcp_base_test bcp_create_restart_test(string name, bcp_env env);
  case (name)
    "run_restart_after_done": begin
      bcp_test_run_restart_after_done test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
