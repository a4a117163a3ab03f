// AXI handshakes at the master port, by channel and ID
class bcp_axi_counter;
  virtual bcp_axi_if vif;
  longint unsigned aw[2];
  longint unsigned b[2];
  longint unsigned ar;
  longint unsigned r;
  bit w_open;

  function new(virtual bcp_axi_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    aw = '{0, 0};
    b = '{0, 0};
    ar = 0;
    r = 0;
    w_open = 0;
  endfunction

  function bit all_in_flight();
    return aw[0] > b[0] && aw[1] > b[1] && ar > r;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        clear();
        continue;
      end
      if (vif.cb.awvalid && vif.awready) aw[vif.cb.awid == `BCP_ID_LIST ? 0 : 1]++;
      if (vif.bvalid && vif.cb.bready) b[vif.bid == `BCP_ID_LIST ? 0 : 1]++;
      if (vif.cb.arvalid && vif.arready) ar++;
      if (vif.rvalid && vif.cb.rready) r++;
      if (vif.cb.wvalid && vif.wready) w_open = !vif.cb.wlast;
    end
  endtask
endclass

class bcp_release_test extends bcp_scored_test;
  bcp_hist_model hist;

  function new(bcp_env env, string name);
    super.new(env, name);
    hist = sb.hist.model;
  endfunction

  // Waits by delay rather than by edge, since every process that wakes in
  // each cycle costs simulation time. Lands half a nanosecond after the edge.
  task sleep_until(longint unsigned cycle);
    if (cycle > bcp_cycle()) #(bcp_edge_time(cycle) - $realtime + 0.5);
  endtask

  task sleep(longint unsigned cycles);
    sleep_until(bcp_cycle() + cycles);
  endtask

  // one APB access and the edges it took from the call
  task timed_read(input logic [11:0] addr, output logic [31:0] data, output bit slverr,
                  output int unsigned span);
    longint unsigned issued;
    @(env.sys.cb);
    issued = bcp_cycle();
    env.read_reg(addr, data, slverr);
    span = int'(env.apb.last_cycle - issued);
  endtask

  function logic [25:0] random_calibration_entry();
    logic [15:0] gain;
    if (bcp_chance(2)) gain = bcp_chance(50) ? 16'h0000 : 16'hFFFF;
    else gain = 16'($urandom_range(16'h6000, 16'h2000));
    return {10'($urandom_range(1023, 0)), gain};
  endfunction

  function void random_calibration();
    for (int crystal = 0; crystal < 24 * 256; crystal++)
      sb.settings.calibration[crystal] = random_calibration_entry();
  endfunction

  // a late single on a lane that has seen traffic for a while
  function void late_single(int lane, longint unsigned cycle, int crystal);
    bcp_single_t late;
    late.time50 = 50'((env.time_base + cycle) * BCP_FINE_PER_TICK - 200_000);
    late.module_id = 5'(lane);
    late.crystal = 8'(crystal);
    late.energy = 12'd2000;
    env.links[lane].add_word(cycle, bcp_single_word(late));
  endfunction
endclass

// A random table with the extremes of gain and offset, read back in part
// through the window, then traffic scored by the model.
class bcp_test_calib_table extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "calib_table");
    cycle_budget = 150_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  task read_entry(int crystal, bit set_address);
    logic [31:0] data;
    logic [31:0] address;
    int unsigned plain_span;
    int unsigned window_span;
    bit slverr;
    if (set_address) sb.write(BCP_REG_CAL_ADDR, crystal);
    timed_read(BCP_REG_CAL_ADDR, address, slverr, plain_span);
    if (address != crystal) bcp_error(name, $sformatf("CAL_ADDR %0d, expected %0d", address, crystal));
    timed_read(BCP_REG_CAL_DATA, data, slverr, window_span);
    if (slverr || data[25:0] != sb.sram[crystal])
      bcp_error(name, $sformatf("CAL_DATA at %0d read %h%s, written %h", crystal, data,
                                bcp_note(slverr, "PSLVERR"), sb.sram[crystal]));
    if (data[31:26] != 0 && data[31:26] != {6{data[25]}})
      bcp_error(name, $sformatf("CAL_DATA at %0d read %h, bits 31..26 neither zero nor the offset sign",
                                crystal, data));
    if (window_span > plain_span + 4)
      bcp_error(name, $sformatf("CAL_DATA read took %0d cycles against %0d for CAL_ADDR",
                                window_span, plain_span));
    env.read_expect(BCP_REG_CAL_ADDR, (crystal + 1) % 6144);
  endtask

  task body();
    int picks[$];
    logic [31:0] data;
    bit slverr;

    random_calibration();
    sb.settings.calibration[0] = {10'h200, 16'hFFFF};
    sb.settings.calibration[6143] = {10'h1FF, 16'h0000};
    sb.settings.e_lo = 350;
    sb.settings.e_hi = 3700;
    sb.load_settings();

    // 6144 writes from 0 leave CAL_ADDR wrapped to 0
    env.read_expect(BCP_REG_CAL_ADDR, 0);
    env.read_reg(BCP_REG_CAL_DATA, data, slverr);
    if (slverr || data[25:0] != sb.sram[0]) bcp_error(name, $sformatf("CAL_DATA at 0 read %h", data));
    env.read_expect(BCP_REG_CAL_ADDR, 1);

    // a sample read back, the last entry wrapping CAL_ADDR
    picks = '{6143, 255, 256, 3071, 3072};
    repeat (40) picks.push_back($urandom_range(6142, 1));
    foreach (picks[i]) read_entry(picks[i], 1);
    sb.write(BCP_REG_CAL_ADDR, 100);
    for (int crystal = 100; crystal < 108; crystal++) read_entry(crystal, 0);

    scored_random_run(16_000, "random table");
    if (sb.counter_value[BCP_CNT_REJECTED] == 0) bcp_error(name, "no single fell outside the energy window");
    if (sb.counter_value[BCP_CNT_ACCEPTED] == 0) bcp_error(name, "no single accepted");

    // the run leaves the table alone
    repeat (8) read_entry($urandom_range(6143, 0), 1);
  endtask
endclass

class bcp_test_calib_window_edges extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "calib_window_edges");
    cycle_budget = 90_000;
  endfunction

  task body();
    play_cases('{"calib_window_edges", "calib_window_top", "calib_window_zero"});
  endtask
endclass

// DR-1: a heartbeat releases a full sorter of singles whose offsets reorder
// them behind a merge bound that has already jumped ahead.
class bcp_test_calib_resort_batch extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "calib_resort_batch");
    cycle_budget = 60_000;
  endfunction

  task body();
    play_cases('{"calib_resort_batch"});
    if (sb.counter_value[BCP_CNT_DROPPED] != 0)
      bcp_error(name, $sformatf("DROPPED %0d", sb.counter_value[BCP_CNT_DROPPED]));
  endtask
endclass

// The table windows refuse every access outside IDLE and leave both tables
// and both addresses as they were.
class bcp_test_calib_apb_running extends bcp_release_test;
  int unsigned cal_address;
  int unsigned lut_address;

  function new(bcp_env env);
    super.new(env, "calib_apb_running");
    cycle_budget = 200_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 10.0e6;
  endfunction

  task refuse_accesses(string state);
    logic [31:0] data;
    bit slverr;
    env.write_expect(BCP_REG_CAL_ADDR, (cal_address + 77) % 6144, 1);
    env.write_expect(BCP_REG_CAL_DATA, $urandom, 1);
    env.write_expect(BCP_REG_LUT_ADDR, (lut_address + 9) % 256, 1);
    env.write_expect(BCP_REG_LUT_DATA, $urandom, 1);
    env.read_reg(BCP_REG_CAL_DATA, data, slverr);
    if (!slverr) bcp_error(name, $sformatf("CAL_DATA read while %s gave %h without PSLVERR", state, data));
    env.read_reg(BCP_REG_LUT_DATA, data, slverr);
    if (!slverr) bcp_error(name, $sformatf("LUT_DATA read while %s gave %h without PSLVERR", state, data));
    env.read_expect(BCP_REG_CAL_ADDR, cal_address);
    env.read_expect(BCP_REG_LUT_ADDR, lut_address);
  endtask

  task expect_state(logic [1:0] state);
    env.read_expect(BCP_REG_STATUS, {30'd0, state}, 32'h3);
  endtask

  task body();
    logic [31:0] data;
    bit slverr;

    random_calibration();
    foreach (hist.plane_lut[i]) hist.plane_lut[i] = 9'($urandom_range(511, 0));
    sb.load_settings();
    sb.hist.load_lut();
    cal_address = $urandom_range(6143, 0);
    lut_address = $urandom_range(255, 0);
    sb.write(BCP_REG_CAL_ADDR, cal_address);
    sb.write(BCP_REG_LUT_ADDR, lut_address);

    // a small ring that software stops reading holds the drain
    sb.settings.list_size = 256;
    sb.allow_list_loss = 1;
    sb.write(BCP_REG_LIST_SIZE, 256);
    env.dram.clear_regions();
    env.dram.add_region("list", sb.settings.list_base, 256);
    sb.start_run();
    start_traffic(6_000);
    env.wait_cycles(1_500);
    expect_state(`BCP_STATE_RUNNING);
    refuse_accesses("running");
    env.wait_cycles(1_500);
    sb.paused = 1;
    env.wait_cycles(3_000);
    env.stop_run();
    sb.note_stop();
    expect_state(`BCP_STATE_DRAINING);
    refuse_accesses("draining");
    expect_state(`BCP_STATE_DRAINING);
    sb.paused = 0;
    env.wait_done(100_000);
    sb.finish_drained();
    sb.check_run("held drain");

    // both addresses and both tables as they were
    env.read_expect(BCP_REG_CAL_ADDR, cal_address);
    env.read_expect(BCP_REG_LUT_ADDR, lut_address);
    sb.write(BCP_REG_CAL_ADDR, 0);
    for (int crystal = 0; crystal < 24 * 256; crystal++) begin
      env.read_reg(BCP_REG_CAL_DATA, data, slverr);
      if (slverr || data[25:0] != sb.sram[crystal])
        bcp_error(name, $sformatf("CAL_DATA at %0d read %h%s after the run, written %h", crystal,
                                  data, bcp_note(slverr, "PSLVERR"), sb.sram[crystal]));
    end
    sb.write(BCP_REG_LUT_ADDR, 0);
    foreach (hist.plane_lut[i]) begin
      env.read_reg(BCP_REG_LUT_DATA, data, slverr);
      if (slverr || data != 32'(hist.plane_lut[i]))
        bcp_error(name, $sformatf("LUT_DATA at %0d read %h%s after the run, written %h", i, data,
                                  bcp_note(slverr, "PSLVERR"), hist.plane_lut[i]));
    end
  endtask
endclass

// ECG-like pulses and a respiratory-like square wave during a run, on a time
// scale compressed sixteen times.
class bcp_test_gates_patterns extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "gates_patterns");
    cycle_budget = 150_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 4.0e6;
  endfunction

  task body();
    longint unsigned now;
    longint unsigned beat;
    longint unsigned span;
    int unsigned edges;
    span = 96_000;
    sb.settings.list_size = 16384;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();

    // heart: a beat every 4,000 cycles with some jitter, on two leads, the
    // second one 30 cycles later or in the same cycle
    beat = now + 500 + $urandom_range(400, 0);
    while (beat + 4_500 < now + span) begin
      longint unsigned width;
      width = $urandom_range(48, 16);
      env.gate.add_pulses(0, beat, 1, width, 1);
      env.gate.add_pulses(2, beat + (bcp_chance(30) ? 0 : 30), 1, width, 1);
      beat += 4_000 + $urandom_range(400, 0) - 200;
    end

    // breathing: a square wave of 32,000 cycles with a random duty cycle
    for (longint unsigned start = now + 2_000; start + 32_000 < now + span; start += 32_000) begin
      longint unsigned high;
      high = $urandom_range(19_000, 13_000);
      env.gate.add_pulses(1, start, 1, high, 1);
    end

    // short pulses of three cycles
    for (longint unsigned start = now + 3_100; start + 200 < now + span; start += 5_000 + $urandom_range(300, 0))
      env.gate.add_pulses(3, start, 1, 3, 1);

    random_traffic(span);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("heart and breathing");

    edges = 0;
    foreach (env.gate.edges[i])
      if (env.gate.edges[i].cycle > now && env.gate.edges[i].cycle < now + span) edges++;
    if (sb.gate_words != edges)
      bcp_error(name, $sformatf("%0d gate words for %0d edges", sb.gate_words, edges));
    bcp_info(name, $sformatf("%0d gate words", sb.gate_words));
  endtask
endclass

// Long runs at 48 Mcps with list mode and the histogram on, served as
// software would, scored on counters, conservation and the histogram built
// from the list; then uncorrelated singles for the delayed count; then a
// 64 Mcps burst scored in full by the model.
class bcp_test_stress48 extends bcp_release_test;
  int unsigned     target_singles = 2_000_000;
  longint unsigned chunk_cycles = 16_000;
  real             burst_module_rate = 4.0e6;

  int unsigned     generated[BCP_LANES];
  int unsigned     accepted[BCP_LANES];
  longint unsigned span_first;
  longint unsigned span_last;
  bcp_token_t      events[$];
  int unsigned     mark_words;
  int unsigned     gate_words;
  int unsigned     loss_words;
  logic [31:0]     ring_tail;
  int unsigned     burst_count;
  int              failed_targets;

  protected bit servicing;
  protected bit service_done;

  function new(bcp_env env);
    super.new(env, "stress48");
    cycle_budget = 7_000_000;
    void'($value$plusargs("STRESS_SINGLES=%d", target_singles));
  endfunction

  function void configure();
    random_time_base();
    env.monitor.keep_all = 0;
    env.gen.keep_events = 0;
    sb.settings.list_size = 32768;
    sb.expect_no_overflow = 0;
  endfunction

  function void target(string label, bit pass, string figures);
    $display("TARGET %s: %s: %s", label, figures, pass ? "PASS" : "FAIL");
    if (!pass) failed_targets++;
  endfunction

  function bit accepts(bcp_single_t single);
    int crystal;
    logic [25:0] entry;
    longint unsigned energy;
    crystal = int'(single.module_id) * 256 + int'(single.crystal);
    entry = sb.settings.calibration.exists(crystal) ? sb.settings.calibration[crystal] : 26'h4000;
    energy = (longint'(single.energy) * entry[15:0]) >> 14;
    if (energy > 4095) energy = 4095;
    return energy >= sb.settings.e_lo && energy <= sb.settings.e_hi;
  endfunction

  function int unsigned sum(const ref int unsigned values[BCP_LANES]);
    int unsigned total;
    total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  function real seconds(longint unsigned cycles);
    return real'(cycles) * BCP_CLK_PERIOD * 1.0e-9;
  endfunction

  // software on the ring: the words are taken straight from the DRAM
  task take_ring();
    logic [31:0] head;
    int unsigned count;
    bit slverr;
    env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    count = ((head - ring_tail + sb.settings.list_size) % sb.settings.list_size) / 8;
    for (int unsigned i = 0; i < count; i++) begin
      logic [63:0] word;
      word = env.dram.peek(sb.settings.list_base + (ring_tail + 8 * i) % sb.settings.list_size);
      case (word[63:61])
        3'b100: mark_words++;
        3'b101: gate_words++;
        3'b110: loss_words++;
        3'b111: bcp_error(name, $sformatf("list word %h of the unused type", word));
        default: begin
          bcp_token_t token;
          token.word = word;
          token.kind = word[62] ? BCP_TOKEN_DELAYED : BCP_TOKEN_PROMPT;
          events.push_back(token);
        end
      endcase
    end
    if (count != 0) begin
      ring_tail = (ring_tail + 8 * count) % sb.settings.list_size;
      env.write_expect(BCP_REG_LIST_TAIL, ring_tail);
    end
  endtask

  protected task service_ring();
    while (servicing) begin
      sleep(64);
      take_ring();
    end
    service_done = 1;
  endtask

  // RUN goes through the APB driver alone, so the monitor keeps no record
  // of millions of transfers
  task light_start();
    bit slverr;
    events.delete();
    mark_words = 0;
    gate_words = 0;
    loss_words = 0;
    ring_tail = sb.tail;
    env.apb.write(BCP_REG_RUN, 1, slverr);
    if (slverr) bcp_fail("RUN = 1 refused");
    servicing = 1;
    service_done = 0;
    fork
      service_ring();
    join_none
  endtask

  task light_finish();
    logic [31:0] status;
    bit slverr;
    longint unsigned limit;
    env.apb.write(BCP_REG_RUN, 0, slverr);
    limit = bcp_cycle() + 400_000;
    do begin
      sleep(256);
      env.read_reg(BCP_REG_STATUS, status, slverr);
      if (bcp_cycle() > limit) bcp_fail("no DONE after the stress run");
    end while (status[2:0] != 3'b100);
    servicing = 0;
    wait (service_done);
    take_ring();
    sb.tail = ring_tail;
    sb.read_counters();
  endtask

  // bursts that lift a few modules to burst_module_rate for part of a chunk
  function void plan_bursts(longint unsigned from, real module_rate);
    repeat ($urandom_range(3, 1)) begin
      longint unsigned first;
      first = from + $urandom_range(int'(chunk_cycles) - 2_000, 0);
      env.gen.add_burst($urandom_range(23, 0), first, first + $urandom_range(6_000, 1_000),
                        burst_module_rate - module_rate);
      burst_count++;
    end
  endfunction

  // Poisson traffic in chunks, each built while the links play the one before
  task traffic(int unsigned singles, bit bursts);
    longint unsigned from;
    int unsigned made;
    foreach (generated[m]) begin
      generated[m] = 0;
      accepted[m] = 0;
    end
    made = env.gen.singles_made;
    from = bcp_cycle() + 200;
    span_first = from;
    while (env.gen.singles_made - made < singles) begin
      if (bursts) plan_bursts(from, env.gen.singles_rate / 24.0);
      env.gen.build_span(from, from + chunk_cycles);
      foreach (env.gen.singles[m])
        foreach (env.gen.singles[m][i]) begin
          generated[m]++;
          if (accepts(env.gen.singles[m][i])) accepted[m]++;
        end
      env.load_links();
      env.enable_links();
      from += chunk_cycles;
      sleep_until(from - chunk_cycles / 2);
    end
    span_last = from;
    sleep_until(span_last + 64);
  endtask

  // counters against the generated singles, the list against the counters
  // and the histogram against the list
  function void check_phase(string label, int unsigned lost);
    int unsigned made;
    int unsigned taken;
    made = sum(generated);
    taken = sum(accepted);
    if (sb.counter_value[BCP_CNT_SINGLES_IN] != made - lost)
      bcp_error(name, $sformatf("%s: SINGLES_IN %0d, %0d singles sent", label,
                                sb.counter_value[BCP_CNT_SINGLES_IN], made - lost));
    if (sb.counter_value[BCP_CNT_SINGLES_IN] != sb.counter_value[BCP_CNT_ACCEPTED] +
        sb.counter_value[BCP_CNT_REJECTED] + sb.counter_value[BCP_CNT_DROPPED])
      bcp_error(name, $sformatf("%s: SINGLES_IN %0d is not ACCEPTED %0d + REJECTED %0d + DROPPED %0d",
                                label, sb.counter_value[BCP_CNT_SINGLES_IN],
                                sb.counter_value[BCP_CNT_ACCEPTED], sb.counter_value[BCP_CNT_REJECTED],
                                sb.counter_value[BCP_CNT_DROPPED]));
    if (lost == 0 && sb.counter_value[BCP_CNT_DROPPED] == 0) begin
      if (sb.counter_value[BCP_CNT_ACCEPTED] != taken)
        bcp_error(name, $sformatf("%s: ACCEPTED %0d, the energy window passes %0d", label,
                                  sb.counter_value[BCP_CNT_ACCEPTED], taken));
      if (sb.counter_value[BCP_CNT_REJECTED] != made - taken)
        bcp_error(name, $sformatf("%s: REJECTED %0d, the energy window stops %0d", label,
                                  sb.counter_value[BCP_CNT_REJECTED], made - taken));
    end
    if (sb.counter_value[BCP_CNT_LIST_LOST] != 0 || loss_words != 0)
      bcp_error(name, $sformatf("%s: LIST_LOST %0d, %0d loss markers", label,
                                sb.counter_value[BCP_CNT_LIST_LOST], loss_words));
    if (events.size() != sb.counter_value[BCP_CNT_PROMPTS] + sb.counter_value[BCP_CNT_DELAYS])
      bcp_error(name, $sformatf("%s: %0d event words, PROMPTS %0d + DELAYS %0d", label,
                                events.size(), sb.counter_value[BCP_CNT_PROMPTS],
                                sb.counter_value[BCP_CNT_DELAYS]));
    if (mark_words + 1 < (span_last - span_first) / 64_000)
      bcp_error(name, $sformatf("%s: %0d time marks in %0d cycles", label, mark_words,
                                span_last - span_first));
    if (sb.counter_value[BCP_CNT_BUS_ERRORS] != 0 || sb.counter_value[BCP_CNT_DELAY_OVERFLOWS] != 0)
      bcp_error(name, $sformatf("%s: BUS_ERRORS %0d, DELAY_OVERFLOWS %0d", label,
                                sb.counter_value[BCP_CNT_BUS_ERRORS],
                                sb.counter_value[BCP_CNT_DELAY_OVERFLOWS]));

    hist.apply(events);
    if (hist.enabled) begin
      if (sb.counter_value[BCP_CNT_OUT_OF_RANGE] != hist.out_of_range)
        bcp_error(name, $sformatf("%s: OUT_OF_RANGE %0d, the list gives %0d", label,
                                  sb.counter_value[BCP_CNT_OUT_OF_RANGE], hist.out_of_range));
      if (sb.counter_value[BCP_CNT_SATURATED] != hist.saturated)
        bcp_error(name, $sformatf("%s: SATURATED %0d, the list gives %0d", label,
                                  sb.counter_value[BCP_CNT_SATURATED], hist.saturated));
    end
  endfunction

  function int unsigned link_losses();
    int unsigned lost;
    lost = 0;
    foreach (env.links[i]) lost += env.links[i].lost_singles;
    return lost;
  endfunction

  function int unsigned largest_fill();
    int unsigned most;
    most = 0;
    foreach (env.links[i]) if (env.links[i].max_fill > most) most = env.links[i].max_fill;
    return most;
  endfunction

  // first and last cycle the DRAM took a histogram write, from the beat log
  function void hist_span(int unsigned first_beat, output longint unsigned first,
                          output longint unsigned last);
    first = 0;
    last = 0;
    for (int i = first_beat; i < env.dram.beats.size(); i++)
      if (env.dram.beats[i].id == `BCP_ID_HIST) begin
        if (first == 0) first = env.dram.beats[i].cycle;
        last = env.dram.beats[i].cycle;
      end
  endfunction

  task correlated_phase();
    int unsigned lost_before;
    int unsigned first_beat;
    longint unsigned hist_first;
    longint unsigned hist_last;
    logic [31:0] drop_status;
    bit slverr;
    real span_s;
    real offered;
    real sustained;
    real aggregate;
    int unsigned lost;
    int unsigned increments;

    random_calibration_narrow();
    sb.settings.e_lo = 1566;
    sb.settings.e_hi = 2544;
    hist.enabled = !$test$plusargs("NOHIST");
    hist.separate = 1;
    hist.plane_per_ring_pair();
    env.gen.singles_rate = 48.0e6;
    env.gen.random_percent = 80;
    env.gen.scatter_percent = 15;
    env.gen.multiple_percent = 5;
    env.gen.compton_percent = 20;
    sb.load_settings();
    lost_before = link_losses();
    first_beat = env.dram.beats.size();

    light_start();
    traffic(target_singles, !$test$plusargs("NOBURST"));
    light_finish();
    env.read_reg(BCP_REG_DROP_STATUS, drop_status, slverr);
    lost = link_losses() - lost_before;
    check_phase("correlated", lost);
    sb.hist.check();

    span_s = seconds(span_last - span_first);
    aggregate = real'(sum(generated)) / span_s;
    increments = hist.binned_prompts + hist.binned_delays;
    offered = real'(increments) / span_s;
    hist_span(first_beat, hist_first, hist_last);
    sustained = hist_last > hist_first ? real'(increments) / seconds(hist_last - hist_first) : 0.0;
    $display("STRESS correlated: %0d singles in %0.3f ms (%0.1f Mcps aggregate, %0d bursts to %0.1f Mcps a module), ACCEPTED %0d, REJECTED %0d, PROMPTS %0d, DELAYS %0d, OUT_OF_RANGE %0d",
             sum(generated), span_s * 1.0e3, aggregate * 1.0e-6, burst_count, burst_module_rate * 1.0e-6,
             sb.counter_value[BCP_CNT_ACCEPTED], sb.counter_value[BCP_CNT_REJECTED],
             sb.counter_value[BCP_CNT_PROMPTS], sb.counter_value[BCP_CNT_DELAYS],
             sb.counter_value[BCP_CNT_OUT_OF_RANGE]);

    target("singles", sum(generated) >= target_singles && target_singles >= 2_000_000 && aggregate >= 48.0e6,
           $sformatf("%0d singles at %0.1f Mcps, target 2000000 at 48 Mcps", sum(generated), aggregate * 1.0e-6));
    target("(a) no single lost", lost == 0 && sb.counter_value[BCP_CNT_DROPPED] == 0 &&
           sb.counter_value[BCP_CNT_SORTER_OVERFLOWS] == 0 && drop_status == 0,
           $sformatf("link buffer overflows %0d, DROPPED %0d, SORTER_OVERFLOWS %0d, DROP_STATUS %06h",
                     lost, sb.counter_value[BCP_CNT_DROPPED],
                     sb.counter_value[BCP_CNT_SORTER_OVERFLOWS], drop_status));
    target("(b) histogram increments", offered >= 8.0e6 && sustained >= 8.0e6,
           $sformatf("offered %0.2f M/s, sustained %0.2f M/s, target 8 M/s", offered * 1.0e-6,
                     sustained * 1.0e-6));
    $display("TARGET (b) coincidence stall cycles: not measured (largest link buffer fill %0d of %0d)",
             largest_fill(), env.links[0].depth);
  endtask

  task uncorrelated_phase();
    int unsigned lost_before;
    real span_s;
    real tau;
    real expected;
    real deviation;
    real pair_sum;
    int unsigned lost;

    hist.enabled = 1;
    env.gen.singles_rate = 48.0e6;
    env.gen.random_percent = 100;
    sb.settings.policy = 0;
    sb.load_settings();
    lost_before = link_losses();
    light_start();
    traffic(target_singles, 0);
    light_finish();
    lost = link_losses() - lost_before;
    check_phase("uncorrelated", lost);
    sb.hist.check();

    // 2 tau sum(S_i S_j) over the module pairs the fan allows, as a count
    span_s = seconds(span_last - span_first);
    tau = real'(sb.settings.coinc_win + 1) * BCP_CLK_PERIOD * 1.0e-9 / real'(BCP_FINE_PER_TICK);
    pair_sum = 0.0;
    for (int i = 0; i < BCP_LANES; i++)
      for (int j = i + 1; j < BCP_LANES; j++) begin
        int separation;
        separation = j - i;
        if (24 - separation < separation) separation = 24 - separation;
        if (separation >= int'(sb.settings.min_mod_sep))
          pair_sum += real'(accepted[i]) * real'(accepted[j]);
      end
    expected = 2.0 * tau * pair_sum / span_s;
    deviation = (real'(sb.counter_value[BCP_CNT_DELAYS]) - expected) / expected;
    $display("STRESS uncorrelated: %0d singles in %0.3f ms, ACCEPTED %0d, PROMPTS %0d, DELAYS %0d, tau %0.3f ns",
             sum(generated), span_s * 1.0e3, sb.counter_value[BCP_CNT_ACCEPTED],
             sb.counter_value[BCP_CNT_PROMPTS], sb.counter_value[BCP_CNT_DELAYS], tau * 1.0e9);
    target("(c) delayed count", deviation <= 0.05 && deviation >= -0.05 && lost == 0,
           $sformatf("DELAYS %0d, 2 tau sum(S_i S_j) T = %0.0f, off by %0.2f %%, target 5 %%",
                     sb.counter_value[BCP_CNT_DELAYS], expected, deviation * 100.0));
  endtask

  // ACCEPTED sampled through the burst gives the rate at which singles enter
  // the coincidence unit, each opening one prompt and one delayed window
  task burst_phase();
    longint unsigned now;
    longint unsigned burst_first;
    longint unsigned burst_last;
    longint unsigned sample_cycle[$];
    logic [31:0] sample_value[$];
    int unsigned offered;
    real input_rate;
    real decision_rate;
    int window_first;
    int window_last;

    sb.settings.e_lo = 0;
    sb.settings.e_hi = 4095;
    hist.enabled = 0;
    env.monitor.keep_all = 0;
    env.gen.random_percent = 20;
    env.gen.singles_rate = 64.0e6;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    burst_first = now + 300;
    burst_last = burst_first + 16_000;
    env.gen.build_span(burst_first, burst_last);
    env.load_links();
    env.enable_links();
    sleep_until(burst_first + 2_000);
    while (bcp_cycle() < burst_last - 500) begin
      logic [31:0] value;
      bit slverr;
      env.read_reg(BCP_REG_ACCEPTED, value, slverr);
      sample_cycle.push_back(env.apb.last_cycle);
      sample_value.push_back(value);
      sleep(500);
    end
    sleep_until(burst_last + 64);
    sb.finish_run();
    sb.check_run("64 Mcps burst");

    window_first = 0;
    window_last = sample_cycle.size() - 1;
    offered = 0;
    foreach (sb.model.stream[i]) begin
      longint unsigned cycle;
      cycle = longint'(sb.model.stream[i].time50 >> 10) - env.time_base;
      if (cycle >= sample_cycle[window_first] && cycle < sample_cycle[window_last]) offered++;
    end
    input_rate = real'(offered) / seconds(sample_cycle[window_last] - sample_cycle[window_first]);
    decision_rate = real'(sample_value[window_last] - sample_value[window_first]) /
        seconds(sample_cycle[window_last] - sample_cycle[window_first]);
    $display("STRESS burst: %0d singles offered at 64 Mcps over %0d cycles, %0.1f Mcps accepted in the sampled window",
             sb.counter_value[BCP_CNT_SINGLES_IN], burst_last - burst_first, input_rate * 1.0e-6);
    target("(d) decision rate at a 64 Mcps burst", decision_rate >= 0.97 * input_rate &&
           link_losses() == 0 && sb.counter_value[BCP_CNT_DELAY_OVERFLOWS] == 0,
           $sformatf("%0.1f M prompt and %0.1f M delayed decisions/s for %0.1f Mcps into the coincidence unit, target the input rate",
                     decision_rate * 1.0e-6, decision_rate * 1.0e-6, input_rate * 1.0e-6));
  endtask

  function void random_calibration_narrow();
    for (int crystal = 0; crystal < 24 * 256; crystal++)
      sb.settings.calibration[crystal] = {10'($urandom_range(400, 0) - 200),
                                          16'($urandom_range(16'h4400, 16'h3C00))};
  endfunction

  task body();
    correlated_phase();
    uncorrelated_phase();
    burst_phase();
    if (failed_targets != 0) bcp_error(name, $sformatf("%0d targets missed", failed_targets));
  endtask
endclass

function automatic bcp_base_test bcp_create_release_test(string name, bcp_env env);
  case (name)
    "calib_table": begin
      bcp_test_calib_table test = new(env);
      return test;
    end
    "calib_window_edges": begin
      bcp_test_calib_window_edges test = new(env);
      return test;
    end
    "calib_resort_batch": begin
      bcp_test_calib_resort_batch test = new(env);
      return test;
    end
    "calib_apb_running": begin
      bcp_test_calib_apb_running test = new(env);
      return test;
    end
    "gates_patterns": begin
      bcp_test_gates_patterns test = new(env);
      return test;
    end
    "stress48": begin
      bcp_test_stress48 test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
