// Couples of singles 100 LSB apart, one couple every 640 LSB, all within D of
// the first, so no delayed window can be decided before the burst has passed.
// Then one single in the first opener's delayed window, held at the stream
// bound while every admitted opener is still waiting.
class bcp_test_delay_buffer_full extends bcp_scored_test;
  localparam int COUPLES = 134;
  localparam int SPACING = 640;
  localparam int PARTNER = 100;
  localparam int LATE_SINGLE = 50;

  function new(bcp_env env);
    super.new(env, "delay_buffer_full");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    sb.model.model_delay_buffer = 1;
  endfunction

  function bcp_case couples(int unsigned policy);
    bcp_case burst;
    longint unsigned start;
    longint unsigned late;
    burst = new($sformatf("policy %0d", policy));
    burst.settings["POLICY"] = $sformatf("%0d", policy);
    burst.settings["DELAY_OFS"] = "128";
    burst.settings["COINC_WIN"] = "262";
    burst.settings["MIN_MOD_SEP"] = "6";
    start = 64'd5000 << 10;

    for (int k = 0; k < COUPLES; k++) begin
      longint unsigned stamp;
      stamp = start + longint'(k) * SPACING;
      burst.add_single(2 + 2 * k, k % 12, 50'(stamp), (7 * k) % 256, 500 + k);
      burst.add_single(3 + 2 * k, k % 12 + 12, 50'(stamp + PARTNER), (11 * k) % 256, 900 + k);
    end

    // every lane holds the stream bound at the late single
    late = start + 128 * 1024 + LATE_SINGLE;
    for (int lane = 0; lane < BCP_LANES; lane++) burst.add_heartbeat(300, lane, 50'(late));
    burst.add_single(400, 12, 50'(late), 200, 1500);

    // release
    for (int beat = 0; beat < 4; beat++)
      for (int lane = 0; lane < BCP_LANES; lane++)
        burst.add_heartbeat(700 + 16 * beat, lane, 50'(start + ((600 + 16 * beat) << 10)));
    burst.stop_offset = 800;
    return burst;
  endfunction

  task body();
    int unsigned expected[3];
    expected = '{141, 13, 13};
    for (int policy = 0; policy < 3; policy++) begin
      bcp_case burst;
      burst = couples(policy);
      play_case(burst, 0);
      if (sb.model.counter[BCP_CNT_DELAY_OVERFLOWS] != expected[policy])
        bcp_error(name, $sformatf("policy %0d: model has %0d delay overflows, the burst makes %0d",
                                  policy, sb.model.counter[BCP_CNT_DELAY_OVERFLOWS],
                                  expected[policy]));
      if (sb.model.counter[BCP_CNT_DELAYS] != 1 || sb.model.counter[BCP_CNT_PROMPTS] != COUPLES)
        bcp_error(name, $sformatf("policy %0d: model has %0d delays and %0d prompts", policy,
                                  sb.model.counter[BCP_CNT_DELAYS],
                                  sb.model.counter[BCP_CNT_PROMPTS]));
    end
  endtask
endclass

// Every register against its reset value after the first reset and after a
// reset that follows a scored run and a write of every writable register.
class bcp_test_register_reset extends bcp_scored_test;
  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
  } register_value_t;

  function new(bcp_env env);
    super.new(env, "register_reset");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  task expect_reset_values(string label);
    register_value_t expected_values[$];
    expected_values = '{'{BCP_REG_ID, BCP_ID_VALUE}, '{BCP_REG_RUN, 0}, '{BCP_REG_CONFIG, 32'h1},
               '{BCP_REG_STATUS, 0}, '{BCP_REG_IRQ_STATUS, 0}, '{BCP_REG_IRQ_EN, 0},
               '{BCP_REG_MODULE_EN, 32'h00FF_FFFF}, '{BCP_REG_LINK_TIMEOUT, 100},
               '{BCP_REG_COINC_WIN, 262}, '{BCP_REG_DELAY_OFS, 64}, '{BCP_REG_POLICY, 0},
               '{BCP_REG_MIN_MOD_SEP, 6}, '{BCP_REG_E_LO, 0}, '{BCP_REG_E_HI, 4095},
               '{BCP_REG_CAL_ADDR, 0}, '{BCP_REG_HIST_BASE, 0}, '{BCP_REG_RADIAL_BINS, 256},
               '{BCP_REG_TOF_BINS, 8}, '{BCP_REG_TOF_BIN_W, 100}, '{BCP_REG_NUM_PLANES, 1},
               '{BCP_REG_LUT_ADDR, 0}, '{BCP_REG_LIST_BASE, 0}, '{BCP_REG_LIST_SIZE, 4096},
               '{BCP_REG_LIST_TAIL, 0}, '{BCP_REG_LIST_HEAD, 0}, '{BCP_REG_LIST_IRQ_LEVEL, 0},
               '{BCP_REG_TIMEOUT_STATUS, 0}, '{BCP_REG_LINK_ERROR_STATUS, 0},
               '{BCP_REG_DROP_STATUS, 0}};
    for (int i = 0; i < BCP_COUNTERS; i++) expected_values.push_back('{bcp_counter_addr(i), 0});
    foreach (expected_values[i]) begin
      logic [31:0] value;
      bit slverr;
      env.read_reg(expected_values[i].addr, value, slverr);
      if (slverr || value !== expected_values[i].value)
        bcp_error(name, $sformatf("%s: register %h reads %h, PSLVERR %0d, reset value %h", label,
                                  expected_values[i].addr, value, slverr, expected_values[i].value));
    end
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, {label, ": irq high after reset"});
  endtask

  // Bit-field registers take all ones and keep only their fields. The others
  // take both ends of their ranges, the last one written staying.
  task write_every_register();
    register_value_t writes[$];
    writes = '{'{BCP_REG_CONFIG, 32'hFFFF_FFFF}, '{BCP_REG_IRQ_EN, 32'hFFFF_FFFF},
               '{BCP_REG_MODULE_EN, 32'hFFFF_FFFF}, '{BCP_REG_MODULE_EN, 32'h00A5_0F3C},
               '{BCP_REG_LINK_TIMEOUT, 120}, '{BCP_REG_LINK_TIMEOUT, 0},
               '{BCP_REG_COINC_WIN, 1048}, '{BCP_REG_COINC_WIN, 1}, '{BCP_REG_DELAY_OFS, 2},
               '{BCP_REG_DELAY_OFS, 128}, '{BCP_REG_POLICY, 2}, '{BCP_REG_MIN_MOD_SEP, 0},
               '{BCP_REG_MIN_MOD_SEP, 12}, '{BCP_REG_E_LO, 4095}, '{BCP_REG_E_HI, 0},
               '{BCP_REG_CAL_ADDR, 6143}, '{BCP_REG_HIST_BASE, 32'hFFFF_FFF8},
               '{BCP_REG_RADIAL_BINS, 1}, '{BCP_REG_RADIAL_BINS, 384}, '{BCP_REG_TOF_BINS, 1},
               '{BCP_REG_TOF_BINS, 16}, '{BCP_REG_TOF_BIN_W, 1}, '{BCP_REG_TOF_BIN_W, 4095},
               '{BCP_REG_NUM_PLANES, 256}, '{BCP_REG_LUT_ADDR, 255},
               '{BCP_REG_LIST_BASE, 32'hFFFF_E000}, '{BCP_REG_LIST_SIZE, 8192},
               '{BCP_REG_LIST_TAIL, 32'h1FF8}, '{BCP_REG_LIST_IRQ_LEVEL, 32'h180}};
    foreach (writes[i]) begin
      logic [31:0] expected;
      expected = writes[i].value;
      if (writes[i].addr == BCP_REG_CONFIG) expected = 32'h7;
      if (writes[i].addr == BCP_REG_IRQ_EN) expected = 32'h3F;
      if (writes[i].addr == BCP_REG_MODULE_EN) expected = writes[i].value & 32'h00FF_FFFF;
      env.write_expect(writes[i].addr, writes[i].value);
      env.read_expect(writes[i].addr, expected);
    end
  endtask

  task body();
    logic [31:0] value;
    bit slverr;
    expect_reset_values("first reset");

    // a run that leaves counters, status and DONE set
    sb.settings.policy = 2;
    sb.settings.coinc_win = 400;
    sb.settings.delay_ofs = 32;
    sb.settings.min_mod_sep = 4;
    sb.settings.e_lo = 100;
    sb.settings.link_timeout = 50;
    sb.settings.module_en = 24'hFF_FFFF;
    sb.settings.module_en[7] = 1'b0;
    scored_random_run(6_000, "before reset");
    env.read_reg(BCP_REG_SINGLES_IN, value, slverr);
    if (value == 0) bcp_error(name, "the run before the reset counted no single");

    write_every_register();
    env.wait_cycles(4);
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with DONE set and every source enabled");

    env.enable_links('0);
    env.reset();
    sb.forget_state();
    expect_reset_values("reset after a run");
  endtask
endclass

// Scored runs at the ends of the coincidence settings, one per policy.
class bcp_test_settings_extremes extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "settings_extremes");
    cycle_budget = 80_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    env.gen.multiple_percent = 20;
  endfunction

  task body();
    int unsigned settings[3][4];
    // policy, COINC_WIN, DELAY_OFS, MIN_MOD_SEP
    settings = '{'{0, 1, 2, 12}, '{1, 1048, 128, 0}, '{2, 1048, 2, 12}};
    foreach (settings[run]) begin
      sb.settings.policy = settings[run][0];
      sb.settings.coinc_win = settings[run][1];
      sb.settings.delay_ofs = settings[run][2];
      sb.settings.min_mod_sep = settings[run][3];
      env.gen.multiple_window = real'(settings[run][1]);
      scored_random_run(8_000, $sformatf("policy %0d, W %0d, D %0d, fan %0d", settings[run][0],
                                         settings[run][1], settings[run][2], settings[run][3]));
      if (settings[run][1] > 1 && sb.model.counter[BCP_CNT_PROMPTS] == 0)
        bcp_error(name, $sformatf("run %0d made no prompt pair", run));
    end
  endtask
