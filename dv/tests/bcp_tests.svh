class bcp_scored_test extends bcp_base_test;
  bcp_scoreboard sb;
  string         case_dir = "dv/tests/cases";
  string         name;

  function new(bcp_env env, string name);
    super.new(env);
    this.name = name;
    sb = new(env);
    void'($value$plusargs("CASES=%s", case_dir));
  endfunction

  function bcp_case load_case(string case_name);
    bcp_case loaded;
    loaded = new(case_name);
    if (!loaded.load({case_dir, "/", case_name, ".case"})) bcp_fail({"cannot read case ", case_name});
    return loaded;
  endfunction

  // Links send exactly the case words: one heartbeat of their own when
  // enabled, timed just before the first case word, and no more.
  function void quiet_links();
    foreach (env.links[i]) begin
      env.links[i].heartbeat_period = 32'hFFFF_FFFF;
      env.links[i].disorder_max = 0;
      env.links[i].heartbeat_margin = 0;
    end
  endfunction

  function void restore_links(const ref bcp_link_model saved[BCP_LANES]);
    foreach (env.links[i]) begin
      env.links[i].heartbeat_period = saved[i].heartbeat_period;
      env.links[i].disorder_max = saved[i].disorder_max;
      env.links[i].heartbeat_margin = saved[i].heartbeat_margin;
    end
  endfunction

  task play_case(bcp_case stimulus, bit check_hand = 1, longint unsigned drain_budget = 200_000);
    longint unsigned origin;
    logic [49:0] first;
    bcp_run_settings saved_settings;
    bcp_link_model saved_links[BCP_LANES];

    saved_settings = new sb.settings;
    foreach (saved_links[i]) saved_links[i] = new env.links[i];

    // earlier traffic must not reach this run
    quiet_links();
    env.enable_links('0);
    env.wait_cycles(40);

    sb.settings.take(stimulus.settings);
    sb.settings.calibration = stimulus.calibration;
    sb.load_settings();
    sb.start_run();

    origin = bcp_cycle() + 4;
    first = stimulus.first_time();
    env.set_time_base(longint'(first[49:10]) - longint'(origin) - 2);
    foreach (stimulus.stimulus[i])
      env.links[stimulus.stimulus[i].lane].add_word(origin + 1 + stimulus.stimulus[i].cycle,
                                                    stimulus.stimulus[i].word);
    env.wait_cycle(origin);
    env.enable_links(sb.settings.module_en);
    env.wait_cycle(origin + 1 + stimulus.stop_offset);
    env.wait_links_idle(50_000);
    env.wait_cycles(8);
    sb.finish_run(drain_budget);
    sb.check_run(stimulus.name);
    foreach (env.links[i])
      if (env.links[i].lost_other != 0) bcp_error(name, {"case words lost: ", env.links[i].summary()});
    if (check_hand) compare_hand(stimulus);
    sb.settings = saved_settings;
    restore_links(saved_links);
  endtask

  // Event words and counters of the model against the hand-worked case. Marks
  // are left out because the links' own first heartbeat can move the seed.
  function void compare_hand(bcp_case stimulus);
    logic [63:0] model_events[$];
    logic [63:0] hand_events[$];
    foreach (sb.model.tokens[i])
      if (!sb.model.tokens[i].word[63]) model_events.push_back(sb.model.tokens[i].word);
    foreach (stimulus.expected_words[i])
      if (!stimulus.expected_words[i][63]) hand_events.push_back(stimulus.expected_words[i]);
    if (model_events.size() != hand_events.size())
      bcp_error(name, $sformatf("%s: model has %0d event words, the case %0d", stimulus.name,
                                model_events.size(), hand_events.size()));
    foreach (hand_events[i])
      if (i < model_events.size() && model_events[i] !== hand_events[i])
        bcp_error(name, $sformatf("%s: model event %0d is %s, the case has %s", stimulus.name, i,
                                  bcp_word_text(model_events[i]), bcp_word_text(hand_events[i])));
    for (int i = 0; i < BCP_COUNTERS; i++)
      if (stimulus.expected_counter.exists(bcp_counter_name(i)) &&
          stimulus.expected_counter[bcp_counter_name(i)] != sb.counter_value[i])
        bcp_error(name, $sformatf("%s: %s read %0d, the case has %0d", stimulus.name,
                                  bcp_counter_name(i), sb.counter_value[i],
                                  stimulus.expected_counter[bcp_counter_name(i)]));
  endfunction

  task play_cases(string names[$]);
    foreach (names[i]) begin
      bcp_case stimulus;
      stimulus = load_case(names[i]);
      play_case(stimulus);
    end
  endtask

  // Generator traffic for a span of cycles from now. Every link sends, so the
  // block must discard the words of modules left out of MODULE_EN.
  function void start_traffic(longint unsigned cycles);
    longint unsigned now;
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + cycles);
    env.load_links();
    env.enable_links();
  endfunction

  // Generated singles reshaped before they reach the links: times rounded
  // down to a grid gives many equal times, and a crystal mask many repeat hits.
  task shaped_run(longint unsigned cycles, int unsigned grid, logic [7:0] crystal_mask,
                  string label);
    longint unsigned now;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + cycles);
    foreach (env.gen.singles[m])
      foreach (env.gen.singles[m][i]) begin
        env.gen.singles[m][i].time50 = env.gen.singles[m][i].time50 / grid * grid;
        env.gen.singles[m][i].crystal &= crystal_mask;
      end
    env.load_links();
    env.enable_links();
    env.wait_cycle(now + cycles + 64);
    sb.finish_run();
    sb.check_run(label);
  endtask

  task random_traffic(longint unsigned cycles);
    longint unsigned now;
    now = bcp_cycle();
    start_traffic(cycles);
    env.wait_cycle(now + cycles);
  endtask

  function void random_time_base();
    env.set_time_base((64'd1 << 22) + longint'($urandom_range(1 << 20, 0)));
  endfunction

  task scored_random_run(longint unsigned cycles, string label = "run");
    sb.load_settings();
    sb.start_run();
    random_traffic(cycles);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run(label);
  endtask
endclass

// Hand-worked cases through the model alone.
class bcp_test_model_cases extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "model_cases");
    cycle_budget = 2_000;
  endfunction

  task body();
    int    file;
    string line;
    int    cases;
    file = $fopen({case_dir, "/model_cases.list"}, "r");
    if (file == 0) bcp_fail("no model_cases.list");
    cases = 0;
    while ($fgets(line, file) > 0) begin
      string field[8];
      bcp_case hand;
      bcp_model model;
      if (bcp_case::split(line, field) == 0 || field[0][0] == "#") continue;
      hand = load_case(field[0]);
      model = new();
      if (hand.check_model(model) != 0) bcp_error(name, {"model disagrees with case ", field[0]});
      cases++;
    end
    $fclose(file);
    bcp_info(name, $sformatf("%0d cases", cases));
  endtask
