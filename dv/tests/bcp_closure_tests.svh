// DR-21: groups of nine singles within W at close to one single a cycle, so
// each group opener has 8 followers, while the histogram path backpressures
// the coincidence output. Lane 0 opens every group and lanes 8 to 15 follow.
class bcp_test_followers_backpressure extends bcp_hist_test;
  function new(bcp_env env);
    super.new(env, "followers_backpressure");
    cycle_budget = 60_000;
  endfunction

  // the links hold the singles that wait while the coincidence unit stalls
  function void configure();
    random_time_base();
    env.links[0].depth = 1024;
    for (int lane = 8; lane < 16; lane++) env.links[lane].depth = 1024;
    sb.allow_list_loss = 1;
  endfunction

  task body();
    bcp_single_t singles[BCP_LANES][$];
    longint unsigned now;
    longint unsigned first;
    int eight_followers;
    int largest_fill;

    hist.enabled = 1;
    hist.separate = 1;
    hist.plane_per_ring_pair();
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    first = now + 200;

    for (int burst = 0; burst < 5; burst++)
      for (int group = 0; group < 40; group++) begin
        longint unsigned tick;
        tick = env.time_base + first + 3_000 * burst + 10 * group;
        for (int member = 0; member < 9; member++) begin
          bcp_single_t single;
          int lane;
          lane = member == 0 ? 0 : 7 + member;
          single.time50 = 50'(tick * BCP_FINE_PER_TICK + 64'(20 * member));
          single.module_id = 5'(lane);
          single.crystal = 8'($urandom_range(255, 0));
          single.energy = 12'($urandom_range(600, 400));
          singles[lane].push_back(single);
        end
      end
    foreach (env.links[lane]) env.links[lane].load(singles[lane]);
    env.enable_links();
    env.wait_cycle(first + 15_000);
    env.wait_links_idle(30_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("eight followers");

    eight_followers = 0;
    foreach (sb.model.prompt_windows[w])
      if (sb.model.prompt_windows[w].followers.size() == 8) eight_followers++;
    largest_fill = 0;
    foreach (env.links[lane])
      if (env.links[lane].max_fill > largest_fill) largest_fill = env.links[lane].max_fill;
    bcp_info(name, $sformatf("%0d windows with 8 followers, %0d event words checked, %0d lost to a full FIFO, link buffers up to %0d words",
                             eight_followers, sb.event_words, sb.marker_total, largest_fill));
    if (eight_followers < 200) bcp_error(name, $sformatf("%0d windows with 8 followers, expected 200", eight_followers));
    if (sb.hist.model.binned_prompts == 0) bcp_error(name, "no increment reached the histogram");
    if (largest_fill < 32) bcp_error(name, "the coincidence unit never held the links back");
  endtask
endclass

// DR-22: one word, one bin, hit by a pair every 7 cycles (9.1 M/s offered)
// for 2,400 pairs with 40-cycle reads and 30 % backpressure. B responses come
// up to 33 cycles after the data, so several writes of the word can be in
// flight and the memory must keep their order.
class bcp_test_hist_hot_word extends bcp_hist_test;
  int unsigned pairs = 2_400;
  int unsigned spacing = 7;

  function new(bcp_env env);
    super.new(env, "hist_hot_word");
    cycle_budget = 200_000;
  endfunction

  function void configure();
    env.links[0].depth = 4096;
    env.links[12].depth = 4096;
    env.dram.response_gap_max = 32;
  endfunction

  // No heartbeats are needed between pairs 7 cycles apart. DELAY_OFS is not a
  // multiple of the spacing, so no delayed window finds a single.
  function bcp_case hot_train();
    bcp_case train;
    longint unsigned start;
    longint unsigned offset;
    train = new("hot word");
    train.settings["MODULE_EN"] = "001001";
    start = 64'd3000;
    train.add_heartbeat(0, 0, 50'(start << 10));
    train.add_heartbeat(0, 12, 50'(start << 10));
    offset = 8;
    for (int unsigned pair = 0; pair < pairs; pair++) begin
      train.add_single(offset, 0, 50'((start + offset) << 10), 3, 500);
      train.add_single(offset, 12, 50'(((start + offset) << 10) + 10), 3, 510);
      offset += spacing;
    end
    train.add_heartbeat(offset + 40, 0, 50'((start + offset + 100) << 10));
    train.add_heartbeat(offset + 40, 12, 50'((start + offset + 100) << 10));
    train.stop_offset = offset + 60;
    return train;
  endfunction

  task body();
    longint unsigned first_write;
    longint unsigned last_write;
    int unsigned first_beat;
    int unsigned writes;
    real offered;
    real sustained;

    hist.enabled = 1;
    hist.separate = 1;
    hist.tof_bins = 4;
    hist.tof_bin_w = 50;
    hist.num_planes = 1;
    foreach (hist.plane_lut[i]) hist.plane_lut[i] = 9'h100;
    first_beat = env.dram.beats.size();
    play_case(hot_train(), 0, 400_000);

    first_write = 0;
    last_write = 0;
    writes = 0;
    for (int i = first_beat; i < env.dram.beats.size(); i++) begin
      if (env.dram.beats[i].id != `BCP_ID_HIST) continue;
      if (writes == 0) first_write = env.dram.beats[i].cycle;
      last_write = env.dram.beats[i].cycle;
      writes++;
    end
    offered = 64.0e6 / real'(spacing);
    sustained = last_write > first_write ?
        real'(sb.hist.model.binned_prompts) * 64.0e6 / real'(last_write - first_write) : 0.0;
    $display("HOT WORD: %0d increments to one bin in %0d writes (%0d held to issue order in the memory), offered %0.2f M/s, sustained %0.2f M/s, target 8 M/s",
             sb.hist.model.binned_prompts, writes, env.dram.ordered_commits, offered * 1.0e-6,
             sustained * 1.0e-6);
    if (sb.hist.model.final_words.size() != 1 || sb.hist.model.binned_prompts != pairs ||
        sb.hist.model.binned_delays != 0)
      bcp_error(name, $sformatf("%0d words, %0d prompts and %0d delays binned, meant one word and %0d prompts",
                                sb.hist.model.final_words.size(), sb.hist.model.binned_prompts,
                                sb.hist.model.binned_delays, pairs));
    if (sustained < 8.0e6) bcp_error(name, $sformatf("one hot word served at %0.2f M/s", sustained * 1.0e-6));
  endtask
endclass

// DR-23: lane 12 falls silent for 10 us and holds the merge while lane 0
// holds two singles and keeps sending heartbeats at its own time. Its bound
// stops 131,071 LSB above its earliest entry and its heartbeats wait on the
// link, so the link gets room for 64 words.
class bcp_test_merge_stall_10us extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "merge_stall_10us");
    cycle_budget = 45_000;
  endfunction

  task body();
    bcp_case stall;
    longint unsigned start;
    int unsigned depth;
    stall = new("merge_stall_10us");
    stall.settings["MODULE_EN"] = "001001";
    start = 64'd5000;
    stall.add_heartbeat(0, 0, 50'(start << 10));
    stall.add_heartbeat(0, 12, 50'(start << 10));
    stall.add_single(4, 0, 50'((start + 10) << 10), 7, 500);
    stall.add_single(100, 0, 50'((start + 100) << 10), 8, 505);
    for (int offset = 20; offset <= 640; offset += 16)
      if (offset != 100) stall.add_heartbeat(offset, 0, 50'((start + offset - 2) << 10));
    stall.add_single(650, 12, 50'(((start + 10) << 10) + 100), 9, 510);
    stall.add_single(652, 12, 50'(((start + 100) << 10) + 50), 10, 515);
    stall.add_heartbeat(654, 12, 50'((start + 650) << 10));
    stall.add_heartbeat(680, 0, 50'((start + 678) << 10));
    stall.add_heartbeat(680, 12, 50'((start + 678) << 10));
    stall.stop_offset = 700;
    stall.add_expected_event(bcp_pair_word(0, 7, 12 * 256 + 9, 100, 500, 510));
    stall.add_expected_event(bcp_pair_word(0, 8, 12 * 256 + 10, 50, 505, 515));
    depth = env.links[0].depth;
    env.links[0].depth = 64;
    play_case(stall);
    env.links[0].depth = depth;
    if (sb.counter_value[BCP_CNT_DROPPED] != 0 || sb.counter_value[BCP_CNT_PROMPTS] != 2)
      bcp_error(name, $sformatf("DROPPED %0d and PROMPTS %0d, expected 0 and 2",
                                sb.counter_value[BCP_CNT_DROPPED], sb.counter_value[BCP_CNT_PROMPTS]));
  endtask
endclass

// DR-25: one module 40 ms ahead and one 40 ms behind from the first word,
// while the others run at 8 Mcps. Every word of the far lanes is a range
// error, so they hold the merge until their timers close them. LINK_TIMEOUT
// is 2 us, so that stall lasts at most 128 cycles, which the 16-word link
// buffers ride out at this rate without losing a word.
class bcp_test_far_modules extends bcp_scored_test;
  function new(bcp_env env);
    super.new(env, "far_modules");
    cycle_budget = 45_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.link_timeout = 2;
  endfunction

  task body();
    localparam longint FortyMs = 64'sd2_560_000 * 1024;
    longint unsigned now;
    logic [31:0] value;
    logic [23:0] far_lanes;
    int unsigned far_singles;
    int ahead;
    int behind;

    // lane 0 is left out, so that it seeds the run clock
    ahead = $urandom_range(23, 1);
    do behind = $urandom_range(23, 1); while (behind == ahead);
    far_lanes = 24'(1) << ahead | 24'(1) << behind;
    env.links[ahead].add_clock_jump(0, FortyMs);
    env.links[behind].add_clock_jump(0, -FortyMs);

    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h18);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    random_traffic(8_000);
    env.wait_links_idle(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run($sformatf("lane %0d ahead, lane %0d behind", ahead, behind));

    far_singles = env.links[ahead].sent_singles + env.links[behind].sent_singles;
    bcp_info(name, $sformatf("lanes %0d and %0d sent %0d singles, DROPPED %0d, SINGLES_IN %0d",
                             ahead, behind, far_singles, sb.counter_value[BCP_CNT_DROPPED],
                             sb.counter_value[BCP_CNT_SINGLES_IN]));
    if (far_singles == 0) bcp_error(name, "the far modules sent no single");
    if (sb.counter_value[BCP_CNT_DROPPED] != far_singles)
      bcp_error(name, $sformatf("DROPPED %0d, the far modules sent %0d singles",
                                sb.counter_value[BCP_CNT_DROPPED], far_singles));
    if (sb.counter_value[BCP_CNT_ACCEPTED] + sb.counter_value[BCP_CNT_REJECTED] + far_singles !=
        sb.counter_value[BCP_CNT_SINGLES_IN])
      bcp_error(name, "the other modules lost singles");
    sb.read(BCP_REG_DROP_STATUS, value);
    if (value != 32'(far_lanes)) bcp_error(name, $sformatf("DROP_STATUS %h, expected %h", value, far_lanes));
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (value != 32'(far_lanes)) bcp_error(name, $sformatf("TIMEOUT_STATUS %h, expected %h", value, far_lanes));
    sb.read(BCP_REG_IRQ_STATUS, value);
    if (value[4:3] != 2'b11) bcp_error(name, $sformatf("IRQ_STATUS %h without DROP and LINK", value));
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with DROP and LINK enabled");
    foreach (env.links[i])
      if (env.links[i].lost_singles != 0 || env.links[i].lost_heartbeats != 0)
        bcp_error(name, env.links[i].summary());
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
  endtask
endclass

// Case stimulus with no heartbeat of the links' own, so that the case words
// alone decide the seed.
class bcp_run_clock_test extends bcp_scored_test;
  function new(bcp_env env, string name);
    super.new(env, name);
  endfunction

  task play_bare(bcp_case stimulus);
    foreach (env.links[i]) env.links[i].heartbeats_on = 0;
    play_case(stimulus);
    foreach (env.links[i]) env.links[i].heartbeats_on = 1;
  endtask

  function void expect_first_word(logic [63:0] word);
    if (sb.observed.size() == 0 || sb.observed[0] !== word)
      bcp_error(name, $sformatf("first list word %s, expected %s",
                                sb.observed.size() == 0 ? "none" : bcp_word_text(sb.observed[0]),
                                bcp_word_text(word)));
  endfunction
endclass

// Lanes 2, 5 and 14 send their first words in one cycle and lane 2 seeds the
// run clock, although lane 5 has the earlier time. Lanes 9 and 20 are 40 ms
// ahead and behind from their first word.
class bcp_test_run_clock_seed extends bcp_run_clock_test;
  function new(bcp_env env);
    super.new(env, "run_clock_seed");
    cycle_budget = 20_000;
  endfunction

  task body();
    play_bare(load_case("run_clock_seed"));
    expect_first_word(bcp_mark_word(40'd3_000_003));
  endtask
endclass

// DR-26: lane 3 enters 16,084 ticks behind the run clock and lane 10 15,800
// ahead, while silent lane 20 holds the merge until it times out at 120 us.
// Lane 17 enters 7,000 cycles later, 15,800 ticks ahead, so the live times in
// the merge span 38,884 ticks, more than 2^25 LSB. Each entering lane has a
// partner six lanes up. Both send a heartbeat every 600 cycles, kept or
// waiting behind their stalled entries, so that neither times out. A lane
// ahead of the clock keeps its heartbeats 16,000 ticks ahead, later than its
// bound and inside the range.
class bcp_test_run_clock_spread extends bcp_run_clock_test;
  function new(bcp_env env);
    super.new(env, "run_clock_spread");
    cycle_budget = 30_000;
  endfunction

  function void add_pair(bcp_case spread, int offset, int lane, longint start, longint lead,
                         int crystal, int dt, int energy);
    longint unsigned tick;
    tick = 64'(start + offset + lead);
    spread.add_single(offset, lane, 50'(tick << 10), crystal, energy);
    spread.add_single(offset, lane + 6, 50'((tick << 10) + 64'(dt)), crystal + 1, energy + 10);
    for (int beat = offset + 35; beat < 7_900; beat += 600) begin
      tick = 64'(start + beat - 1 + (lead > 0 ? 16_000 : 0));
      spread.add_heartbeat(beat, lane, 50'(tick << 10));
      spread.add_heartbeat(beat, lane + 6, 50'(tick << 10));
    end
    spread.add_expected_event(bcp_pair_word(0, lane * 256 + crystal, (lane + 6) * 256 + crystal + 1,
                                            dt, energy, energy + 10));
  endfunction

  task body();
    bcp_case spread;
    longint start;
    spread = new("run_clock_spread");
    spread.settings["MODULE_EN"] = "930609";
    spread.settings["LINK_TIMEOUT"] = "120";
    start = 64'd6_000_000;
    spread.add_heartbeat(0, 0, 50'(start << 10));
    for (int offset = 40; offset <= 8_160; offset += 40)
      spread.add_heartbeat(offset, 0, 50'((start + offset - 1) << 10));
    add_pair(spread, 5, 3, start, -16_089, 1, 30, 500);
    add_pair(spread, 5, 10, start, 15_795, 3, 40, 520);
    add_pair(spread, 7_000, 17, start, 15_800, 5, 50, 540);
    spread.stop_offset = 8_200;
    play_bare(spread);
    expect_first_word(bcp_pair_word(0, 3 * 256 + 1, 9 * 256 + 2, 30, 500, 510));
    if (sb.model.timeout_status != 24'h10_0000)
      bcp_error(name, $sformatf("timeouts predicted on lanes %h, expected lane 20 alone",
                                sb.model.timeout_status));
  endtask
endclass

function automatic bcp_base_test bcp_create_closure_test(string name, bcp_env env);
  case (name)
    "followers_backpressure": begin
      bcp_test_followers_backpressure test = new(env);
      return test;
    end
    "hist_hot_word": begin
      bcp_test_hist_hot_word test = new(env);
      return test;
    end
    "merge_stall_10us": begin
      bcp_test_merge_stall_10us test = new(env);
      return test;
    end
    "far_modules": begin
      bcp_test_far_modules test = new(env);
      return test;
    end
    "run_clock_seed": begin
      bcp_test_run_clock_seed test = new(env);
      return test;
    end
    "run_clock_spread": begin
      bcp_test_run_clock_spread test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
