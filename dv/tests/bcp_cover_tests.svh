// Reads of the histogram succeed and the writes of part of set 0 get an
// error on B. Only the words of the failed writes are left unchecked.
class bcp_test_hist_write_errors extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_write_errors");
    cycle_budget = 90_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    env.gen.random_percent = 30;
  endfunction

  task body();
    int unsigned read_errors;
    int unsigned write_errors;
    int unsigned failed_first;
    int unsigned failed;

    // SEPARATE mode keeps delays from subtracting, so a lost increment can
    // never turn into a saturation at zero and SATURATED stays exact.
    hist.enabled = 1;
    hist.separate = 1;
    random_geometry();
    hist.base = 32'h1000_0000 + 32'(8 * $urandom_range(1 << 16, 0));
    bcp_info(name, $sformatf("base %h, %0d radial bins, %0d ToF bins of %0d, %0d planes", hist.base,
                             hist.radial_bins, hist.tof_bins, hist.tof_bin_w, hist.num_planes));
    sb.load_settings();
    env.dram.error_resp = bcp_chance(50) ? 2'b10 : 2'b11;
    env.dram.add_write_error_range(hist.base, hist.set_bytes() / 2);
    read_errors = env.dram.read_errors;
    write_errors = env.dram.write_errors;
    failed_first = env.dram.failed_writes.size();
    env.write_expect(BCP_REG_IRQ_EN, 32'h20);

    sb.start_run();
    start_traffic(16_000);
    env.wait_cycle(env.last_run().start_cycle + 16_000);
    env.wait_cycles(64);
    sb.finish_run();
    env.dram.clear_error_ranges();
    env.dram.error_resp = 2'b10;

    // failed words
    sb.hist.loose_words.delete();
    for (int i = failed_first; i < env.dram.failed_writes.size(); i++) begin
      logic [31:0] addr;
      addr = env.dram.failed_writes[i];
      if (!hist.in_region(64'(addr)) || 64'(addr - hist.base) >= hist.set_bytes() / 2)
        bcp_error(name, $sformatf("error response for a write to %h, outside the error range",
                                  addr));
      sb.hist.loose_words[64'(addr)] = 1;
    end
    failed = env.dram.write_errors - write_errors;
    sb.check_run("write errors");

    if (failed == 0) bcp_error(name, "no histogram write met the error range");
    if (env.dram.read_errors != read_errors)
      bcp_error(name, $sformatf("%0d read errors from a write error range",
                                env.dram.read_errors - read_errors));
    if (sb.hist.words_loose == 0 || sb.hist.words_checked == 0)
      bcp_error(name, $sformatf("%0d words checked and %0d left loose", sb.hist.words_checked,
                                sb.hist.words_loose));
    bcp_info(name, $sformatf("%0d failed writes to %0d words", failed, sb.hist.loose_words.size()));

    // status, interrupt and counter
    env.read_expect(BCP_REG_BUS_ERRORS, failed);
    env.read_expect(BCP_REG_STATUS, 32'hC, 32'hF);
    env.read_expect(BCP_REG_IRQ_STATUS, 32'h21, 32'h21);
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with BUS_ERROR set and enabled");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);

    // a clean run clears STATUS.BUS_ERROR and is scored in full
    sb.hist.loose_words.delete();
    sb.load_settings();
    sb.start_run();
    env.read_expect(BCP_REG_STATUS, 32'h1, 32'hF);
    random_traffic(6_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("after write errors");
    env.read_expect(BCP_REG_STATUS, 32'h4, 32'hF);
    hist.enabled = 0;
  endtask
endclass

// Reset while the block drains a run stopped in mid-traffic, then a second
// run on new settings.
class bcp_test_reset_draining extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "reset_draining");
    cycle_budget = 100_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    env.allow_lost_singles = 1;
  endfunction

  function void check_quiet(string label);
    if (env.bus.cb.tready !== '0)
      bcp_error(name, $sformatf("%s: s_axis_tready %h in reset", label, env.bus.cb.tready));
    if (env.dram.vif.cb.awvalid !== 1'b0 || env.dram.vif.cb.wvalid !== 1'b0 ||
        env.dram.vif.cb.arvalid !== 1'b0 || env.dram.vif.cb.bready !== 1'b0 ||
        env.dram.vif.cb.rready !== 1'b0)
      bcp_error(name, $sformatf("%s: AXI valid or ready from the block in reset", label));
    if (env.apb.vif.cb.pready !== 1'b0) bcp_error(name, $sformatf("%s: PREADY in reset", label));
  endfunction

  task body();
    longint unsigned now;
    longint unsigned completed;
    logic [31:0] status;
    logic [31:0] data;
    bit slverr;
    logic [BCP_LANES-1:0] offered;
    logic [BCP_LANES-1:0] ready;
    bcp_run_record stopped;

    // first run, slow B responses so the drain lasts
    hist.enabled = 1;
    hist.separate = 1;
    sb.settings.list_size = 512;
    sb.tail_interval = 16;
    env.dram.response_gap_max = 40;
    sb.load_settings();
    env.write_expect(BCP_REG_IRQ_EN, 32'h3F);
    sb.start_run();
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + 8_000);
    env.load_links();
    env.enable_links();
    env.wait_cycle(now + 4_000);
    sb.stop_service();

    // RUN = 0, then reset as soon as STATUS shows the drain
    env.stop_run();
    stopped = env.last_run();
    env.read_reg(BCP_REG_STATUS, status, slverr);
    if (slverr || status[1:0] != `BCP_STATE_DRAINING || status[2])
      bcp_error(name, $sformatf("STATUS %h right after RUN = 0, expected DRAINING", status));
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b0;
    stopped.aborted = 1;

    // DONE waits for every B response, so an open transaction shows the drain
    // still in progress when the block takes the reset
    if (env.dram.idle())
      bcp_error(name, "no AXI transaction open as rst_n fell, so the drain may have ended");
    bcp_info(name, $sformatf("rst_n falls %0d cycles after RUN = 0 with AXI transactions open",
                             bcp_cycle() - stopped.stop_cycle));
    foreach (env.links[i])
      env.links[i].add_word(bcp_cycle() + 2,
                            bcp_heartbeat_word(50'((env.time_base + bcp_cycle()) << 10)));
    for (int cycle = 0; cycle < 6; cycle++) begin
      @(env.sys.cb);
      check_quiet($sformatf("cycle %0d of reset", cycle));
    end
    sb.forget_state();

    // the read's setup phase falls on the first edge after reset
    completed = 0;
    fork
      begin
        env.apb.read(BCP_REG_ID, data, slverr);
        completed = env.apb.last_cycle;
      end
    join_none
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b1;
    @(env.sys.cb);
    env.reset_release_cycle = bcp_cycle();
    offered = env.bus.cb.tvalid;
    ready = env.bus.cb.tready;
    wait (completed != 0);

    if (completed != env.reset_release_cycle + 1)
      bcp_error(name, $sformatf("the read set up at cycle %0d completed at cycle %0d",
                                env.reset_release_cycle, completed));
    if (slverr || data != BCP_ID_VALUE)
      bcp_error(name, $sformatf("ID read after reset gave %h, PSLVERR %0d", data, slverr));
    if (offered == 0) bcp_error(name, "no link word was offered in the first cycle after reset");
    if ((offered & ~ready) != 0)
      bcp_error(name, $sformatf("lanes %h offered a word in the first cycle after reset, ready %h",
                                offered, ready));

    // reset values
    env.read_expect(BCP_REG_RUN, 32'd0);
    env.read_expect(BCP_REG_STATUS, 32'd0);
    env.read_expect(BCP_REG_IRQ_STATUS, 32'd0);
    env.read_expect(BCP_REG_IRQ_EN, 32'd0);
    env.read_expect(BCP_REG_CONFIG, 32'h1);
    env.read_expect(BCP_REG_MODULE_EN, 32'h00FF_FFFF);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd100);
    env.read_expect(BCP_REG_COINC_WIN, 32'd262);
    env.read_expect(BCP_REG_DELAY_OFS, 32'd64);
    env.read_expect(BCP_REG_MIN_MOD_SEP, 32'd6);
    env.read_expect(BCP_REG_E_HI, 32'd4095);
    env.read_expect(BCP_REG_LIST_SIZE, 32'd4096);
    env.read_expect(BCP_REG_LIST_HEAD, 32'd0);
    env.read_expect(BCP_REG_LIST_TAIL, 32'd0);
    for (int i = 0; i < BCP_COUNTERS; i++) env.read_expect(bcp_counter_addr(i), 32'd0);
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, "irq high after reset");

    // second run on new settings, scored in full
    env.wait_links_idle(20_000);
    env.wait_cycles(100);
    env.dram.response_gap_max = 8;
    sb.settings.list_size = 4096;
    sb.settings.coinc_win = 200;
    sb.settings.delay_ofs = 96;
    sb.tail_interval = 64;
    random_geometry();
    scored_random_run(8_000, "after reset");
    if (hist.binned_prompts == 0) bcp_error(name, "no prompt reached the histogram after reset");
    hist.enabled = 0;
  endtask
endclass

// RUN = 0 while a silent lane holds the merge and the other lanes' words wait
// on their links, then a second run on the same lanes.
class bcp_test_drain_stalled_merge extends bcp_scored_test;
  protected bit drained;
  protected logic [BCP_LANES-1:0] held;

  function new(bcp_env env);
    super.new(env, "drain_stalled_merge");
    cycle_budget = 60_000;
  endfunction

  // The links overflow while the merge stands, which loses words in front of
  // the block and is outside the check. The rate is low enough that the span
  // wait comes long before a sorter fills.
  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    env.allow_lost_singles = 1;
  endfunction

  protected task watch_ready();
    while (!drained) begin
      logic [BCP_LANES-1:0] ready;
      logic [BCP_LANES-1:0] stalled;
      @(env.bus.cb);
      ready = env.bus.cb.tready;
      stalled = ~ready & ~held;
      if (stalled != 0)
        bcp_error(name, $sformatf("lanes %h lower tready again after their run word left", stalled));
      held &= ~ready;
    end
  endtask

  task body();
    longint unsigned now;
    longint unsigned silent_from;
    longint unsigned stop_at;
    logic [BCP_LANES-1:0] waiting;
    int silent;

    silent = $urandom_range(23, 0);
    sb.settings.link_timeout = $urandom_range(1, 0) ? 120 : 0;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    silent_from = $urandom_range(1, 0) ? now : now + $urandom_range(1_500, 500);
    stop_at = silent_from + $urandom_range(5_000, 600);
    env.links[silent].add_dead(silent_from, stop_at + 200);
    start_traffic(8_000);

    env.wait_cycle(stop_at);
    waiting = env.bus.cb.tvalid & ~env.bus.cb.tready;
    if (waiting == 0) bcp_error(name, "no lane waits on its link at RUN = 0");
    bcp_info(name, $sformatf("lane %0d silent from cycle %0d, RUN = 0 at cycle %0d, LINK_TIMEOUT %0d, lanes %h waiting",
                             silent, silent_from - now, stop_at - now, sb.settings.link_timeout, waiting));

    // A lane may keep tready low after RUN = 0 only until the run word in its
    // input register has left.
    env.stop_run();
    drained = 0;
    held = '1;
    fork
      watch_ready();
    join_none
    env.wait_done(200_000);
    drained = 1;
    sb.finish_drained();
    sb.check_run("stalled drain");
    if (sb.model.timeout_status != 0) bcp_error(name, "a lane was predicted to time out");

    // nothing of the first run may reach the second
    env.wait_links_idle(20_000);
    env.wait_cycles(100);
    sb.settings.link_timeout = 100;
    scored_random_run(4_000, "after the stalled drain");
  endtask
endclass

function automatic bcp_base_test bcp_create_cover_test(string name, bcp_env env);
  case (name)
    "hist_write_errors": begin
      bcp_test_hist_write_errors test = new(env);
      return test;
    end
    "reset_draining": begin
      bcp_test_reset_draining test = new(env);
      return test;
    end
    "drain_stalled_merge": begin
      bcp_test_drain_stalled_merge test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