endclass

class bcp_test_prompts_rand extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "prompts_rand");
    cycle_budget = 85_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.list_size = 16384;
  endfunction

  task body();
    longint unsigned now;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gate.add_pulses(0, now + 1_000, 3_000, 400, 5);
    env.gate.add_pulses(2, now + 2_500, 7_000, 1_000, 2);
    random_traffic(20_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("run");
    if (sb.gate_words != 14) bcp_error(name, $sformatf("%0d gate words, expected 14", sb.gate_words));
  endtask
endclass

class bcp_test_window_edge extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "window_edge");
    cycle_budget = 45_000;
  endfunction

  task body();
    play_cases('{"window_edge"});
  endtask
endclass

class bcp_test_coarse_wrap extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "coarse_wrap");
    cycle_budget = 45_000;
  endfunction

  task body();
    play_cases('{"coarse_wrap", "coarse_wrap40"});
  endtask
endclass

class bcp_test_same_crystal extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "same_crystal");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 16.0e6;
    env.gen.multiple_percent = 30;
    sb.expect_no_overflow = 0;
  endfunction

  task body();
    play_cases('{"same_crystal"});
    shaped_run(6_000, 1, 8'h03, "four crystals a module");
    sb.settings.policy = 1;
    shaped_run(4_000, 64, 8'h01, "two crystals a module, KILL_MULTIPLES");
    sb.settings.policy = 2;
    shaped_run(4_000, 64, 8'h01, "two crystals a module, MAX_ENERGY");
  endtask
endclass

class bcp_test_equal_times extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "equal_times");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    sb.expect_no_overflow = 0;
  endfunction

  task body();
    play_cases('{"equal_times", "basic_pair", "ingress"});
    shaped_run(6_000, 512, 8'hFF, "times on a 512 LSB grid");
  endtask
endclass

class bcp_test_policy_triple extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "policy_triple");
    cycle_budget = 55_000;
  endfunction

  task body();
    play_cases('{"triple_policy0", "triple_policy1", "triple_policy2"});
  endtask
endclass

class bcp_test_policy_followers extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "policy_followers");
    cycle_budget = 65_000;
  endfunction

  task body();
    bcp_case stimulus;
    play_cases('{"eight_followers", "nine_followers", "ninth_outside", "max_energy_ties"});

    // the same followers under the other two policies, scored by the model alone
    for (int policy = 0; policy < 2; policy++) begin
      stimulus = load_case("nine_followers");
      stimulus.settings["POLICY"] = $sformatf("%0d", policy);
      play_case(stimulus, 0);
    end
  endtask
endclass

// RUN = 0 while a few modules burst, so lanes hold entries above B
class bcp_test_drain_burst extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "drain_burst");
    cycle_budget = 65_000;
  endfunction

  // the bursts can force a sorter release, which is harmless while the list matches
  function void configure();
    random_time_base();
    env.gen.singles_rate = 4.0e6;
    sb.expect_no_overflow = 0;
  endfunction

  task body();
    longint unsigned now;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.add_burst(3, now + 3_000, now + 9_000, 6.0e6);
    env.gen.add_burst(11, now + 3_500, now + 9_000, 5.0e6);
    env.gen.add_burst(19, now + 3_800, now + 9_000, 6.0e6);
    start_traffic(9_000);

    // RUN = 0 well inside the bursts
    env.wait_cycle(now + 5_000);
    sb.finish_run();
    sb.check_run("burst");
    if (sb.model.lanes_holding_at_stop() == 0)
      bcp_error(name, "no lane held a single above its bound at RUN = 0");
    bcp_info(name, $sformatf("%0d lanes held singles above their bound at RUN = 0",
                             sb.model.lanes_holding_at_stop()));
  endtask
endclass

// A reset with the links and AXI busy, an APB read and link words in the
// first cycle after it, then a normal run.
class bcp_test_reset_mid extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "reset_mid");
    cycle_budget = 110_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 10.0e6;
    env.allow_lost_singles = 1;
  endfunction

  task body();
    longint unsigned now;
    longint unsigned completed;
    logic [31:0] data;
    bit slverr;
    logic [BCP_LANES-1:0] offered;
    logic [BCP_LANES-1:0] ready;

    sb.settings.list_size = 256;
    sb.tail_interval = 16;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + 30_000);
    env.load_links();
    env.enable_links();
    env.wait_cycle(now + 3_000);
    sb.stop_service();

    // reset with links and AXI busy, and a word waiting on every link at its end
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b0;
    env.monitor.stop_run(bcp_cycle(), 1);
    env.running = 0;
    foreach (env.links[i])
      env.links[i].add_word(bcp_cycle() + 2, bcp_heartbeat_word(50'((env.time_base + bcp_cycle()) << 10)));
    repeat (5) @(env.sys.cb);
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
    offered = env.monitor.vif.cb.tvalid;
    ready = env.monitor.vif.cb.tready;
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
    env.read_expect(BCP_REG_SINGLES_IN, 32'd0);
    env.read_expect(BCP_REG_LIST_SIZE, 32'd4096);

    // a normal run on the same links
    env.wait_cycles(100);
    sb.settings.list_size = 4096;
    sb.tail_interval = 64;
    scored_random_run(8_000, "after reset");
  endtask
endclass

// Slow B responses and heavy backpressure, so several list bursts are in flight.
class bcp_test_axi_backpressure extends bcp_scored_test;
  int unsigned outstanding;
  int unsigned most_outstanding;

  function new(bcp_env env);
    super.new(env, "axi_backpressure");
    cycle_budget = 85_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 16.0e6;
    env.dram.ready_stall_percent = 60;
    env.dram.response_delay_percent = 80;
    env.dram.response_gap_max = 200;
    sb.settings.list_size = 8192;
    sb.tail_interval = 32;
  endfunction

  task count_bursts();
    forever begin
      @(env.dram.vif.cb);
      if (env.dram.vif.cb.awvalid && env.dram.vif.awready && env.dram.vif.cb.awid == `BCP_ID_LIST)
        outstanding++;
      if (env.dram.vif.bvalid && env.dram.vif.cb.bready && env.dram.vif.bid == `BCP_ID_LIST)
        outstanding--;
      if (outstanding > most_outstanding) most_outstanding = outstanding;
    end
  endtask

  task body();
    fork
      count_bursts();
    join_none
    scored_random_run(16_000);
    bcp_info(name, $sformatf("at most %0d list bursts in flight", most_outstanding));
    if (most_outstanding < 2) bcp_error(name, "never more than one list burst in flight");
    if (most_outstanding > 4) bcp_error(name, $sformatf("%0d list bursts in flight", most_outstanding));
  endtask
endclass

// Short drains in a small ring that ends on a 4 KB boundary, then one that
// straddles it.
class bcp_test_ring_wrap extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "ring_wrap");
    cycle_budget = 160_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
    sb.tail_interval = 16;
  endfunction

  // runs of random length until two of them start off a boundary in the last block
  task rings(logic [31:0] base, logic [31:0] size, int first);
    int unsigned odd_starts;
    sb.settings.list_base = base;
    sb.settings.list_size = size;
    odd_starts = 0;
    for (int run = first; run < first + 16 && odd_starts < 2; run++) begin
      if (sb.tail[6:0] != 0 && sb.tail >= size - 128) odd_starts++;
      scored_random_run(300 + $urandom_range(2_500, 0), $sformatf("run %0d from %h", run, sb.tail));
    end
    if (odd_starts == 0)
      bcp_error(name, $sformatf("no run in the ring at %h started off a 128-byte boundary in its last block", base));
  endtask

  task body();
    rings(32'h0000_3F00, 256, 0);
    rings(32'h0000_0F80, 384, 20);
  endtask
endclass

// Every run-control transition and the PSLVERR rules.
class bcp_test_run_control extends bcp_scored_test;
  typedef struct {
    logic [11:0] addr;
    logic [31:0] legal;
  } idle_reg_t;

  function new(bcp_env env);
    super.new(env, "run_control");
    cycle_budget = 105_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 10.0e6;
  endfunction

  // RUN reads 1 only while running
  task expect_state(logic [1:0] state, bit done);
    env.read_expect(BCP_REG_STATUS, {29'd0, done, state}, 32'h7);
    env.read_expect(BCP_REG_RUN, {31'd0, state == `BCP_STATE_RUNNING});
  endtask

  // an idle-only write while the block is busy: PSLVERR and no change
  task refuse_idle_writes(logic [1:0] state);
    idle_reg_t regs[$];
    regs = '{'{BCP_REG_CONFIG, 32'h0}, '{BCP_REG_MODULE_EN, 32'h0}, '{BCP_REG_LINK_TIMEOUT, 32'd7},
             '{BCP_REG_COINC_WIN, 32'd300}, '{BCP_REG_DELAY_OFS, 32'd20}, '{BCP_REG_POLICY, 32'd1},
             '{BCP_REG_MIN_MOD_SEP, 32'd2}, '{BCP_REG_E_LO, 32'd100}, '{BCP_REG_E_HI, 32'd3000},
             '{BCP_REG_HIST_BASE, 32'h100}, '{BCP_REG_RADIAL_BINS, 32'd100},
             '{BCP_REG_TOF_BINS, 32'd4}, '{BCP_REG_TOF_BIN_W, 32'd50},
             '{BCP_REG_NUM_PLANES, 32'd2}, '{BCP_REG_LIST_BASE, 32'h80},
             '{BCP_REG_LIST_SIZE, 32'd8192}, '{BCP_REG_CAL_ADDR, 32'd17},
             '{BCP_REG_LUT_ADDR, 32'd3}};
    foreach (regs[i]) begin
      logic [31:0] before_value;
      logic [31:0] status;
      bit slverr;
      env.read_reg(BCP_REG_STATUS, status, slverr);
      if (status[1:0] != state) begin
        bcp_error(name, $sformatf("STATUS %h before the write of %h, expected state %0d", status,
                                  regs[i].addr, state));
        break;
      end
      env.read_reg(regs[i].addr, before_value, slverr);
      env.write_expect(regs[i].addr, regs[i].legal, 1);
      env.read_expect(regs[i].addr, before_value);
    end
  endtask

  task out_of_range();
    idle_reg_t bad[$];
    bad = '{'{BCP_REG_LINK_TIMEOUT, 32'd121}, '{BCP_REG_LINK_TIMEOUT, 32'd1000},
            '{BCP_REG_COINC_WIN, 32'd0}, '{BCP_REG_COINC_WIN, 32'd1049},
            '{BCP_REG_DELAY_OFS, 32'd1}, '{BCP_REG_DELAY_OFS, 32'd129},
            '{BCP_REG_POLICY, 32'd3}, '{BCP_REG_MIN_MOD_SEP, 32'd13},
            '{BCP_REG_RADIAL_BINS, 32'd0}, '{BCP_REG_RADIAL_BINS, 32'd385},
            '{BCP_REG_TOF_BINS, 32'd0}, '{BCP_REG_TOF_BINS, 32'd17},
            '{BCP_REG_TOF_BIN_W, 32'd0}, '{BCP_REG_NUM_PLANES, 32'd0},
            '{BCP_REG_NUM_PLANES, 32'd257}, '{BCP_REG_HIST_BASE, 32'h4},
            '{BCP_REG_LIST_BASE, 32'h40}, '{BCP_REG_LIST_SIZE, 32'd128},
            '{BCP_REG_LIST_SIZE, 32'd300}, '{BCP_REG_LIST_TAIL, 32'd4},
            '{BCP_REG_LIST_TAIL, 32'd4096}, '{BCP_REG_CAL_ADDR, 32'd6144},
            '{BCP_REG_LUT_ADDR, 32'd256}};
    foreach (bad[i]) begin
      logic [31:0] before_value;
      bit slverr;
      env.read_reg(bad[i].addr, before_value, slverr);
      env.write_expect(bad[i].addr, bad[i].legal, 1);
      env.read_expect(bad[i].addr, before_value);
    end

    // the ring may not reach past 2^32
    env.write_expect(BCP_REG_LIST_BASE, 32'hFFFF_F000);
    env.write_expect(BCP_REG_LIST_SIZE, 32'd8192, 1);
    env.read_expect(BCP_REG_LIST_SIZE, 32'd4096);
    env.write_expect(BCP_REG_LIST_BASE, 32'hFFFF_E000, 0);
    env.write_expect(BCP_REG_LIST_SIZE, 32'd8192, 0);
    env.write_expect(BCP_REG_LIST_BASE, 32'hFFFF_F000, 1);
    env.read_expect(BCP_REG_LIST_BASE, 32'hFFFF_E000);

    // LIST_SIZE must stay above LIST_TAIL
    env.write_expect(BCP_REG_LIST_TAIL, 32'h800);
    env.write_expect(BCP_REG_LIST_SIZE, 32'h800, 1);
    env.write_expect(BCP_REG_LIST_SIZE, 32'h880);
    env.write_expect(BCP_REG_LIST_TAIL, 32'h0);
  endtask

  task unmapped_and_read_only();
    logic [11:0] holes[$];
    logic [11:0] read_only[$];
    holes = '{12'h05C, 12'h074, 12'h078, 12'h07C, 12'h08C, 12'h0FC, 12'h140, 12'hFFC};
    read_only = '{BCP_REG_ID, BCP_REG_STATUS, BCP_REG_LIST_HEAD, BCP_REG_TIMEOUT_STATUS,
                  BCP_REG_LINK_ERROR_STATUS, BCP_REG_DROP_STATUS, BCP_REG_SINGLES_IN,
                  BCP_REG_PROMPTS, BCP_REG_BUS_ERRORS};
    foreach (holes[i]) begin
      env.read_expect(holes[i], 32'd0, 32'd0, 1);
      env.write_expect(holes[i], 32'h1234_5678, 1);
    end
    foreach (read_only[i]) begin
      logic [31:0] value;
      bit slverr;
      env.read_reg(read_only[i], value, slverr);
      env.write_expect(read_only[i], ~value, 1);
      env.read_expect(read_only[i], value);
    end
  endtask

  task body();
    // idle
    expect_state(`BCP_STATE_IDLE, 0);
    env.write_expect(BCP_REG_RUN, 32'd0);
    expect_state(`BCP_STATE_IDLE, 0);
    out_of_range();
    unmapped_and_read_only();
    env.write_expect(BCP_REG_LINK_TIMEOUT, 32'd120);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd120);
    env.write_expect(BCP_REG_LINK_TIMEOUT, 32'd100);
    env.write_expect(BCP_REG_LIST_BASE, 32'h0);
    env.write_expect(BCP_REG_LIST_SIZE, 32'd4096);

    // a first run
    sb.settings.list_size = 256;
    sb.allow_list_loss = 1;
    sb.load_settings();
    sb.start_run();
    expect_state(`BCP_STATE_RUNNING, 0);
    env.write_expect(BCP_REG_RUN, 32'd1);
    expect_state(`BCP_STATE_RUNNING, 0);
    refuse_idle_writes(`BCP_STATE_RUNNING);

    // hold the drain on a full ring
    start_traffic(8_000);
    env.wait_cycles(4_000);
    sb.paused = 1;
    env.wait_cycles(3_000);
    env.stop_run();
    expect_state(`BCP_STATE_DRAINING, 0);
    env.write_expect(BCP_REG_RUN, 32'd1, 1);
    expect_state(`BCP_STATE_DRAINING, 0);
    env.write_expect(BCP_REG_RUN, 32'd0);
    refuse_idle_writes(`BCP_STATE_DRAINING);
    expect_state(`BCP_STATE_DRAINING, 0);
    sb.paused = 0;
    env.wait_done(100_000);
    sb.finish_drained();
    sb.check_run("held drain");
    expect_state(`BCP_STATE_IDLE, 1);

    // RUN = 1 clears DONE and the counters
    sb.allow_list_loss = 0;
    sb.settings.list_size = 4096;
    sb.load_settings();
    sb.start_run();
    expect_state(`BCP_STATE_RUNNING, 0);
    env.read_expect(BCP_REG_SINGLES_IN, 32'd0, 32'hFFFF_F000);
    random_traffic(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("second run");
  endtask
endclass

// Software stops reading near the end, so words are lost at the end of the drain.
class bcp_test_ring_full_drain extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "ring_full_drain");
    cycle_budget = 105_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    sb.settings.list_size = 512;
    sb.allow_list_loss = 1;
  endfunction

  task body();
    longint unsigned now;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + 12_000);
    env.load_links();
    env.enable_links();
    env.wait_cycle(now + 6_000);
    sb.paused = 1;
    env.wait_cycle(now + 12_064);
    env.stop_run();
    env.wait_cycles(2_000);
    env.read_expect(BCP_REG_STATUS, {29'd0, 1'b0, `BCP_STATE_DRAINING}, 32'h7);
    sb.paused = 0;
    env.wait_done(100_000);
    sb.finish_drained();
    sb.check_run("full ring");
    if (sb.markers == 0) bcp_error(name, "no word was lost, so the case was not reached");
    if (sb.observed.size() == 0 || sb.observed[sb.observed.size()-1][63:61] == 3'b110)
      bcp_info(name, "the list ends on a loss marker");
    last_marker_check();
  endtask

  // the words dropped at the end are covered by a marker after the last word kept
  function void last_marker_check();
    int last_kept;
    int last_marker;
    last_kept = -1;
    last_marker = -1;
    foreach (sb.observed[i]) begin
      if (sb.observed[i][63:61] == 3'b110) last_marker = i;
      else last_kept = i;
    end
    bcp_info(name, $sformatf("%0d words, last marker at %0d, last other word at %0d, LIST_LOST %0d",
                             sb.observed.size(), last_marker, last_kept,
                             sb.counter_value[BCP_CNT_LIST_LOST]));
  endfunction
endclass

// DR-16: a quiet peer stalls the merge while one lane holds a single and its
// heartbeats run more than 2 us ahead of it.
class bcp_test_merge_stall_2us extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "merge_stall_2us");
    cycle_budget = 45_000;
  endfunction

  task body();
    bcp_case stall;
    longint unsigned start;
    stall = new("merge_stall_2us");
    stall.settings["MODULE_EN"] = "001001";
    start = 64'd5000;
    stall.add_heartbeat(0, 0, 50'(start << 10));
    stall.add_heartbeat(0, 12, 50'(start << 10));
    stall.add_single(4, 0, 50'((start + 10) << 10), 7, 500);
    for (int k = 1; k <= 14; k++) stall.add_heartbeat(4 + 24 * k, 0, 50'((start + 10 + 16 * k) << 10));
    stall.add_single(360, 12, 50'(((start + 10) << 10) + 100), 9, 510);
    stall.add_heartbeat(361, 12, 50'((start + 10 + 16 * 14) << 10));
    stall.add_heartbeat(380, 0, 50'((start + 10 + 16 * 16) << 10));
    stall.add_heartbeat(380, 12, 50'((start + 10 + 16 * 16) << 10));
    stall.stop_offset = 400;
    stall.add_expected_event(bcp_pair_word(0, 7, 12 * 256 + 9, 100, 500, 510));
    play_case(stall);
  endtask
endclass

// DR-17: a 4 KB ring that software leaves unread. With LIST_TAIL one word
// past a 128-byte boundary, the last burst that fits ends one word short of it.
class bcp_test_ring_exactly_full extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "ring_exactly_full");
    cycle_budget = 85_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    sb.settings.list_size = 4096;
    sb.allow_list_loss = 1;
  endfunction

  task body();
    longint unsigned now;
    logic [31:0] head;
    logic [31:0] previous;
    bit slverr;
    sb.load_settings();
    sb.paused = 1;
    sb.start_run();
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + 16_000);
    env.load_links();
    env.enable_links();

    // software takes a single word, so LIST_TAIL sits at 8 past a boundary
    do begin
      env.wait_cycles(100);
      env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    end while (head == sb.tail);
    sb.read_limit = 1;
    sb.service_once();
    sb.read_limit = 0;
    if (sb.tail[6:0] != 7'd8) bcp_error(name, $sformatf("LIST_TAIL %h after one word", sb.tail));

    // wait for the head to stop
    previous = 32'hFFFF_FFFF;
    forever begin
      env.wait_cycles(400);
      env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
      if (head == previous) break;
      if (bcp_cycle() > now + 15_000) bcp_fail("the ring never filled");
      previous = head;
    end
    if (head != (sb.tail + 4096 - 8) % 4096)
      bcp_error(name, $sformatf("writer stopped at LIST_HEAD %h with LIST_TAIL %h", head, sb.tail));

    // software catches up and the run ends normally
    sb.paused = 0;
    env.wait_cycle(now + 16_064);
    sb.finish_run();
    sb.check_run("full ring");
    if (!sb.full_seen) bcp_error(name, "software never saw the ring one word short of full");
  endtask
endclass

// DR-18: lane 0 times out while lane 1 sends only heartbeats for 100 us.
class bcp_test_closed_lane_silent_neighbour extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "closed_lane_silent_neighbour");
    cycle_budget = 65_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.link_timeout = 5;
  endfunction

  task body();
    longint unsigned now;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[0].add_dead(now + 1_000);
    env.links[1].add_silence(now, now + 1_800 + 6_400);
    for (int lane = 2; lane < BCP_LANES; lane++) env.links[lane].add_silence(now, now + 1_800);
    random_traffic(11_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("silent neighbour");
    if (sb.model.timeout_status != 24'h1) bcp_error(name, "only lane 0 was meant to time out");
    if (sb.counter_value[BCP_CNT_SINGLES_IN] == 0) bcp_error(name, "no singles in the run");
    foreach (env.links[i])
      if (env.links[i].lost_singles != 0 || env.links[i].lost_heartbeats != 0)
        bcp_error(name, env.links[i].summary());
  endtask
endclass

// DR-19: LINK_TIMEOUT tops out at 120 us, and a dead module at that limit
// leaves the healthy lanes in range.
class bcp_test_link_timeout_limit extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "link_timeout_limit");
    cycle_budget = 65_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  task body();
    longint unsigned now;
    env.write_expect(BCP_REG_LINK_TIMEOUT, 32'd121, 1);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd100);
    env.write_expect(BCP_REG_LINK_TIMEOUT, 32'd1000, 1);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd100);
    env.write_expect(BCP_REG_LINK_TIMEOUT, 32'd120);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd120);

    // module 7 is dead, the others send only heartbeats until it times out
    sb.settings.link_timeout = 120;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[7].add_dead(now);
    for (int lane = 0; lane < BCP_LANES; lane++) env.links[lane].add_silence(now, now + 7_900);
    random_traffic(10_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("dead module");
    if (sb.model.timeout_status != 24'h80) bcp_error(name, "module 7 was not predicted to time out");
    if (sb.counter_value[BCP_CNT_DROPPED] != 0)
      bcp_error(name, $sformatf("%0d singles dropped", sb.counter_value[BCP_CNT_DROPPED]));

    // the timeout case by hand, at 2 us
    play_cases('{"timeout"});
  endtask
endclass

// DR-20: under KILL_MULTIPLES, good pairs 40 ms apart. A word far ahead of
// the run clock is a range error, so the heartbeats keep to the clock, one
// every 2,000 cycles, and the 40 ms pass in simulated time. Only the first
// gap is 40 ms long, and the later ones are 0.5 ms, to keep the run short.
class bcp_test_opener_gap_40ms extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "opener_gap_40ms");
    cycle_budget = 3_000_000;
  endfunction

  task body();
    bcp_case gap;
    longint unsigned coarse;
    longint unsigned offset;
    int unsigned steps;

    // 1,280 steps of 2,000 ticks make the 40 ms
    if (!$value$plusargs("GAP_STEPS=%d", steps)) steps = 1280;
    gap = new("opener_gap_40ms");
    gap.settings["MODULE_EN"] = "001001";
    gap.settings["POLICY"] = "1";
    gap.settings["LINK_TIMEOUT"] = "0";
    coarse = 64'd1000;
    offset = 0;
    gap.add_heartbeat(offset, 0, 50'(coarse << 10));
    gap.add_heartbeat(offset, 12, 50'(coarse << 10));
    for (int pair = 0; pair < 4; pair++) begin
      longint unsigned pair_time;
      pair_time = (coarse + 100) << 10;
      offset += 4;
      gap.add_single(offset, 0, 50'(pair_time), pair, 400 + pair);
      gap.add_single(offset, 12, 50'(pair_time + 50 + pair), pair, 450 + pair);
      gap.add_expected_event(bcp_pair_word(0, pair, 12 * 256 + pair, 50 + pair, 400 + pair, 450 + pair));
      for (int step = 0; step < (pair == 0 ? steps : 16); step++) begin
        coarse += 2_000;
        offset += 2_000;
        gap.add_heartbeat(offset, 0, 50'(coarse << 10));
        gap.add_heartbeat(offset, 12, 50'(coarse << 10));
      end
    end
    gap.stop_offset = offset + 20;
    play_case(gap);
    if (sb.counter_value[BCP_CNT_PROMPTS] != 4)
      bcp_error(name, $sformatf("PROMPTS %0d, expected 4", sb.counter_value[BCP_CNT_PROMPTS]));
  endtask
endclass

// Random settings for every run: policy, window, delay, separation, rate and
// a few disabled modules.
class bcp_test_settings_rand extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "settings_rand");
    cycle_budget = 105_000;
  endfunction

  function void configure();
    random_time_base();
    sb.model.model_sorter = 1;
  endfunction

  task body();
    for (int run = 0; run < 4; run++) begin
      sb.settings.policy = $urandom_range(2, 0);
      sb.settings.coinc_win = bcp_chance(30) ? $urandom_range(1048, 1000) : $urandom_range(600, 1);
      sb.settings.delay_ofs = $urandom_range(128, 2);
      sb.settings.min_mod_sep = $urandom_range(12, 0);
      sb.settings.module_en = 24'hFF_FFFF;
      repeat ($urandom_range(3, 0)) sb.settings.module_en[$urandom_range(23, 0)] = 1'b0;
      sb.settings.link_timeout = bcp_chance(50) ? 0 : 100;
      env.gen.singles_rate = 1.0e6 * $urandom_range(16, 4);
      env.gen.multiple_percent = $urandom_range(30, 0);
      env.gen.multiple_window = real'(sb.settings.coinc_win);
      scored_random_run(6_000, $sformatf(
                        "run %0d: policy %0d W %0d D %0d sep %0d modules %h rate %0.0f",
                        run, sb.settings.policy, sb.settings.coinc_win, sb.settings.delay_ofs,
                        sb.settings.min_mod_sep, sb.settings.module_en, env.gen.singles_rate));
    end
  endtask
endclass

// Clock jumps and link errors on a few modules: late singles, range errors,
// a timeout after a 2 ms jump, and a lane that runs 30 us ahead.
class bcp_test_ingress_faults extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "ingress_faults");
    cycle_budget = 65_000;
  endfunction

  // the lane 30 us ahead waits on its link, so its buffer can overflow
  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    env.allow_lost_singles = 1;
    sb.settings.link_timeout = 20;
  endfunction

  task body();
    longint unsigned now;
    bcp_single_t late;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[2].add_clock_jump(now + 3_000, 64'sd131_072_000);
    env.links[7].add_clock_jump(now + 2_000, -64'sd327_680);
    env.links[13].add_clock_jump(now + 2_500, 64'sd1_966_080);
    late.time50 = 50'((env.time_base + now + 1_000) * BCP_FINE_PER_TICK - 100_000);
    late.module_id = 5'd7;
    late.crystal = 8'd5;
    late.energy = 12'd1000;
    env.links[7].add_word(now + 1_000, bcp_single_word(late));
    for (int k = 0; k < 4; k++) begin
      env.links[4].add_error_word(now + 1_000 + 1_500 * k);
      env.links[19].add_error_word(now + 1_700 + 900 * k, BCP_KIND_ERROR_B);
    end
    random_traffic(8_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("faults");
    if (!sb.model.timeout_status[2]) bcp_error(name, "lane 2 was not predicted to time out");
    if (sb.model.drop_status[7] !== 1'b1) bcp_error(name, "lane 7 was not predicted to drop a late single");
    if (sb.model.link_error_status != 24'h08_0010) bcp_error(name, "link errors not predicted on lanes 4 and 19");
  endtask
endclass

// Gains, offsets and the energy window, by hand and then at random.
class bcp_test_calibration extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "calibration");
    cycle_budget = 80_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
  endfunction

  task body();
    play_cases('{"calibration"});
    for (int crystal = 0; crystal < 24 * 256; crystal++) begin
      logic [15:0] gain;
      int offset;
      gain = 16'($urandom_range(16'h5000, 16'h3000));
      offset = $urandom_range(800, 0) - 400;
      sb.settings.calibration[crystal] = {10'(offset), gain};
    end
    sb.settings.e_lo = 400;
    sb.settings.e_hi = 3500;
    scored_random_run(12_000, "random calibration");
    if (sb.counter_value[BCP_CNT_REJECTED] == 0) bcp_error(name, "no single fell outside the energy window");
  endtask
endclass

function automatic bcp_base_test bcp_create_scored_test(string name, bcp_env env);
  case (name)
    "model_cases": begin
      bcp_test_model_cases test = new(env);
      return test;
    end
    "prompts_rand": begin
      bcp_test_prompts_rand test = new(env);
      return test;
    end
    "window_edge": begin
      bcp_test_window_edge test = new(env);
      return test;
    end
    "coarse_wrap": begin
      bcp_test_coarse_wrap test = new(env);
      return test;
    end
    "same_crystal": begin
      bcp_test_same_crystal test = new(env);
      return test;
    end
    "equal_times": begin
      bcp_test_equal_times test = new(env);
      return test;
    end
    "policy_triple": begin
      bcp_test_policy_triple test = new(env);
      return test;
    end
    "policy_followers": begin
      bcp_test_policy_followers test = new(env);
      return test;
    end
    "drain_burst": begin
      bcp_test_drain_burst test = new(env);
      return test;
    end
    "reset_mid": begin
      bcp_test_reset_mid test = new(env);
      return test;
    end
    "axi_backpressure": begin
      bcp_test_axi_backpressure test = new(env);
      return test;
    end
    "ring_wrap": begin
      bcp_test_ring_wrap test = new(env);
      return test;
    end
    "run_control": begin
      bcp_test_run_control test = new(env);
      return test;
    end
    "ring_full_drain": begin
      bcp_test_ring_full_drain test = new(env);
      return test;
    end
    "merge_stall_2us": begin
      bcp_test_merge_stall_2us test = new(env);
      return test;
    end
    "ring_exactly_full": begin
      bcp_test_ring_exactly_full test = new(env);
      return test;
    end
    "closed_lane_silent_neighbour": begin
      bcp_test_closed_lane_silent_neighbour test = new(env);
      return test;
    end
    "link_timeout_limit": begin
      bcp_test_link_timeout_limit test = new(env);
      return test;
    end
    "ingress_faults": begin
      bcp_test_ingress_faults test = new(env);
      return test;
    end
    "calibration": begin
      bcp_test_calibration test = new(env);
      return test;
    end
    "settings_rand": begin
      bcp_test_settings_rand test = new(env);
      return test;
    end
    "opener_gap_40ms": begin
      bcp_test_opener_gap_40ms test = new(env);
      return test;
    end
    default: return bcp_create_release_test(name, env);
  endcase
endfunction
