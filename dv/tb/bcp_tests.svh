class bcp_test_smoke_idle extends bcp_base_test;
  function new(bcp_env env);
    super.new(env);
    cycle_budget = 5_000;
  endfunction

  task body();
    // reset values
    env.read_expect(BCP_REG_ID, BCP_ID_VALUE);
    env.read_expect(BCP_REG_RUN, 32'd0);
    env.read_expect(BCP_REG_CONFIG, 32'h1);
    env.read_expect(BCP_REG_STATUS, 32'd0);
    env.read_expect(BCP_REG_IRQ_STATUS, 32'd0);
    env.read_expect(BCP_REG_MODULE_EN, 32'h00FF_FFFF);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd100);
    env.read_expect(BCP_REG_COINC_WIN, 32'd262);
    env.read_expect(BCP_REG_DELAY_OFS, 32'd64);
    env.read_expect(BCP_REG_MIN_MOD_SEP, 32'd6);
    env.read_expect(BCP_REG_E_HI, 32'd4095);
    env.read_expect(BCP_REG_LIST_SIZE, 32'd4096);
    env.read_expect(BCP_REG_SINGLES_IN, 32'd0);

    // a hole in the map
    env.read_expect(12'h05C, 32'd0, 32'd0, 1);

    env.wait_cycles(200);
    if (env.sys.cb.irq !== 1'b0) bcp_error("smoke_idle", "irq raised in an idle block");
    if (env.dram.write_bursts != 0 || env.dram.read_count != 0 || !env.dram.idle())
      bcp_error("smoke_idle", "AXI traffic from an idle block");
  endtask
endclass

// Traffic into an idle block, which takes and discards every word. Checks the
// link models and the monitor rather than the block.
class bcp_test_tb_links_idle extends bcp_base_test;
  function new(bcp_env env);
    super.new(env);
    cycle_budget = 40_000;
  endfunction

  function void configure();
    env.set_time_base((64'd1 << 22) - 10_000);
    env.gen.singles_rate = 20.0e6;
    env.gen.add_burst(5, 5_000, 6_000, 30.0e6);
  endfunction

  task body();
    longint unsigned now;
    int unsigned sent;
    now = bcp_cycle();
    env.gen.build_span(now + 100, now + 20_000);
    env.load_links();
    env.enable_links();
    env.wait_links_idle(30_000);
    env.wait_cycles(20);

    void'(env.monitor.check_link_rules(env.monitor.xfers));
    foreach (env.links[i]) begin
      if (env.links[i].sent_singles + env.links[i].sent_heartbeats != env.monitor.lane_words[i])
        bcp_error("tb_links_idle", $sformatf("lane %0d sent %0d words, monitor saw %0d", i,
                                             env.links[i].sent_singles +
                                                 env.links[i].sent_heartbeats,
                                             env.monitor.lane_words[i]));
      sent += env.links[i].sent_singles;
    end
    if (sent != env.gen.singles_made)
      bcp_error("tb_links_idle", $sformatf("%0d singles made, %0d sent", env.gen.singles_made, sent));
    bcp_info("tb_links_idle", env.gen.summary());
  endtask
endclass

function automatic bcp_base_test bcp_create_test(string name, bcp_env env);
  case (name)
    "smoke_idle": begin
      bcp_test_smoke_idle test = new(env);
      return test;
    end
    "tb_links_idle": begin
      bcp_test_tb_links_idle test = new(env);
      return test;
    end
    default: begin
      bcp_base_test test;
      test = bcp_create_scored_test(name, env);
      if (test == null) test = bcp_create_hist_test(name, env);
      if (test == null) test = bcp_create_closure_test(name, env);
      if (test == null) test = bcp_create_cover_test(name, env);
      if (test == null) test = bcp_create_feature_test(name, env);
      if (test == null) test = bcp_create_stall_test(name, env);
      if (test == null) test = bcp_create_gap_test(name, env);
      if (test == null) test = bcp_create_group_test(name, env);
      if (test == null) test = bcp_create_edge_test(name, env);
      if (test == null) test = bcp_create_flush_test(name, env);
      if (test == null) test = bcp_create_restart_test(name, env);
      return test;
    end
  endcase
endfunction