endclass

// Every read of the first half of set 0 gets an error response, in SUBTRACT
// mode. The increments to those words are dropped into SATURATED and the
// words are never written, so every word is checked.
class bcp_test_hist_read_errors extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_read_errors");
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

    hist.enabled = 1;
    hist.separate = 0;
    random_geometry();
    hist.base = 32'h1000_0000 + 32'(8 * $urandom_range(1 << 16, 0));
    hist.read_error_base = 64'(hist.base);
    hist.read_error_bytes = hist.set_bytes() / 2;
    bcp_info(name, $sformatf("base %h, %0d radial bins, %0d ToF bins of %0d, %0d planes", hist.base,
                             hist.radial_bins, hist.tof_bins, hist.tof_bin_w, hist.num_planes));
    sb.load_settings();
    env.dram.error_resp = bcp_chance(50) ? 2'b10 : 2'b11;
    env.dram.add_error_range(hist.base, hist.set_bytes() / 2);
    read_errors = env.dram.read_errors;
    write_errors = env.dram.write_errors;
    env.write_expect(BCP_REG_IRQ_EN, 32'h20);

    sb.start_run();
    start_traffic(16_000);
    env.wait_cycle(env.last_run().start_cycle + 16_000);
    env.wait_cycles(64);
    sb.finish_run();
    env.dram.clear_error_ranges();
    env.dram.error_resp = 2'b10;
    sb.check_run("read errors");

    if (env.dram.read_errors == read_errors) bcp_error(name, "no histogram read met the error range");
    if (env.dram.write_errors != write_errors)
      bcp_error(name, $sformatf("%0d write errors from a read error range",
                                env.dram.write_errors - write_errors));
    if (hist.saturated == 0) bcp_error(name, "no increment was dropped");
    bcp_info(name, $sformatf("%0d failed reads, %0d increments dropped or saturated",
                             env.dram.read_errors - read_errors, hist.saturated));

    // status, interrupt and counter
    env.read_expect(BCP_REG_BUS_ERRORS, env.dram.read_errors - read_errors);
    env.read_expect(BCP_REG_STATUS, 32'hC, 32'hF);
    env.read_expect(BCP_REG_IRQ_STATUS, 32'h21, 32'h21);
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with BUS_ERROR set and enabled");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);

    // a clean run over the same words, scored in full
    hist.read_error_bytes = 0;
    sb.load_settings();
    sb.start_run();
    env.read_expect(BCP_REG_STATUS, 32'h1, 32'hF);
    random_traffic(6_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("after read errors");
    env.read_expect(BCP_REG_STATUS, 32'h4, 32'hF);
    hist.enabled = 0;
  endtask
endclass

// The table windows word by word: unused bits ignored on write and zero on
// read, the offset not sign-extended, exactly 3 wait states on a read and
// none on a write, and both addresses wrapping after a read and a write.
class bcp_test_table_windows extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "table_windows");
    cycle_budget = 40_000;
  endfunction

  task timed_write(input logic [11:0] addr, input logic [31:0] data, output int unsigned span);
    longint unsigned issued;
    bit slverr;
    @(env.sys.cb);
    issued = bcp_cycle();
    env.write_reg(addr, data, slverr);
    span = int'(env.apb.last_cycle - issued);
    if (slverr) bcp_error(name, $sformatf("write of %h to %h got PSLVERR", data, addr));
  endtask

  task check_window(string label, logic [11:0] address_reg, logic [11:0] data_reg, int last,
                    logic [31:0] written, logic [31:0] expected);
    logic [31:0] data;
    int unsigned plain_span;
    int unsigned write_span;
    int unsigned read_span;
    bit slverr;

    // write and read back the last entry, each wrapping the address
    env.write_expect(address_reg, last);
    timed_read(address_reg, data, slverr, plain_span);
    timed_write(data_reg, written, write_span);
    env.read_expect(address_reg, 0);
    env.write_expect(address_reg, last);
    timed_read(data_reg, data, slverr, read_span);
    env.read_expect(address_reg, 0);

    if (slverr || data !== expected)
      bcp_error(name, $sformatf("%s: wrote %h, read %h%s, expected %h", label, written, data,
                                bcp_note(slverr, " PSLVERR"), expected));
    if (write_span != plain_span)
      bcp_error(name, $sformatf("%s: write took %0d cycles against %0d for a register", label,
                                write_span, plain_span));
    if (read_span != plain_span + 3)
      bcp_error(name, $sformatf("%s: read took %0d cycles against %0d for a register, not 3 wait states",
                                label, read_span, plain_span));
  endtask

  task body();
    check_window("CAL_DATA negative offset", BCP_REG_CAL_ADDR, BCP_REG_CAL_DATA, 6143,
                 32'hFFFF_1234, 32'h03FF_1234);
    check_window("CAL_DATA lowest offset", BCP_REG_CAL_ADDR, BCP_REG_CAL_DATA, 6143,
                 32'hAA00_FFFF, 32'h0200_FFFF);
    check_window("CAL_DATA positive offset", BCP_REG_CAL_ADDR, BCP_REG_CAL_DATA, 6143,
                 32'h51FF_0001, 32'h01FF_0001);
    check_window("LUT_DATA valid", BCP_REG_LUT_ADDR, BCP_REG_LUT_DATA, 255, 32'hFFFF_FF2A,
                 32'h0000_012A);
    check_window("LUT_DATA not valid", BCP_REG_LUT_ADDR, BCP_REG_LUT_DATA, 255, 32'h8000_FEFF,
                 32'h0000_00FF);

    // the tables now hold other data, so the next run loads them whole
    sb.calibration_loaded = 0;
    sb.settings.calibration[6143] = 26'h1FF_0001;
    sb.settings.calibration[5900] = 26'h200_8000;
    scored_random_run(5_000, "after the window checks");
  endtask
endclass

// Bursts of singles within DISORDER on single lanes, so their sorters fill
// with entries above B. Lane 3 overflows once and keeps the waiting single,
// lane 5 overflows and then drops it as late, lane 7 has a heartbeat lift
// half its entries to B first and has no overflow, and lane 9 overflows on
// each of its last four singles. Lanes 15 and 21 give some of them partners.
class bcp_test_sorter_overflow extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "sorter_overflow");
    cycle_budget = 30_000;
  endfunction

  function void configure();
    sb.model.model_sorter = 1;
  endfunction

  function bcp_case bursts();
    bcp_case stimulus;
    longint unsigned start;
    int lanes[6];
    stimulus = new("bursts");
    stimulus.settings["MODULE_EN"] = "2082A8";
    start = 64'd5000 << 10;
    lanes = '{3, 5, 7, 9, 15, 21};
    foreach (lanes[i]) stimulus.add_heartbeat(0, lanes[i], 50'(start - 2048));

    for (int k = 0; k < 9; k++) begin
      stimulus.add_single(10 + k, 3, 50'(start + 1000 * k), 16 * k + 1, 600 + k);
      if (k % 4 == 0) stimulus.add_single(10 + k, 15, 50'(start + 1000 * k + 100), 16 * k + 2, 700);
    end

    for (int k = 0; k < 8; k++)
      stimulus.add_single(40 + k, 5, 50'(start + 20_000 + 1000 * k), 16 * k + 3, 800 + k);
    stimulus.add_single(48, 5, 50'(start + 20_000 - 300), 200, 900);

    for (int k = 0; k < 8; k++)
      stimulus.add_single(70 + k, 7, 50'(start + 40_000 + 1000 * k), 16 * k + 4, 1000 + k);
    stimulus.add_heartbeat(78, 7, 50'(start + 40_000 + 3500));
    stimulus.add_single(79, 7, 50'(start + 48_000), 201, 1100);

    for (int k = 0; k < 12; k++) begin
      stimulus.add_single(100 + k, 9, 50'(start + 60_000 + 1000 * k), 16 * k + 5, 1200 + k);
      if (k inside {0, 1, 5, 11})
        stimulus.add_single(100 + k, 21, 50'(start + 60_000 + 1000 * k + 100), 16 * k + 6, 1300);
    end

    // release
    for (int beat = 0; beat < 3; beat++)
      foreach (lanes[i])
        stimulus.add_heartbeat(200 + 16 * beat, lanes[i], 50'(start + ((150 + 16 * beat) << 10)));
    stimulus.stop_offset = 260;
    return stimulus;
  endfunction

  task body();
    play_case(bursts(), 0);
    if (sb.model.counter[BCP_CNT_SORTER_OVERFLOWS] != 6 || sb.model.counter[BCP_CNT_DROPPED] != 1)
      bcp_error(name, $sformatf("model has %0d sorter overflows and %0d drops, the bursts make 6 and 1",
                                sb.model.counter[BCP_CNT_SORTER_OVERFLOWS],
                                sb.model.counter[BCP_CNT_DROPPED]));
    if (sb.counter_value[BCP_CNT_PROMPTS] == 0) bcp_error(name, "no prompt pair");
    env.read_expect(BCP_REG_DROP_STATUS, 32'h20);
  endtask
endclass

// Gate edges that no stream bound can stamp. A run without a link word has
// no seed and writes no gate word. In the next run the edges before the first
// bound are held one per input, with later edges of that input merged into
// the held word, and stamped with the first bound. Edges in IDLE between the
// runs are ignored.
class bcp_test_gate_before_seed extends bcp_scored_test;
  localparam longint unsigned FIRST_COARSE = 5000;

  function new(bcp_env env);
    super.new(env, "gate_before_seed");
    cycle_budget = 40_000;
  endfunction

  // lanes 0 and 12 open together at the first bound, then three pairs
  function bcp_case late_links();
    bcp_case stimulus;
    longint unsigned start;
    stimulus = new("late links");
    stimulus.settings["MODULE_EN"] = "001001";
    start = (FIRST_COARSE << 10) + 600;
    stimulus.add_heartbeat(300, 0, 50'(start));
    stimulus.add_heartbeat(300, 12, 50'(start));
    for (int k = 0; k < 3; k++) begin
      stimulus.add_single(320 + 10 * k, 0, 50'(start + 10_000 * (k + 1)), 40 + k, 500);
      stimulus.add_single(320 + 10 * k, 12, 50'(start + 10_000 * (k + 1) + 150), 60 + k, 520);
    end
    for (int beat = 0; beat < 4; beat++) begin
      stimulus.add_heartbeat(400 + 16 * beat, 0, 50'(start + ((100 + 16 * beat) << 10)));
      stimulus.add_heartbeat(400 + 16 * beat, 12, 50'(start + ((100 + 16 * beat) << 10)));
    end
    stimulus.stop_offset = 520;
    return stimulus;
  endfunction

  // edges relative to the cycle in which RUN = 1 is written
  task edges_after_start();
    longint unsigned now;
    while (!env.running) @(env.sys.cb);
    now = bcp_cycle();
    env.gate.set_level(now + 30, 1, 1'b1);
    env.gate.set_level(now + 50, 1, 1'b0);
    env.gate.set_level(now + 70, 1, 1'b1);
    env.gate.set_level(now + 40, 2, 1'b1);
    env.gate.set_level(now + 420, 3, 1'b1);
    env.gate.set_level(now + 470, 3, 1'b0);
  endtask

  task body();
    logic [63:0] expected[$];

    // a run without a seed
    sb.gate_inputs_unchecked = 4'hF;
    env.enable_links('0);
    sb.load_settings();
    sb.start_run();
    env.gate.add_pulses(0, bcp_cycle() + 20, 60, 20, 4);
    env.gate.add_pulses(2, bcp_cycle() + 50, 100, 30, 2);
    env.wait_cycles(400);
    sb.finish_run();
    sb.check_run("no seed");
    if (sb.observed.size() != 0)
      bcp_error(name, $sformatf("%0d list words from a run without a seed, the first %s",
                                sb.observed.size(), bcp_word_text(sb.observed[0])));

    // IDLE
    env.gate.add_pulses(0, bcp_cycle() + 20, 40, 10, 3);
    env.gate.set_level(bcp_cycle() + 30, 3, 1'b1);
    env.gate.set_level(bcp_cycle() + 90, 3, 1'b0);
    env.wait_cycles(200);

    // edges before the first bound
    sb.gate_inputs_unchecked = 4'b0110;
    fork
      edges_after_start();
    join_none
    foreach (env.links[i]) env.links[i].heartbeats_on = 0;
    play_case(late_links(), 0);
    foreach (env.links[i]) env.links[i].heartbeats_on = 1;

    expected = '{bcp_gate_word(1, 1'b1, 40'(FIRST_COARSE)), bcp_gate_word(2, 1'b1, 40'(FIRST_COARSE))};
    if (sb.unchecked_gates.size() != 2)
      bcp_error(name, $sformatf("%0d gate words on inputs 1 and 2, expected 2",
                                sb.unchecked_gates.size()));
    foreach (sb.unchecked_gates[i]) begin
      int index;
      index = int'(sb.unchecked_gates[i][41:40]) - 1;
      if (index < 0 || index > 1 || sb.unchecked_gates[i] !== expected[index])
        bcp_error(name, $sformatf("gate word %s, expected one of %s and %s",
                                  bcp_word_text(sb.unchecked_gates[i]), bcp_word_text(expected[0]),
                                  bcp_word_text(expected[1])));
    end
    if (sb.gate_words != 4) bcp_error(name, $sformatf("%0d gate words, expected 4", sb.gate_words));
    sb.gate_inputs_unchecked = '0;
  endtask
endclass

// Generator traffic with 16 Mcps bursts on three modules, so that their
// sorters fill within the disorder span and release their earliest entries
// by force. The model predicts every overflow and the drops that follow.
class bcp_test_sorter_bursts extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "sorter_bursts");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.model.model_sorter = 1;
    // A link takes at most one word every second cycle, so a 16 Mcps burst
    // that meets a merge stall can fill its link buffer. The model scores the
    // singles that the links delivered, so overflows and drops stay exact.
    env.allow_lost_singles = 1;
  endfunction

  task body();
    longint unsigned now;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.add_burst(2, now + 1_000, now + 3_000, 16.0e6);
    env.gen.add_burst(9, now + 2_500, now + 4_500, 16.0e6);
    env.gen.add_burst(17, now + 5_000, now + 7_000, 16.0e6);
    random_traffic(9_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("bursts");
    bcp_info(name, $sformatf("%0d sorter overflows, %0d dropped",
                             sb.counter_value[BCP_CNT_SORTER_OVERFLOWS],
                             sb.counter_value[BCP_CNT_DROPPED]));
    if (sb.model.counter[BCP_CNT_SORTER_OVERFLOWS] == 0)
      bcp_error(name, "the bursts never filled a sorter");
  endtask
endclass

// Module d pairs with module 2d mod 24 for every d, one window each, so that
// every ring distance, the wrap past module 23 included, meets MIN_MOD_SEP at
// 6, 12 and 0. The pair of two singles in module 0 never counts. No lane
// carries more than three singles, because the merge waits for the final
// heartbeats and a longer train would fill the lane's sorter.
class bcp_test_fan_edges extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "fan_edges");
    cycle_budget = 30_000;
  endfunction

  function bcp_case partners(int unsigned fan);
    bcp_case stimulus;
    longint unsigned start;
    stimulus = new($sformatf("fan %0d", fan));
    stimulus.settings["MIN_MOD_SEP"] = $sformatf("%0d", fan);
    start = 64'd5000 << 10;
    for (int distance = 0; distance < BCP_LANES; distance++) begin
      longint unsigned stamp;
      stamp = start + 3000 * distance;
      stimulus.add_single(2 + 2 * distance, distance, 50'(stamp), distance, 700);
      stimulus.add_single(3 + 2 * distance, (2 * distance) % BCP_LANES, 50'(stamp + 100),
                          100 + distance, 800);
    end
    for (int beat = 0; beat < 3; beat++)
      for (int lane = 0; lane < BCP_LANES; lane++)
        stimulus.add_heartbeat(200 + 16 * beat, lane, 50'(start + ((150 + 16 * beat) << 10)));
    stimulus.stop_offset = 260;
    return stimulus;
  endfunction

  task body();
    int unsigned fans[3];
    int unsigned expected[3];
    fans = '{6, 12, 0};
    expected = '{13, 1, 23};
    foreach (fans[i]) begin
      play_case(partners(fans[i]), 0);
      if (sb.model.counter[BCP_CNT_PROMPTS] != expected[i])
        bcp_error(name, $sformatf("fan %0d: model has %0d prompts, the partners make %0d", fans[i],
                                  sb.model.counter[BCP_CNT_PROMPTS], expected[i]));
    end
  endtask
endclass

// Histogram runs at the ends of the geometry registers: 384 radial bins with
// 16 ToF bins and one plane per ring pair, then one radial bin and one ToF
// bin, then an odd RADIAL_BINS with five ToF bins, so two words a LOR, and
// valid planes at and above NUM_PLANES.
class bcp_test_hist_geometry_edges extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_geometry_edges");
    cycle_budget = 90_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
  endfunction

  task run_geometry(string label, bit separate);
    hist.enabled = 1;
    hist.separate = separate;
    hist.base = 32'h2000_0000 + 32'(8 * $urandom_range(1 << 16, 0));
    sb.load_settings();
    sb.start_run();
    random_traffic(8_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run(label);
    bcp_info(name, $sformatf("%s: %0d prompts and %0d delays binned, %0d out of range", label,
                             hist.binned_prompts, hist.binned_delays, hist.out_of_range));
  endtask

  task body();
    hist.radial_bins = 384;
    hist.tof_bins = 16;
    hist.tof_bin_w = 4095;
    hist.plane_per_ring_pair();
    run_geometry("384 radial bins, 16 ToF bins", 1);
    if (hist.binned_prompts == 0) bcp_error(name, "no prompt binned with the widest geometry");

    hist.radial_bins = 1;
    hist.tof_bins = 1;
    hist.tof_bin_w = 300;
    michelogram(15);
    run_geometry("one radial bin, one ToF bin", 0);
    if (hist.out_of_range == 0) bcp_error(name, "nothing out of range with one radial bin");

    hist.radial_bins = 255;
    hist.tof_bins = 5;
    hist.tof_bin_w = 33;
    michelogram(3);
    hist.num_planes = 40;
    run_geometry("255 radial bins, 5 ToF bins, 40 planes", 0);
    if (hist.binned_prompts == 0 || hist.out_of_range == 0)
      bcp_error(name, "the odd geometry binned nothing or lost nothing to its limits");
    hist.enabled = 0;
  endtask
endclass

function automatic bcp_base_test bcp_create_feature_test(string name, bcp_env env);
  case (name)
    "delay_buffer_full": begin
      bcp_test_delay_buffer_full test = new(env);
      return test;
    end
    "register_reset": begin
      bcp_test_register_reset test = new(env);
      return test;
    end
    "settings_extremes": begin
      bcp_test_settings_extremes test = new(env);
      return test;
    end
    "hist_read_errors": begin
      bcp_test_hist_read_errors test = new(env);
      return test;
    end
    "table_windows": begin
      bcp_test_table_windows test = new(env);
      return test;
    end
    "sorter_overflow": begin
      bcp_test_sorter_overflow test = new(env);
      return test;
    end
    "gate_before_seed": begin
      bcp_test_gate_before_seed test = new(env);
      return test;
    end
    "sorter_bursts": begin
      bcp_test_sorter_bursts test = new(env);
      return test;
    end
    "fan_edges": begin
      bcp_test_fan_edges test = new(env);
      return test;
    end
    "hist_geometry_edges": begin
      bcp_test_hist_geometry_edges test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
