// KILL_MULTIPLES and MAX_ENERGY at the prompt and delayed window edges, with
// followers that the fan excludes at exactly W and singles one LSB outside,
// then repeat hits at exactly W and W + 1.
class bcp_test_policy_edges extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "policy_edges");
    cycle_budget = 60_000;
  endfunction

  task body();
    play_cases('{"policy_edge_kill", "policy_edge_max", "repeat_edge", "repeat_edge_kill"});
  endtask
endclass

// Singles whose time differences are multiples of 2^16 LSB plus less than W,
// at DELAY_OFS 64 (D = 2^16 LSB) and 128, against windows and repeat hits
// compared on fewer time bits than the full difference needs, then delayed
// windows that start after the 32-bit time wraps.
class bcp_test_time_aliases extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "time_aliases");
    cycle_budget = 40_000;
  endfunction

  task body();
    play_cases('{"narrow_alias_64", "narrow_alias_128", "delayed_wrap"});
  endtask
endclass

// RUN = 1 and RUN = 0 written while the four links of one group offer a word
// in most cycles, one run for each of eight write cycles. The access just
// before RUN = 1 sets a new COINC_WIN, which the run must use, and the access
// just after it tries another, which must get PSLVERR. Each run is scored in
// full by the model, which counts a transfer in the run when it completes
// after the edge of RUN = 1 and no later than the edge of RUN = 0.
class bcp_test_run_edge_sweep extends bcp_group_test;
  localparam int RUNS = 8;

  // group transfers at the edge of the write and at the edge after it
  int unsigned start_hits[2];
  int unsigned stop_hits[2];

  function new(bcp_env env);
    super.new(env, "run_edge_sweep");
    cycle_budget = 120_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
  endfunction

  function void count_edge(longint unsigned write_cycle, ref int unsigned hits[2]);
    bit seen[2];
    seen = '{0, 0};
    for (int i = env.monitor.xfers.size() - 1; i >= 0; i--) begin
      bcp_link_xfer_t xfer;
      xfer = env.monitor.xfers[i];
      if (xfer.cycle < write_cycle) break;
      if (xfer.lane / 4 != group || xfer.cycle > write_cycle + 1) continue;
      seen[xfer.cycle - write_cycle] = 1;
    end
    foreach (seen[i]) hits[i] += seen[i];
  endfunction

  task body();
    int unsigned windows[2];
    windows = '{262, 300};
    group = $urandom_range(5, 0);
    bcp_info(name, $sformatf("group %0d bursts", group));

    for (int run = 0; run < RUNS; run++) begin
      longint unsigned now;
      bcp_run_record record;

      sb.settings.coinc_win = windows[run % 2];
      sb.load_settings();
      sb.mark_links();
      now = bcp_cycle();
      for (int lane = 4 * group; lane < 4 * group + 4; lane++)
        env.gen.add_burst(lane, now + 100, now + 1_100, 8.0e6);
      start_traffic(1_200);

      // run start between two register writes
      env.wait_cycle(now + 300 + run);
      sb.settings.coinc_win = windows[(run + 1) % 2];
      env.write_expect(BCP_REG_COINC_WIN, sb.settings.coinc_win);
      sb.start_run();
      env.write_expect(BCP_REG_COINC_WIN, windows[run % 2], 1);
      env.read_expect(BCP_REG_COINC_WIN, sb.settings.coinc_win);

      // Software stays off the bus before RUN = 0, so that the write lands
      // in the cycle asked for.
      env.wait_cycle(now + 700);
      sb.paused = 1;
      env.wait_cycle(now + 800 + run);
      env.stop_run();
      sb.paused = 0;

      env.wait_links_idle(4_000);
      env.wait_done(40_000);
      sb.finish_drained();
      sb.check_run($sformatf("run %0d, W %0d", run, sb.settings.coinc_win));
      void'(sb.account_links(1));
      record = env.last_run();
      count_edge(record.start_cycle, start_hits);
      count_edge(record.stop_cycle, stop_hits);
    end

    bcp_info(name, $sformatf("group transfers at RUN = 1 in %0d runs and one edge later in %0d, at RUN = 0 in %0d and one edge later in %0d",
                             start_hits[0], start_hits[1], stop_hits[0], stop_hits[1]));
    if (start_hits[0] == 0 || stop_hits[0] == 0 || stop_hits[1] == 0)
      bcp_error(name, "the sweep never met a group transfer at one of the run edges");
    expect_links_whole('1);
  endtask
endclass

// Directed pairs at the limits of RADIAL_BINS, TOF_BINS and TOF_BIN_W, one
// run a geometry, and a last run in SEPARATE mode whose delayed pairs on ring
// pair 255 take the highest plane index of set 1 at an address that wraps
// past 2^32. Each pair's radial position and ToF bin are worked by hand from
// the specification, checked against the histogram model, and the bins in
// memory against the model.
class bcp_test_tof_radial_limits extends bcp_hist_test;
  typedef struct {
    int module_x;
    int column_x;
    int module_y;
    int column_y;
    int dt_s;
    int radial;
    int tof;
    int row;
    bit delayed;
  } probe_t;

  typedef struct {
    int          radial_bins;
    int          tof_bins;
    int          tof_bin_w;
    bit          separate;
    logic [31:0] base;
    probe_t      probes[$];
  } geometry_t;

  function new(bcp_env env);
    super.new(env, "tof_radial_limits");
    cycle_budget = 80_000;
  endfunction

  // Module 0 against module 12 puts module 12 first in sinogram order, with
  // r = column_y - column_x + RADIAL_BINS / 2 and dt_s = t(module 0) - t(module 12).
  // Columns 15 of module 0 and 0 of module 1 give u = 1, and column 0 of
  // module 0 with column 15 of module 23 gives u = 383, each with the other
  // module first.
  function probe_t facing(int column_x, int column_y, int dt_s, int radial, int tof);
    return '{0, column_x, 12, column_y, dt_s, radial, tof, 0, 0};
  endfunction

  function probe_t edge_one(int dt_s, int radial, int tof);
    return '{0, 15, 1, 0, dt_s, radial, tof, 0, 0};
  endfunction

  function probe_t edge_last(int dt_s, int radial, int tof);
    return '{0, 0, 23, 15, dt_s, radial, tof, 0, 0};
  endfunction

  // both crystals on ring 15, as a prompt or a delayed pair
  function probe_t top_ring(probe_t probe, bit delayed);
    probe.row = 15;
    probe.delayed = delayed;
    return probe;
  endfunction

  function void geometries(ref geometry_t list[$]);
    geometry_t entry;

    entry.separate = 0;
    entry.base = 32'h1000_0000;

    // 16 bins of 128 LSB, span [-1024, 1024), at W = 1048
    entry.radial_bins = 384;
    entry.tof_bins = 16;
    entry.tof_bin_w = 128;
    entry.probes = '{facing(3, 3, -1025, 192, -1), facing(3, 3, -1024, 192, 0),
                     facing(3, 3, -897, 192, 0), facing(3, 3, -896, 192, 1),
                     facing(3, 3, -1, 192, 7), facing(3, 3, 0, 192, 8),
                     facing(3, 3, 1023, 192, 15), facing(3, 3, 1024, 192, -1),
                     edge_one(0, 1, 8), edge_last(0, 383, 8)};
    list.push_back(entry);

    // 15 bins of 3 LSB, e0 = -22, span [-22, 23), and two radial bins
    entry.radial_bins = 2;
    entry.tof_bins = 15;
    entry.tof_bin_w = 3;
    entry.probes = '{facing(5, 3, 0, -1, 7), facing(5, 4, 0, 0, 7), facing(5, 5, 0, 1, 7),
                     facing(5, 6, 0, 2, 7), facing(5, 4, -23, 0, -1),
                     facing(5, 4, -22, 0, 0), facing(5, 4, -20, 0, 0),
                     facing(5, 4, -19, 0, 1), facing(5, 4, 20, 0, 14),
                     facing(5, 4, 22, 0, 14), facing(5, 4, 23, 0, -1)};
    list.push_back(entry);

    // 16 bins of 4,095 LSB, whose edge 8 lies at 0, and an odd RADIAL_BINS
    entry.radial_bins = 383;
    entry.tof_bins = 16;
    entry.tof_bin_w = 4095;
    entry.probes = '{edge_one(-1, 0, 7), edge_last(0, 382, 8), facing(9, 9, -1048, 191, 7),
                     facing(9, 9, 1048, 191, 8)};
    list.push_back(entry);

    // one bin of one LSB and one radial bin
    entry.radial_bins = 1;
    entry.tof_bins = 1;
    entry.tof_bin_w = 1;
    entry.probes = '{facing(7, 7, -1, 0, -1), facing(7, 7, 0, 0, 0), facing(7, 7, 1, 0, -1),
                     facing(7, 8, 0, 1, 0), facing(7, 6, 0, -1, 0)};
    list.push_back(entry);

    // 16 bins of one LSB, span [-8, 8)
    entry.radial_bins = 256;
    entry.tof_bins = 16;
    entry.tof_bin_w = 1;
    entry.probes = '{facing(2, 2, -9, 128, -1), facing(2, 2, -8, 128, 0),
                     facing(2, 2, -7, 128, 1), facing(2, 2, 0, 128, 8),
                     facing(2, 2, 7, 128, 15), facing(2, 2, 8, 128, -1)};
    list.push_back(entry);

    // Set 1 starts 0x2400_0000 bytes above HIST_BASE, so every word of it
    // lies past 2^32 and wraps.
    entry.radial_bins = 384;
    entry.tof_bins = 16;
    entry.tof_bin_w = 128;
    entry.separate = 1;
    entry.base = 32'hF000_0000;
    entry.probes = '{top_ring(facing(3, 3, 0, 192, 8), 0), top_ring(facing(3, 3, 1023, 192, 15), 1),
                     top_ring(facing(3, 3, -1024, 192, 0), 1), top_ring(edge_last(0, 383, 8), 1),
                     top_ring(edge_last(1023, 383, 15), 0), top_ring(edge_one(-1, 1, 7), 1)};
    list.push_back(entry);
  endfunction

  // the model's binning of one probe against the hand-worked values
  function bit check_probe(probe_t probe, int index);
    int global_x;
    int global_y;
    int delta;
    bcp_lor_t lor;
    bit radial_in;
    bit tof_in;
    global_x = probe.module_x * 256 + probe.column_x;
    global_y = probe.module_y * 256 + probe.column_y;
    delta = -probe.dt_s;
    if (global_x < global_y)
      lor = hist.bin_pair(probe.module_x * 16 + probe.column_x, probe.row,
                          probe.module_y * 16 + probe.column_y, probe.row, delta, probe.delayed);
    else
      lor = hist.bin_pair(probe.module_y * 16 + probe.column_y, probe.row,
                          probe.module_x * 16 + probe.column_x, probe.row, -delta, probe.delayed);
    radial_in = probe.radial >= 0 && probe.radial < hist.radial_bins;
    tof_in = probe.tof >= 0;
    if (lor.radial != probe.radial || lor.radial_ok != radial_in || lor.dt_s != probe.dt_s ||
        lor.tof_ok != tof_in || (tof_in && lor.tof != probe.tof) ||
        lor.ring_pair != probe.row * 17 || lor.set != int'(probe.delayed && hist.separate))
      bcp_error(name, $sformatf("probe %0d: the model gives %s, the hand r %0d ToF %0d", index,
                                hist.lor_text(lor), probe.radial, probe.tof));
    return radial_in && tof_in;
  endfunction

  // Pairs four ticks apart, so that no window reaches the next pair. The
  // opener of a delayed pair is the single that lies D before its partner
  // less the dt, since a delayed window only looks from t_y + D on. Each
  // single is sent in the cycle of its coarse time, so every link keeps its
  // words in time order.
  function bcp_case probe_case(geometry_t geometry, output int unsigned outside);
    bcp_case stimulus;
    longint unsigned start;
    int lanes[4];
    lanes = '{0, 1, 12, 23};
    stimulus = new($sformatf("%0d radial bins, %0d ToF bins of %0d", geometry.radial_bins,
                             geometry.tof_bins, geometry.tof_bin_w));
    stimulus.settings["MODULE_EN"] = "801003";
    stimulus.settings["COINC_WIN"] = "1048";
    stimulus.settings["MIN_MOD_SEP"] = "1";
    start = 64'd5000;
    foreach (lanes[i]) stimulus.add_heartbeat(0, lanes[i], 50'(start << 10));
    outside = 0;
    foreach (geometry.probes[k]) begin
      longint unsigned stamp;
      longint time_x;
      longint time_y;
      probe_t probe;
      probe = geometry.probes[k];
      stamp = ((start + 10 + 4 * k) << 10) + 2048;
      time_x = longint'(stamp);
      time_y = time_x - probe.dt_s;
      if (probe.delayed && probe.dt_s <= 0) time_y += 64 * 1024;
      else if (probe.delayed) time_x += 64 * 1024;
      stimulus.add_single(64'(time_x >> 10) - start, probe.module_x, 50'(time_x),
                          16 * probe.row + probe.column_x, 500);
      stimulus.add_single(64'(time_y >> 10) - start, probe.module_y, 50'(time_y),
                          16 * probe.row + probe.column_y, 510);
      if (!check_probe(probe, k)) outside++;
    end
    foreach (lanes[i])
      stimulus.add_heartbeat(100 + 4 * geometry.probes.size(), lanes[i],
                             50'((start + 200 + 4 * geometry.probes.size()) << 10));
    stimulus.stop_offset = 120 + 4 * geometry.probes.size();
    return stimulus;
  endfunction

  task body();
    geometry_t list[$];
    self_test();
    geometries(list);
    foreach (list[g]) begin
      bcp_case stimulus;
      int unsigned outside;
      int unsigned pairs[2];
      hist.enabled = 1;
      hist.separate = list[g].separate;
      hist.base = list[g].base;
      hist.plane_per_ring_pair();
      hist.radial_bins = list[g].radial_bins;
      hist.tof_bins = list[g].tof_bins;
      hist.tof_bin_w = list[g].tof_bin_w;
      stimulus = probe_case(list[g], outside);

      // the wrapped histogram region reaches the default list ring
      sb.settings.list_base = 32'h8000_0000;
      play_case(stimulus, 0);
      sb.settings.list_base = 32'h0001_0000;

      pairs = '{0, 0};
      foreach (list[g].probes[k]) pairs[list[g].probes[k].delayed]++;
      if (sb.counter_value[BCP_CNT_OUT_OF_RANGE] != outside)
        bcp_error(name, $sformatf("%s: OUT_OF_RANGE %0d, %0d pairs lie outside by hand",
                                  stimulus.name, sb.counter_value[BCP_CNT_OUT_OF_RANGE], outside));
      if (sb.counter_value[BCP_CNT_PROMPTS] != pairs[0] ||
          sb.counter_value[BCP_CNT_DELAYS] != pairs[1])
        bcp_error(name, $sformatf("%s: PROMPTS %0d and DELAYS %0d for %0d and %0d pairs",
                                  stimulus.name, sb.counter_value[BCP_CNT_PROMPTS],
                                  sb.counter_value[BCP_CNT_DELAYS], pairs[0], pairs[1]));
    end
    hist.enabled = 0;
    hist.separate = 0;
    hist.base = 32'h1000_0000;
  endtask
endclass

// Every word address of the APB space in IDLE. The writable registers first
// take values away from their reset values, written and read through byte
// addresses with bits 1..0 set, since those bits are ignored. Then every
// unmapped word address is read and written with all ones, and every
// read-only register written with the inverse of its value, each getting
// PSLVERR. No register may change on the way.
class bcp_test_apb_address_sweep extends bcp_base_test;
  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
  } register_value_t;

  register_value_t writable[$];
  register_value_t read_only[$];
  register_value_t other[$];
  bit mapped[logic [11:0]];

  function new(bcp_env env);
    super.new(env);
    cycle_budget = 40_000;
  endfunction

  function void configure();
    writable = '{'{BCP_REG_CONFIG, 32'h6}, '{BCP_REG_IRQ_EN, 32'h2A},
                 '{BCP_REG_MODULE_EN, 32'h00A5_5A5A}, '{BCP_REG_LINK_TIMEOUT, 77},
                 '{BCP_REG_COINC_WIN, 1000}, '{BCP_REG_DELAY_OFS, 100}, '{BCP_REG_POLICY, 2},
                 '{BCP_REG_MIN_MOD_SEP, 11}, '{BCP_REG_E_LO, 123}, '{BCP_REG_E_HI, 3456},
                 '{BCP_REG_CAL_ADDR, 4321}, '{BCP_REG_HIST_BASE, 32'h1234_5678},
                 '{BCP_REG_RADIAL_BINS, 383}, '{BCP_REG_TOF_BINS, 13}, '{BCP_REG_TOF_BIN_W, 4001},
                 '{BCP_REG_NUM_PLANES, 200}, '{BCP_REG_LUT_ADDR, 201},
                 '{BCP_REG_LIST_BASE, 32'h0004_0000}, '{BCP_REG_LIST_SIZE, 32'h2000},
                 '{BCP_REG_LIST_TAIL, 32'h1F8}, '{BCP_REG_LIST_IRQ_LEVEL, 32'h100}};
    read_only = '{'{BCP_REG_ID, BCP_ID_VALUE}, '{BCP_REG_STATUS, 0}, '{BCP_REG_LIST_HEAD, 0},
                  '{BCP_REG_TIMEOUT_STATUS, 0}, '{BCP_REG_LINK_ERROR_STATUS, 0},
                  '{BCP_REG_DROP_STATUS, 0}};
    for (int i = 0; i < BCP_COUNTERS; i++) read_only.push_back('{bcp_counter_addr(i), 0});
    foreach (writable[i]) mapped[writable[i].addr] = 1;
    foreach (read_only[i]) mapped[read_only[i].addr] = 1;

    // mapped, but not written here
    other = '{'{BCP_REG_RUN, 0}, '{BCP_REG_IRQ_STATUS, 0}};
    foreach (other[i]) mapped[other[i].addr] = 1;
    mapped[BCP_REG_CAL_DATA] = 1;
    mapped[BCP_REG_LUT_DATA] = 1;
  endfunction

  task expect_all(string label);
    foreach (writable[i])
      env.read_expect(writable[i].addr | 12'((i + 1) % 4), writable[i].value);
    foreach (read_only[i]) env.read_expect(read_only[i].addr, read_only[i].value);
    foreach (other[i]) env.read_expect(other[i].addr, other[i].value);
    if (env.sys.cb.irq !== 1'b0) bcp_error("apb_address_sweep", {label, ": irq raised"});
  endtask

  task body();
    int unsigned holes;

    // values away from reset, through byte addresses
    foreach (writable[i]) env.write_expect(writable[i].addr | 12'(i % 4), writable[i].value);
    expect_all("after the writes");

    // every unmapped word address, with random byte offsets
    holes = 0;
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      addr = 12'(4 * word);
      if (mapped.exists(addr)) continue;
      holes++;
      env.read_expect(addr | 12'($urandom_range(3, 0)), 32'd0, 32'd0, 1);
      env.write_expect(addr | 12'($urandom_range(3, 0)), 32'hFFFF_FFFF, 1);
    end
    if (mapped.size() != 47 || holes != 1024 - 47)
      bcp_error("apb_address_sweep", $sformatf("%0d mapped and %0d unmapped word addresses",
                                               mapped.size(), holes));

    // read-only registers refuse writes
    foreach (read_only[i]) env.write_expect(read_only[i].addr, ~read_only[i].value, 1);
    expect_all("after the sweep");
  endtask
endclass

// A reset in the cycles just after RUN = 1 takes effect, while every link
// offers words and before or just after the run clock is seeded, then a run
// scored in full. The reset run must leave no seed, run clock, time mark
// origin or count behind, and an APB read and link words in the first cycle
// after the reset are served as in any idle cycle.
class bcp_test_reset_run_start extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "reset_run_start");
    cycle_budget = 150_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
  endfunction

  task reset_after_start(int unsigned delay);
    longint unsigned start_edge;
    longint unsigned completed;
    logic [31:0] data;
    bit slverr;
    logic [BCP_LANES-1:0] offered;
    logic [BCP_LANES-1:0] ready;

    // traffic from before RUN = 1, software off the bus
    sb.load_settings();
    start_traffic(800);
    env.wait_cycles(200);
    sb.paused = 1;
    sb.start_run();
    start_edge = env.apb.last_cycle;
    env.wait_cycle(start_edge + delay);

    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b0;
    env.monitor.stop_run(bcp_cycle(), 1);
    env.running = 0;
    foreach (env.links[i])
      env.links[i].add_word(bcp_cycle() + 3, bcp_heartbeat_word(50'((env.time_base + bcp_cycle()) << 10)));
    repeat (4) @(env.sys.cb);
    sb.forget_state();
    completed = 0;
    fork
      begin
        env.apb.read(BCP_REG_STATUS, data, slverr);
        completed = env.apb.last_cycle;
      end
    join_none
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b1;
    @(env.sys.cb);
    env.reset_release_cycle = bcp_cycle();
    offered = env.monitor.vif.cb.tvalid;
    ready = env.monitor.vif.cb.tready;
    wait (completed != 0);

    if (completed != env.reset_release_cycle + 1 || slverr || data !== 32'd0)
      bcp_error(name, $sformatf("reset %0d cycles after RUN = 1: STATUS read set up in the first cycle gave %h, PSLVERR %0d, completed at cycle %0d for %0d",
                                delay, data, slverr, completed, env.reset_release_cycle + 1));
    if (offered == 0 || (offered & ~ready) != 0)
      bcp_error(name, $sformatf("lanes %h offered a word in the first cycle after reset, ready %h",
                                offered, ready));
    env.read_expect(BCP_REG_SINGLES_IN, 32'd0);
    env.read_expect(BCP_REG_RUN, 32'd0);
    sb.stop_service();
    sb.paused = 0;
    env.wait_links_idle(4_000);

    sb.mark_links();
    scored_random_run(3_000, $sformatf("after a reset %0d cycles after RUN = 1", delay));
    void'(sb.account_links(1));
  endtask

  task body();
    int unsigned delays[3];
    delays = '{0, 2, 5};
    foreach (delays[i]) reset_after_start(delays[i]);
  endtask
endclass

// Lanes 0 and 1 are left out of MODULE_EN, run 40 ms ahead and offer a word
// in every cycle around RUN = 1, so that in the seed cycle the lowest lane
// with TVALID high is a disabled one. The seed and the run clock must come
// from the lowest enabled lane, or every word of the enabled lanes would be
// a range error.
class bcp_test_seed_disabled_lanes extends bcp_scored_test;
  localparam longint FortyMs = 64'sd2_560_000 * 1024;

  function new(bcp_env env);
    super.new(env, "seed_disabled_lanes");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.module_en = 24'hFF_FFFC;
  endfunction

  task body();
    longint unsigned now;
    longint unsigned seed_cycle;
    bcp_run_record run;
    int unsigned beside_seed;

    env.links[0].add_clock_jump(0, FortyMs);
    env.links[1].add_clock_jump(0, FortyMs);
    sb.load_settings();
    now = bcp_cycle();

    // heartbeats well behind what the lane sends after them
    for (longint unsigned cycle = now + 1; cycle < now + 60; cycle++)
      for (int lane = 0; lane < 2; lane++)
        env.links[lane].add_word(cycle, bcp_heartbeat_word(50'(longint'((env.time_base + cycle) << 10) +
                                                                FortyMs - 20_000)));
    start_traffic(3_000);
    env.wait_cycle(now + 20);
    sb.start_run();
    env.wait_cycle(now + 3_000);
    env.wait_links_idle(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("lanes 0 and 1 disabled and 40 ms ahead");

    // the disabled lanes offered beside the seed
    run = env.last_run();
    if (sb.model.seed_xfer < 0) begin
      bcp_error(name, "the run had no seed");
      return;
    end
    seed_cycle = sb.model.xfers[sb.model.seed_xfer].cycle;
    beside_seed = 0;
    foreach (run.xfers[i])
      if (run.xfers[i].lane < 2 && run.xfers[i].cycle + 2 >= seed_cycle &&
          run.xfers[i].cycle <= seed_cycle)
        beside_seed++;
    bcp_info(name, $sformatf("seed on lane %0d, taken at cycle %0d, %0d words of lanes 0 and 1 taken in the two cycles before it",
                             sb.model.xfers[sb.model.seed_xfer].lane, seed_cycle, beside_seed));
    if (beside_seed == 0) bcp_error(name, "no disabled lane offered a word in the seed cycle");
    if (sb.counter_value[BCP_CNT_DROPPED] != 0)
      bcp_error(name, $sformatf("DROPPED %0d", sb.counter_value[BCP_CNT_DROPPED]));
  endtask
endclass

// KILL_MULTIPLES and MAX_ENERGY near the scanner's rate with many multiples,
// scored in full by the model. W at its top and DELAY_OFS at its bottom put
// prompt and delayed multiples into the same cycles, so both sides want the
// energy comparison at once.
class bcp_test_policy_rate_mix extends bcp_scored_test;
  typedef struct {
    int  policy;
    int  coinc_win;
    int  delay_ofs;
    int  min_mod_sep;
    real rate;
    int  multiple_percent;
  } mix_t;

  function new(bcp_env env);
    super.new(env, "policy_rate_mix");
    cycle_budget = 80_000;
  endfunction

  function void configure();
    random_time_base();
    sb.model.model_sorter = 1;
    sb.settings.e_lo = 150;
    env.allow_lost_singles = 1;
  endfunction

  task body();
    mix_t mixes[$];
    mixes = '{'{2, 1048, 2, 3, 44.0e6, 30}, '{1, 1048, 2, 3, 44.0e6, 30},
              '{2, 262, 64, 6, 44.0e6, 20}, '{1, 600, 128, 0, 40.0e6, 40}};
    foreach (mixes[i]) begin
      sb.settings.policy = mixes[i].policy;
      sb.settings.coinc_win = mixes[i].coinc_win;
      sb.settings.delay_ofs = mixes[i].delay_ofs;
      sb.settings.min_mod_sep = mixes[i].min_mod_sep;
      env.gen.singles_rate = mixes[i].rate;
      env.gen.multiple_percent = mixes[i].multiple_percent;
      env.gen.multiple_window = real'(mixes[i].coinc_win);
      sb.mark_links();
      scored_random_run(5_000, $sformatf("policy %0d W %0d D %0d sep %0d at %0.0f Mcps",
                                         mixes[i].policy, mixes[i].coinc_win,
                                         mixes[i].delay_ofs, mixes[i].min_mod_sep,
                                         mixes[i].rate / 1.0e6));
      void'(sb.account_links(1));
      if (sb.counter_value[BCP_CNT_PROMPT_MULTIPLES] == 0 ||
          sb.counter_value[BCP_CNT_DELAYED_MULTIPLES] == 0)
        bcp_error(name, "a run without prompt or delayed multiples");
    end
  endtask
endclass

// List bursts into one 128-byte block of a 1 KB ring get SLVERR on B. Their
// words are lost, LIST_HEAD must still pass them in issue order while the
// ring wraps several times, and every other word is scored in its place by
// the model. BUS_ERRORS counts the failed bursts, and STATUS, IRQ_STATUS and
// irq show BUS_ERROR until the next run starts.
class bcp_test_list_write_errors extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "list_write_errors");
    cycle_budget = 80_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 10.0e6;
    sb.settings.list_size = 1024;
  endfunction

  task body();
    int unsigned errors_before;
    int unsigned failed_bursts;
    logic [31:0] value;

    sb.failed_offset = 384;
    sb.failed_bytes = 128;
    env.dram.add_write_error_range(64'(sb.settings.list_base) + sb.failed_offset,
                                   sb.failed_bytes);
    errors_before = env.dram.write_errors;
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h20);
    scored_random_run(6_000, "list bursts into ring offsets 384 to 511 fail");
    env.dram.clear_error_ranges();
    failed_bursts = env.dram.write_errors - errors_before;
    bcp_info(name, $sformatf("%0d list bursts failed, %0d words lost in them, %0d words read",
                             failed_bursts, sb.failed_words, sb.observed.size()));
    if (failed_bursts == 0 || sb.failed_words == 0 || sb.observed.size() < 3 * 128)
      bcp_error(name, "the run did not wrap the ring through the failing block");
    sb.failed_bytes = 0;

    sb.read(BCP_REG_STATUS, value);
    if (!value[3]) bcp_error(name, $sformatf("STATUS %h without BUS_ERROR", value));
    sb.read(BCP_REG_IRQ_STATUS, value);
    if (!value[5]) bcp_error(name, $sformatf("IRQ_STATUS %h without BUS_ERROR", value));
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with BUS_ERROR enabled");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);

    // a clean run clears STATUS.BUS_ERROR at its start
    scored_random_run(2_000, "after the failed bursts");
    sb.read(BCP_REG_STATUS, value);
    if (value[3]) bcp_error(name, $sformatf("STATUS %h keeps BUS_ERROR into a clean run", value));
  endtask
endclass

function automatic bcp_base_test bcp_create_edge_test(string name, bcp_env env);
  case (name)
    "policy_edges": begin
      bcp_test_policy_edges test = new(env);
      return test;
    end
    "time_aliases": begin
      bcp_test_time_aliases test = new(env);
      return test;
    end
    "policy_rate_mix": begin
      bcp_test_policy_rate_mix test = new(env);
      return test;
    end
    "run_edge_sweep": begin
      bcp_test_run_edge_sweep test = new(env);
      return test;
    end
    "tof_radial_limits": begin
      bcp_test_tof_radial_limits test = new(env);
      return test;
    end
    "apb_address_sweep": begin
      bcp_test_apb_address_sweep test = new(env);
      return test;
    end
    "seed_disabled_lanes": begin
      bcp_test_seed_disabled_lanes test = new(env);
      return test;
    end
    "list_write_errors": begin
      bcp_test_list_write_errors test = new(env);
      return test;
    end
    "reset_run_start": begin
      bcp_test_reset_run_start test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
