// Scored tests with the histogram settings of a case or of the test itself.
class bcp_hist_test extends bcp_scored_test;
  bcp_hist_model hist;

  function new(bcp_env env, string name);
    super.new(env, name);
    hist = sb.hist.model;
  endfunction

  function void self_test();
    int errors;
    errors = hist.self_test();
    if (errors != 0) bcp_error(name, $sformatf("histogram model fails %0d worked examples", errors));
  endfunction

  static function void take_case(bcp_case stimulus, bcp_hist_model target);
    target.plane_per_ring_pair();
    if (stimulus.settings.exists("HIST_EN")) target.enabled = stimulus.settings["HIST_EN"].atoi() != 0;
    if (stimulus.settings.exists("DELAY_MODE")) target.separate = stimulus.settings["DELAY_MODE"] == "SEPARATE";
    if (stimulus.settings.exists("HIST_BASE")) target.base = stimulus.settings["HIST_BASE"].atohex();
    if (stimulus.settings.exists("RADIAL_BINS")) target.radial_bins = stimulus.settings["RADIAL_BINS"].atoi();
    if (stimulus.settings.exists("TOF_BINS")) target.tof_bins = stimulus.settings["TOF_BINS"].atoi();
    if (stimulus.settings.exists("TOF_BIN_W")) target.tof_bin_w = stimulus.settings["TOF_BIN_W"].atoi();
    if (stimulus.settings.exists("NUM_PLANES")) target.num_planes = stimulus.settings["NUM_PLANES"].atoi();
    foreach (stimulus.plane_lut[i]) target.plane_lut[i] = stimulus.plane_lut[i];
  endfunction

  // The hand-worked bins against the model and, after a run, the DRAM. No
  // other bin may change.
  static function int check_bins(bcp_case stimulus, bcp_hist_model target, bcp_dram_model dram,
                                 string source);
    int errors;
    int changed;
    errors = 0;
    foreach (stimulus.hand_bins[i]) begin
      bcp_case_bin_t bin;
      longint unsigned addr;
      int lane;
      int start;
      int predicted;
      bin = stimulus.hand_bins[i];
      addr = 64'(target.word_address(bin.set, bin.plane, bin.view, bin.radial, bin.tof));
      lane = bin.tof % 4;
      start = target.bin_value(target.initial_word(addr) >> (16 * lane), bin.set);
      predicted = target.final_words.exists(addr) ?
          target.bin_value(target.final_words[addr] >> (16 * lane), bin.set) : start;
      if (predicted - start != bin.value) begin
        errors++;
        bcp_error(source, $sformatf("%s: model moves bin set %0d plane %0d view %0d r %0d ToF %0d by %0d, the case by %0d",
                                    stimulus.name, bin.set, bin.plane, bin.view, bin.radial,
                                    bin.tof, predicted - start, bin.value));
      end
      if (dram != null) begin
        int seen;
        seen = target.bin_value(dram.peek(addr) >> (16 * lane), bin.set);
        if (seen - start != bin.value) begin
          errors++;
          bcp_error(source, $sformatf("%s: bin set %0d plane %0d view %0d r %0d ToF %0d at %h lane %0d moved by %0d, the case has %0d",
                                      stimulus.name, bin.set, bin.plane, bin.view, bin.radial,
                                      bin.tof, addr, lane, seen - start, bin.value));
        end
      end
    end

    changed = 0;
    foreach (target.final_words[addr]) begin
      logic [63:0] before_word;
      logic [63:0] after_word;
      before_word = target.initial_word(addr);
      after_word = target.final_words[addr];
      for (int lane = 0; lane < 4; lane++)
        if (after_word[16*lane+:16] !== before_word[16*lane+:16]) changed++;
    end
    if (changed != stimulus.hand_bins.size()) begin
      errors++;
      bcp_error(source, $sformatf("%s: the model changes %0d bins, the case %0d", stimulus.name,
                                  changed, stimulus.hand_bins.size()));
    end
    return errors;
  endfunction

  task play_hist_case(bcp_case stimulus);
    take_case(stimulus, hist);
    play_case(stimulus);
    void'(check_bins(stimulus, hist, env.dram, name));
    hist.enabled = 0;
  endtask

  // Planes by ring sum and segment sign for ring differences up to span.
  // Wider pairs stay invalid.
  function void michelogram(int span);
    foreach (hist.plane_lut[pair]) begin
      int first;
      int second;
      first = pair / 16;
      second = pair % 16;
      hist.plane_lut[pair] = {first - second <= span && second - first <= span,
                              8'(first + second + (first > second ? 31 : 0))};
    end
    hist.num_planes = 62;
  endfunction

  // mostly a plausible geometry, sometimes a register at its limit
  function void random_geometry();
    hist.radial_bins = $urandom_range(300, 180);
    hist.tof_bins = $urandom_range(16, 3);
    hist.tof_bin_w = $urandom_range(90, 20);
    michelogram($urandom_range(8, 3));
    if (bcp_chance(30)) hist.num_planes = $urandom_range(61, 40);
    if (bcp_chance(15)) hist.radial_bins = 384;
    if (bcp_chance(15)) hist.tof_bins = bcp_chance(50) ? 16 : 1;
    if (bcp_chance(10)) hist.tof_bin_w = 4095;
    if (bcp_chance(15)) hist.plane_per_ring_pair();
  endfunction

  // Pairs between one column of module 0 and one of module 12 on random
  // rings, every gap_min to gap_max ticks, with heartbeats filling long gaps.
  // The module 12 single lies dt_min to dt_max after the module 0 single.
  function bcp_case pair_train(string label, int pairs, int gap_min, int gap_max, int dt_min,
                               int dt_max);
    bcp_case train;
    longint unsigned start;
    longint unsigned offset;
    train = new(label);
    train.settings["MODULE_EN"] = "001001";
    start = 64'd3000;
    train.add_heartbeat(0, 0, 50'(start << 10));
    train.add_heartbeat(0, 12, 50'(start << 10));
    offset = 8;
    for (int p = 0; p < pairs; p++) begin
      longint unsigned stamp;
      int dt;
      stamp = ((start + offset) << 10) + 64'($urandom_range(100, 0));
      dt = dt_min + $urandom_range(dt_max - dt_min, 0);
      train.add_single(offset, 0, 50'(stamp), $urandom_range(15, 0) * 16 + 3, $urandom_range(600, 400));
      train.add_single(offset, 12, 50'(longint'(stamp) + dt), $urandom_range(15, 0) * 16 + 3,
                       $urandom_range(600, 400));
      begin
        int gap;
        gap = $urandom_range(gap_max, gap_min);
        for (int beat = 16; beat < gap - 1; beat += 16) begin
          train.add_heartbeat(offset + beat, 0, 50'((start + offset + beat - 2) << 10));
          train.add_heartbeat(offset + beat, 12, 50'((start + offset + beat - 2) << 10));
        end
        offset += gap;
      end
    end
    train.add_heartbeat(offset + 40, 0, 50'((start + offset + 100) << 10));
    train.add_heartbeat(offset + 40, 12, 50'((start + offset + 100) << 10));
    train.stop_offset = offset + 60;
    return train;
  endfunction
endclass

// The model alone: the worked examples and the hand-worked histogram cases.
class bcp_test_hist_model extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_model");
    cycle_budget = 2_000;
  endfunction

  task body();
    string names[$];
    self_test();
    names = '{"lor_index_wrap", "hist_out_of_range"};
    foreach (names[i]) begin
      bcp_case hand;
      bcp_model model;
      bcp_hist_model binning;
      int unsigned out_of_range;
      hand = load_case(names[i]);
      model = new();
      binning = new();

      // the main model leaves the histogram counters at zero
      out_of_range = hand.expected_counter.exists("OUT_OF_RANGE") ? hand.expected_counter["OUT_OF_RANGE"] : 0;
      hand.expected_counter.delete("OUT_OF_RANGE");
      hand.expected_counter.delete("SATURATED");
      if (hand.check_model(model) != 0) bcp_error(name, {"model disagrees with case ", names[i]});
      take_case(hand, binning);
      binning.apply(model.pair_tokens);
      void'(check_bins(hand, binning, null, name));
      if (out_of_range != binning.out_of_range || binning.saturated != 0)
        bcp_error(name, $sformatf("%s: %0d pairs out of range and %0d saturated, the case has %0d and 0",
                                  names[i], binning.out_of_range, binning.saturated, out_of_range));
    end
  endtask
endclass

// Generator traffic into the histogram, list on, in one delay mode.
class bcp_test_hist_basic extends bcp_hist_test;
  bit separate;

  function new(bcp_env env, string name = "hist_basic", bit separate = 0);
    super.new(env, name);
    this.separate = separate;
    cycle_budget = 64_000;
  endfunction

  // SEPARATE mode also gets slow B responses, so many writes are in flight
  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    env.gen.random_percent = 30;
    if (separate) env.dram.response_gap_max = 60;
  endfunction

  task body();
    self_test();
    hist.enabled = 1;
    hist.separate = separate;
    random_geometry();
    if (separate) begin
      // set 1 runs past 2^32, so the list ring moves clear of the wrapped part
      hist.base = 32'(64'h1_0000_0000 - hist.set_bytes() - 8 * 64'($urandom_range(4096, 1)));
      sb.settings.list_base = 32'h4000_0000;
    end else hist.base = 32'h1000_0000 + 32'(8 * $urandom_range(1 << 20, 0));
    bcp_info(name, $sformatf("base %h, %0d radial bins, %0d ToF bins of %0d, %0d planes", hist.base,
                             hist.radial_bins, hist.tof_bins, hist.tof_bin_w, hist.num_planes));
    sb.load_settings();
    sb.start_run();
    env.gate.add_pulses(1, bcp_cycle() + 2_000, 4_000, 300, 4);
    start_traffic(16_000);
    sb.hist.refuse_window_access();
    env.wait_cycle(env.last_run().start_cycle + 16_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run(separate ? "separate" : "subtract");
    if (sb.gate_words != 8) bcp_error(name, $sformatf("%0d gate words, expected 8", sb.gate_words));
    if (sb.hist.model.binned_prompts == 0) bcp_error(name, "no prompt reached the histogram");
    if (sb.hist.model.binned_delays == 0 && hist.tof_bins * hist.tof_bin_w >= 200)
      bcp_error(name, "no delay reached the histogram");
    if (!separate) return;

    // the histogram alone, with no list word written
    sb.settings.list_en = 0;
    scored_random_run(8_000, "list off");
    if (sb.observed.size() != 0) bcp_error(name, $sformatf("%0d list words with LIST_EN = 0", sb.observed.size()));
    if (sb.hist.model.binned_prompts == 0) bcp_error(name, "no prompt reached the histogram");
    sb.settings.list_en = 1;
  endtask
endclass

class bcp_test_hist_separate extends bcp_test_hist_basic;
  function new(bcp_env env);
    super.new(env, "hist_separate", 1);
  endfunction
endclass

// One LOR and a ToF span of one word, a pair every 4 ticks. DELAY_OFS is a
// multiple of the spacing, so delays subtract from the same word. The
// increments come faster than one word takes them, so the two links get
// deep buffers and the block backpressures.
class bcp_test_hist_same_word extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_same_word");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    env.links[0].depth = 4096;
    env.links[12].depth = 4096;
  endfunction

  // bins moved by each write of the word, from the DRAM log
  function string write_spread();
    int most;
    int total;
    int writes;
    logic [63:0] previous;
    previous = hist.initial_word(64'(hist.bin_pair(3, 0, 195, 0, 0, 0).address));
    most = 0;
    total = 0;
    writes = 0;
    foreach (env.dram.beats[i]) begin
      int moved;
      if (env.dram.beats[i].id != `BCP_ID_HIST) continue;
      moved = 0;
      for (int lane = 0; lane < 4; lane++) begin
        int change;
        change = int'($signed(env.dram.beats[i].data[16*lane+:16] - previous[16*lane+:16]));
        moved += change < 0 ? -change : change;
      end
      previous = env.dram.beats[i].data;
      writes++;
      total += moved;
      if (moved > most) most = moved;
    end
    return $sformatf("%0d writes moved bins by %0d in all, at most %0d in one", writes, total, most);
  endfunction

  task body();
    bcp_case train;
    hist.enabled = 1;
    hist.separate = 0;
    hist.tof_bins = 4;
    hist.tof_bin_w = 50;
    hist.num_planes = 1;
    foreach (hist.plane_lut[i]) hist.plane_lut[i] = 9'h100;

    // lanes at and next to both limits, so saturated and unsaturated steps mix
    sb.hist.preload[64'(hist.bin_pair(3, 0, 195, 0, 0, 0).address)] = {16'h7FFF, 16'h7FFE, 16'h8001, 16'h8000};
    train = pair_train("same word", 200, 4, 4, -95, 95);
    play_case(train, 0);
    bcp_info(name, $sformatf("link buffers held up to %0d and %0d words, %s", env.links[0].max_fill,
                             env.links[12].max_fill, write_spread()));
    if (sb.hist.model.final_words.size() != 1)
      bcp_error(name, $sformatf("the pairs touched %0d words, meant to touch one",
                                sb.hist.model.final_words.size()));
    if (sb.hist.model.binned_delays == 0) bcp_error(name, "no delay reached the word");
    sb.hist.preload.delete();
  endtask
endclass

// Pairs to two words spaced by less than a slow B response, so increments
// meet words whose write is still unanswered and take its data.
class bcp_test_hist_write_pending extends bcp_hist_test;
  int unsigned reads_after_b;
  int unsigned reads;
  int unsigned writes_behind;

  function new(bcp_env env);
    super.new(env, "hist_write_pending");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    env.dram.response_gap_max = 320;
    env.dram.response_delay_percent = 40;
  endfunction

  // B responses of one ID return in AW order
  task watch();
    longint unsigned pending[$];
    longint unsigned answered[longint unsigned];
    forever begin
      longint unsigned cycle;
      @(env.dram.vif.cb);
      cycle = bcp_cycle();
      if (env.dram.vif.bvalid && env.dram.vif.cb.bready && env.dram.vif.bid == `BCP_ID_HIST &&
          pending.size() != 0)
        answered[pending.pop_front()] = cycle;
      if (env.dram.vif.cb.awvalid && env.dram.vif.awready && env.dram.vif.cb.awid == `BCP_ID_HIST) begin
        foreach (pending[i])
          if (pending[i] == 64'(env.dram.vif.cb.awaddr)) begin
            writes_behind++;
            break;
          end
        pending.push_back(64'(env.dram.vif.cb.awaddr));
      end
      if (env.dram.vif.cb.arvalid && env.dram.vif.arready) begin
        longint unsigned addr;
        addr = 64'(env.dram.vif.cb.araddr);
        reads++;
        if (answered.exists(addr) && cycle - answered[addr] <= 8) reads_after_b++;
      end
    end
  endtask

  task body();
    bcp_case train;
    fork
      watch();
    join_none
    hist.enabled = 1;
    hist.separate = 1;
    hist.tof_bins = 8;
    hist.tof_bin_w = 25;
    hist.num_planes = 1;
    foreach (hist.plane_lut[i]) hist.plane_lut[i] = 9'h100;
    train = pair_train("write pending", 90, 30, 160, -95, 95);
    play_case(train, 0);
    if (env.dram.hazard_reads != 0)
      bcp_error(name, $sformatf("%0d reads overtook a pending write", env.dram.hazard_reads));
    bcp_info(name, $sformatf("%0d reads, %0d within 8 cycles of the B response of their word, %0d writes behind an unanswered one",
                             reads, reads_after_b, writes_behind));
    if (writes_behind == 0) bcp_error(name, "no increment took the data of an unanswered write");
  endtask
endclass

// Bins preloaded at and near their limits: unsigned and then signed under
// generator traffic from a small source, and a pair train into one signed
// word whose lanes sit at -32,768 and 32,767.
class bcp_test_hist_saturation extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_saturation");
    cycle_budget = 64_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    env.gen.fov_radius = 4.0;
    env.gen.random_percent = 40;
    env.links[0].depth = 4096;
    env.links[12].depth = 4096;
  endfunction

  function void preload_region();
    sb.hist.preload.delete();
    for (longint unsigned offset = 0; offset < hist.region_bytes(); offset += 8) begin
      logic [63:0] word;
      for (int lane = 0; lane < 4; lane++) begin
        int distance;
        distance = $urandom_range(2, 0);
        if (hist.separate) word[16*lane+:16] = 16'hFFFF - 16'(distance);
        else if (bcp_chance(50)) word[16*lane+:16] = 16'h7FFF - 16'(distance);
        else word[16*lane+:16] = 16'h8000 + 16'(distance);
      end
      sb.hist.preload[64'(hist.base + 32'(offset))] = word;
    end
  endfunction

  task body();
    bcp_case train;
    bcp_lor_t lor;
    int unsigned prompts_saturated;
    int unsigned delays_saturated;

    hist.enabled = 1;
    hist.num_planes = 1;
    foreach (hist.plane_lut[i]) hist.plane_lut[i] = 9'h100;
    hist.radial_bins = 64;
    hist.tof_bins = 4;
    hist.tof_bin_w = 80;

    hist.separate = 1;
    preload_region();
    scored_random_run(8_000, "unsigned near 65,535");
    if (sb.hist.model.saturated_prompts == 0) bcp_error(name, "no unsigned bin saturated");

    hist.separate = 0;
    preload_region();
    scored_random_run(8_000, "signed near both limits");
    prompts_saturated = sb.hist.model.saturated_prompts;
    delays_saturated = sb.hist.model.saturated_delays;

    // The LOR of the train is 3-195 (view 99, r 32) with every ToF bin in one
    // word. Module 12 fires first, so prompts land in bins 2 and 3, and delays
    // opened by module 0 in bins 0 and 1.
    hist.tof_bin_w = 50;
    lor = hist.bin_pair(3, 0, 195, 0, 0, 0);
    sb.hist.preload.delete();
    sb.hist.preload[64'(lor.address)] = {16'h7FFF, 16'h7FFF, 16'h8000, 16'h8000};
    train = pair_train("one word at both limits", 100, 4, 4, -95, 0);
    play_case(train, 0);
    prompts_saturated += sb.hist.model.saturated_prompts;
    delays_saturated += sb.hist.model.saturated_delays;
    if (prompts_saturated == 0 || delays_saturated == 0)
      bcp_error(name, $sformatf("%0d prompts and %0d delays saturated signed bins, expected both",
                                prompts_saturated, delays_saturated));
    sb.hist.preload.delete();
  endtask
endclass

// DR-4: neighbouring LORs on both sides of the index-sum wrap
class bcp_test_lor_index_wrap extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "lor_index_wrap");
    cycle_budget = 40_000;
  endfunction

  task body();
    self_test();
    play_hist_case(load_case("lor_index_wrap"));
  endtask
endclass

class bcp_test_hist_out_of_range extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "hist_out_of_range");
    cycle_budget = 64_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 10.0e6;
    env.gen.random_percent = 40;
  endfunction

  task body();
    play_hist_case(load_case("hist_out_of_range"));

    // narrow geometry and a patchy plane table under generator traffic
    hist.enabled = 1;
    hist.separate = bcp_chance(50);
    hist.radial_bins = $urandom_range(160, 60);
    hist.tof_bins = $urandom_range(6, 2);
    hist.tof_bin_w = $urandom_range(60, 25);
    hist.num_planes = $urandom_range(200, 20);
    foreach (hist.plane_lut[i]) hist.plane_lut[i] = {bcp_chance(80), 8'($urandom_range(255, 0))};
    if (bcp_chance(20)) hist.radial_bins = 1;
    if (bcp_chance(20)) hist.tof_bin_w = 1;
    bcp_info(name, $sformatf("%s, %0d radial bins, %0d ToF bins of %0d, %0d planes",
                             hist.separate ? "SEPARATE" : "SUBTRACT", hist.radial_bins,
                             hist.tof_bins, hist.tof_bin_w, hist.num_planes));
    scored_random_run(10_000, "patchy plane table");
    if (sb.counter_value[BCP_CNT_OUT_OF_RANGE] == 0) bcp_error(name, "no pair out of range");
    hist.enabled = 0;
  endtask
endclass

// One module sends only heartbeats for 100 us while others burst.
class bcp_test_silence_100us extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "silence_100us");
    cycle_budget = 64_000;
  endfunction

  // a burst can force a sorter release, which is harmless while the list matches
  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.expect_no_overflow = 0;
  endfunction

  task body();
    longint unsigned now;
    logic [31:0] early;
    logic [31:0] late;
    int quiet;
    int heartbeats;
    quiet = $urandom_range(23, 0);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[quiet].add_silence(now + 1_000, now + 1_000 + 6_400);
    for (int i = 0; i < 3; i++)
      env.gen.add_burst((quiet + 5 + 7 * i) % 24, now + 1_500 + 1_500 * i, now + 4_500 + 1_500 * i, 10.0e6);
    start_traffic(9_000);

    env.wait_cycle(now + 1_000);
    heartbeats = env.links[quiet].sent_heartbeats;
    env.wait_cycle(now + 2_000);
    sb.read(BCP_REG_PROMPTS, early);
    env.wait_cycle(now + 7_000);
    sb.read(BCP_REG_PROMPTS, late);
    if (late <= early) bcp_error(name, $sformatf("PROMPTS stayed at %0d during the silence", early));
    env.wait_cycle(now + 7_400);
    if (env.links[quiet].sent_heartbeats - heartbeats < 300)
      bcp_error(name, $sformatf("lane %0d sent %0d heartbeats in its silence", quiet,
                                env.links[quiet].sent_heartbeats - heartbeats));

    env.wait_cycle(now + 9_064);
    sb.finish_run();
    sb.check_run("silence");
    if (sb.model.timeout_status != 0) bcp_error(name, "a lane was predicted to time out");
    if (env.links[quiet].suppressed_singles == 0) bcp_error(name, "the silence held back no single");
    foreach (env.links[i])
      if (env.links[i].lost_singles != 0 || env.links[i].lost_heartbeats != 0)
        bcp_error(name, env.links[i].summary());
  endtask
endclass

// A module that never sends, with LINK_TIMEOUT at 3 us and the LINK interrupt
class bcp_test_dead_link extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "dead_link");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.link_timeout = 3;
  endfunction

  task body();
    longint unsigned now;
    logic [31:0] value;
    logic [31:0] before_timeout;
    int dead;
    dead = $urandom_range(23, 0);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h08);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[dead].add_dead(now);

    // the others keep to heartbeats until the lane has timed out
    foreach (env.links[i]) if (i != dead) env.links[i].add_silence(now, now + 400);
    start_traffic(8_000);

    env.wait_cycle(now + 100);
    sb.read(BCP_REG_TIMEOUT_STATUS, before_timeout);
    if (before_timeout != 0) bcp_error(name, $sformatf("TIMEOUT_STATUS %h 100 cycles into the run", before_timeout));
    env.wait_cycle(now + 300);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (value != 32'(1) << dead) bcp_error(name, $sformatf("TIMEOUT_STATUS %h, lane %0d is dead", value, dead));
    sb.read(BCP_REG_IRQ_STATUS, value);
    if (!value[3]) bcp_error(name, $sformatf("IRQ_STATUS %h without LINK", value));
    env.wait_cycles(2);
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with LINK set and enabled");
    sb.read(BCP_REG_PROMPTS, before_timeout);

    env.wait_cycle(now + 8_064);
    sb.finish_run();
    sb.check_run("dead link");
    if (sb.model.timeout_status != 24'(1) << dead) bcp_error(name, "the model has other timeouts");
    if (sb.counter_value[BCP_CNT_PROMPTS] <= before_timeout)
      bcp_error(name, "no pair after the timeout");

    env.write_expect(BCP_REG_IRQ_STATUS, 32'h08);
    sb.read(BCP_REG_IRQ_STATUS, value);
    if (value[3] || !value[0]) bcp_error(name, $sformatf("IRQ_STATUS %h after clearing LINK", value));
    env.wait_cycles(2);
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, "irq high after LINK was cleared");
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);
  endtask
endclass

// DR-7: a module's clock jumps 1 ms ahead. Its words are range errors that
// do not restart the link timer, so the lane times out.
class bcp_test_clock_jump_forward extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "clock_jump_forward");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
    sb.settings.link_timeout = 3;
  endfunction

  task body();
    longint unsigned now;
    int lane;
    lane = $urandom_range(23, 0);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[lane].add_clock_jump(now + 2_000, 64'sd65_536_000);
    env.gen.add_burst(lane, now + 1_500, now + 4_000, 8.0e6);
    random_traffic(7_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("1 ms ahead");
    if (sb.model.timeout_status != 24'(1) << lane)
      bcp_error(name, $sformatf("lane %0d was not the only one predicted to time out", lane));
    if (!sb.model.drop_status[lane]) bcp_error(name, "no range error predicted");
    if (sb.counter_value[BCP_CNT_DROPPED] == 0) bcp_error(name, "DROPPED is zero");
  endtask
endclass

// A module's clock jumps 80 ticks back during a burst, so its next words are late.
class bcp_test_clock_jump_back extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "clock_jump_back");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
    sb.expect_no_overflow = 0;
  endfunction

  task body();
    longint unsigned now;
    int lane;
    lane = $urandom_range(23, 0);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[lane].add_clock_jump(now + 2_500, -64'sd81_920);
    env.gen.add_burst(lane, now + 1_500, now + 3_500, 10.0e6);
    random_traffic(7_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("80 ticks back");
    if (sb.model.timeout_status != 0) bcp_error(name, "a timeout was predicted");
    if (sb.model.drop_status != 24'(1) << lane)
      bcp_error(name, $sformatf("drops predicted on lanes %h, expected lane %0d alone",
                                sb.model.drop_status, lane));
    if (sb.counter_value[BCP_CNT_DROPPED] < 5)
      bcp_error(name, $sformatf("DROPPED %0d, expected a burst of late singles",
                                sb.counter_value[BCP_CNT_DROPPED]));
  endtask
endclass

// DR-6, timeout part: a lane falls silent with five singles in its sorter
class bcp_test_link_timeout_entries extends bcp_scored_test;
  logic [31:0] prompts_mid;
  logic [31:0] timeouts_mid;

  function new(bcp_env env);
    super.new(env, "link_timeout_entries");
    cycle_budget = 45_000;
  endfunction

  // the pairs must come out at the timeout, well before RUN = 0
  task read_mid_run();
    longint unsigned origin;
    wait (env.running);
    origin = bcp_cycle();
    env.wait_cycle(origin + 400);
    sb.read(BCP_REG_PROMPTS, prompts_mid);
    sb.read(BCP_REG_TIMEOUT_STATUS, timeouts_mid);
  endtask

  task body();
    fork
      read_mid_run();
    join_none
    play_cases('{"timeout_entries"});
    if (prompts_mid != 5 || timeouts_mid != 32'h8)
      bcp_error(name, $sformatf("PROMPTS %0d and TIMEOUT_STATUS %h 400 cycles into the run, expected 5 and 8",
                                prompts_mid, timeouts_mid));
  endtask
endclass

// A module left out of MODULE_EN keeps sending, errors and late words included.
class bcp_test_module_disabled extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "module_disabled");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  task body();
    longint unsigned now;
    bcp_run_record run;
    bcp_single_t late;
    int off;
    int taken;
    int singles;
    int counted;
    off = $urandom_range(23, 0);
    sb.settings.module_en = 24'hFF_FFFF & ~(24'(1) << off);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[off].add_error_word(now + 1_200);
    late.time50 = 50'((env.time_base + now + 2_000) * BCP_FINE_PER_TICK - 500_000);
    late.module_id = 5'(off);
    late.crystal = 8'd9;
    late.energy = 12'd700;
    env.links[off].add_word(now + 2_000, bcp_single_word(late));
    env.gen.add_burst(off, now + 1_000, now + 3_000, 10.0e6);
    random_traffic(6_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("one module off");

    run = env.last_run();
    taken = 0;
    singles = 0;
    counted = 0;
    foreach (run.xfers[i]) begin
      if (run.xfers[i].word[71:70] != BCP_KIND_SINGLE) continue;
      if (run.xfers[i].lane == off) singles++;
      else counted++;
    end
    foreach (run.xfers[i]) if (run.xfers[i].lane == off) taken++;
    if (singles < 20) bcp_error(name, $sformatf("lane %0d delivered only %0d singles", off, singles));
    if (sb.counter_value[BCP_CNT_SINGLES_IN] != counted)
      bcp_error(name, $sformatf("SINGLES_IN %0d, the enabled lanes delivered %0d singles",
                                sb.counter_value[BCP_CNT_SINGLES_IN], counted));
    if (sb.model.link_error_status[off] || sb.model.drop_status[off])
      bcp_error(name, "status predicted for the disabled module");
    bcp_info(name, $sformatf("lane %0d: %0d words taken, %0d singles, none counted", off, taken, singles));
  endtask
endclass

// DR-5: repeat hits in both crystals of a pair under each policy
class bcp_test_same_crystal_policies extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "same_crystal_policies");
    cycle_budget = 60_000;
  endfunction

  task body();
    string names[$];
    names = '{"repeat_hits", "same_crystal"};
    for (int policy = 0; policy < 3; policy++)
      foreach (names[i]) begin
        bcp_case stimulus;
        stimulus = load_case(names[i]);
        stimulus.settings["POLICY"] = $sformatf("%0d", policy);
        play_case(stimulus);
      end
  endtask
endclass

// eight followers and a truncating ninth under each policy
class bcp_test_policy_truncation extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "policy_truncation");
    cycle_budget = 64_000;
  endfunction

  task body();
    play_cases('{"eight_followers_take_all", "eight_followers_kill", "eight_followers",
                 "nine_followers_take_all", "nine_followers_kill", "nine_followers"});
  endtask
endclass

// DR-16 with two singles in the stalled lane, so one stays in the sorter
// while the heartbeats pass 131,072 LSB beyond it.
class bcp_test_merge_stall_two_entries extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "merge_stall_two_entries");
    cycle_budget = 45_000;
  endfunction

  task body();
    bcp_case stall;
    longint unsigned start;
    stall = new("merge_stall_two_entries");
    stall.settings["MODULE_EN"] = "001001";
    start = 64'd5000;
    stall.add_heartbeat(0, 0, 50'(start << 10));
    stall.add_heartbeat(0, 12, 50'(start << 10));
    stall.add_single(4, 0, 50'((start + 10) << 10), 7, 500);
    stall.add_single(5, 0, 50'((start + 20) << 10), 8, 505);
    for (int k = 1; k <= 14; k++) stall.add_heartbeat(5 + 24 * k, 0, 50'((start + 20 + 16 * k) << 10));
    stall.add_single(360, 12, 50'(((start + 10) << 10) + 100), 9, 510);
    stall.add_single(361, 12, 50'(((start + 20) << 10) + 60), 11, 515);
    stall.add_heartbeat(362, 12, 50'((start + 20 + 16 * 14) << 10));
    stall.add_heartbeat(380, 0, 50'((start + 20 + 16 * 16) << 10));
    stall.add_heartbeat(380, 12, 50'((start + 20 + 16 * 16) << 10));
    stall.stop_offset = 400;
    stall.add_expected_event(bcp_pair_word(0, 7, 12 * 256 + 9, 100, 500, 510));
    stall.add_expected_event(bcp_pair_word(0, 8, 12 * 256 + 11, 60, 505, 515));
    play_case(stall);
    if (sb.counter_value[BCP_CNT_SORTER_OVERFLOWS] != 0)
      bcp_error(name, $sformatf("SORTER_OVERFLOWS %0d", sb.counter_value[BCP_CNT_SORTER_OVERFLOWS]));
  endtask
endclass

// The timeout must come between LINK_TIMEOUT - 1 and LINK_TIMEOUT microseconds
// after the lane's last kept word, so the status is sampled on both sides.
class bcp_test_link_timeout_timing extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "link_timeout_timing");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 4.0e6;
    sb.settings.link_timeout = 4;
  endfunction

  task body();
    longint unsigned now;
    longint unsigned last;
    logic [31:0] value;
    int lane;
    lane = $urandom_range(23, 0);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    foreach (env.links[i]) env.links[i].add_silence(now, now + 2_000);
    env.links[lane].add_dead(now + 500);
    start_traffic(6_000);

    // last word of the lane, which raised B because the lane only sent heartbeats
    env.wait_cycle(now + 520);
    last = 0;
    foreach (env.monitor.xfers[i])
      if (env.monitor.xfers[i].lane == lane && env.monitor.xfers[i].cycle > last)
        last = env.monitor.xfers[i].cycle;
    if (last == 0) bcp_fail($sformatf("lane %0d sent nothing", lane));

    env.wait_cycle(last + 3 * 64 - 8);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (value[lane]) bcp_error(name, $sformatf("lane %0d timed out within 3 us of its last word", lane));
    env.wait_cycle(last + 4 * 64 + 12);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (!value[lane]) bcp_error(name, $sformatf("lane %0d not timed out 4 us after its last word", lane));

    env.wait_cycle(now + 6_064);
    sb.finish_run();
    sb.check_run("timeout timing");
  endtask
endclass

function automatic bcp_base_test bcp_create_hist_test(string name, bcp_env env);
  case (name)
    "hist_model": begin
      bcp_test_hist_model test = new(env);
      return test;
    end
    "link_timeout_timing": begin
      bcp_test_link_timeout_timing test = new(env);
      return test;
    end
    "hist_basic": begin
      bcp_test_hist_basic test = new(env);
      return test;
    end
    "hist_separate": begin
      bcp_test_hist_separate test = new(env);
      return test;
    end
    "hist_same_word": begin
      bcp_test_hist_same_word test = new(env);
      return test;
    end
    "hist_write_pending": begin
      bcp_test_hist_write_pending test = new(env);
      return test;
    end
    "hist_saturation": begin
      bcp_test_hist_saturation test = new(env);
      return test;
    end
    "lor_index_wrap": begin
      bcp_test_lor_index_wrap test = new(env);
      return test;
    end
    "hist_out_of_range": begin
      bcp_test_hist_out_of_range test = new(env);
      return test;
    end
    "silence_100us": begin
      bcp_test_silence_100us test = new(env);
      return test;
    end
    "dead_link": begin
      bcp_test_dead_link test = new(env);
      return test;
    end
    "clock_jump_forward": begin
      bcp_test_clock_jump_forward test = new(env);
      return test;
    end
    "clock_jump_back": begin
      bcp_test_clock_jump_back test = new(env);
      return test;
    end
    "link_timeout_entries": begin
      bcp_test_link_timeout_entries test = new(env);
      return test;
    end
    "module_disabled": begin
      bcp_test_module_disabled test = new(env);
      return test;
    end
    "same_crystal_policies": begin
      bcp_test_same_crystal_policies test = new(env);
      return test;
    end
    "policy_truncation": begin
      bcp_test_policy_truncation test = new(env);
      return test;
    end
    "merge_stall_two_entries": begin
      bcp_test_merge_stall_two_entries test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
