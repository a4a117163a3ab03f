// Tests aimed at the ingress groups, links 4g to 4g+3 forming group g. Each
// is scored in full by the model, with the histogram on.
class bcp_group_test extends bcp_hist_test;
  int group;

  function new(bcp_env env, string name);
    super.new(env, name);
    sb.model.model_sorter = 1;
  endfunction

  function logic [BCP_LANES-1:0] group_lanes(int index);
    return 24'hF << (4 * index);
  endfunction

  function void histogram_on();
    hist.enabled = 1;
    hist.separate = 1;
    hist.plane_per_ring_pair();
  endfunction

  // detector time at the start of a cycle
  function longint unsigned real_time(longint unsigned cycle);
    return (env.time_base + cycle) * BCP_FINE_PER_TICK;
  endfunction

  function logic [71:0] single_word(int lane, longint unsigned stamp, int crystal, int energy);
    bcp_single_t single;
    single.time50 = 50'(stamp);
    single.module_id = 5'(lane);
    single.crystal = 8'(crystal);
    single.energy = 12'(energy);
    return bcp_single_word(single);
  endfunction

  // no single, heartbeat or injected word lost on these links
  function void expect_links_whole(logic [BCP_LANES-1:0] lanes);
    foreach (env.links[i])
      if (lanes[i] && (env.links[i].lost_singles != 0 || env.links[i].lost_heartbeats != 0 ||
                       env.links[i].lost_other != 0))
        bcp_error(name, {"words lost: ", env.links[i].summary()});
  endfunction

  function void expect_counter(bcp_counter_e counter, int unsigned value);
    if (sb.counter_value[counter] != value)
      bcp_error(name, $sformatf("%s %0d, expected %0d", bcp_counter_name(int'(counter)),
                                sb.counter_value[counter], value));
  endfunction
endclass

// One link of a group runs ahead of the others, so that the merge holds its
// entries while its neighbours burst at 4 Mcps with 256 ns disorder. Each
// round holds it three times: by a full sorter whose earliest entry is due,
// by a heartbeat past the span cap, and by a single past the span cap.
class bcp_test_group_span_hold extends bcp_group_test;
  typedef struct {
    longint unsigned first;
    int unsigned     length;
    int unsigned     neighbour_words;
  } wait_t;

  localparam longint unsigned LEAD_FULL = 64 * 1024;
  localparam longint unsigned LEAD_SPAN = 48 * 1024;
  localparam int unsigned HOLD_MIN = 24;

  int held;
  wait_t waits[$];
  longint unsigned phase_first[$];
  string phase_name[$];

  function new(bcp_env env);
    super.new(env, "group_span_hold");
    cycle_budget = 70_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  // runs of cycles in which the held link offers a word that is not taken
  task watch_held();
    int unsigned length;
    int unsigned words;
    longint unsigned first;
    length = 0;
    words = 0;
    first = 0;
    forever begin
      logic [BCP_LANES-1:0] valid;
      logic [BCP_LANES-1:0] ready;
      @(env.bus.cb);
      valid = env.bus.cb.tvalid;
      ready = env.bus.cb.tready;
      for (int lane = 4 * group; lane < 4 * group + 4; lane++)
        if (lane != held && valid[lane] && ready[lane]) words++;
      if (valid[held] && !ready[held]) begin
        if (length == 0) begin
          first = bcp_cycle();
          words = 0;
        end
        length++;
      end else if (length != 0) begin
        waits.push_back('{first, length, words});
        length = 0;
      end
    end
  endtask

  // nine singles 17,000 LSB apart, each making the one before it due
  function void full_sorter(longint unsigned cycle, int round);
    longint unsigned first;
    first = real_time(cycle) + LEAD_FULL;
    for (int k = 0; k < 9; k++)
      env.links[held].add_word(cycle + 2 * k, single_word(held, first + 17_000 * k, 16 * k + round,
                                                          500 + 10 * round + k));
    phase_first.push_back(cycle);
    phase_name.push_back("full sorter");
  endfunction

  // a due single, then a heartbeat 140,000 LSB past it
  function void span_heartbeat(longint unsigned cycle, int round);
    longint unsigned first;
    first = real_time(cycle) + LEAD_SPAN;
    env.links[held].add_word(cycle, single_word(held, first, 200 + round, 900 + round));
    env.links[held].add_word(cycle + 2, bcp_heartbeat_word(50'(first + 1024)));
    env.links[held].add_word(cycle + 4, bcp_heartbeat_word(50'(first + 140_000)));
    phase_first.push_back(cycle);
    phase_name.push_back("span cap, heartbeat");
  endfunction

  // a due single, then a single whose raise would pass the cap by 2,152 LSB
  function void span_single(longint unsigned cycle, int round);
    longint unsigned first;
    first = real_time(cycle) + LEAD_SPAN;
    env.links[held].add_word(cycle, single_word(held, first, 210 + round, 950 + round));
    env.links[held].add_word(cycle + 2, bcp_heartbeat_word(50'(first + 1024)));
    env.links[held].add_word(cycle + 4, single_word(held, first + 150_000, 220 + round, 980 + round));
    phase_first.push_back(cycle);
    phase_name.push_back("span cap, single");
  endfunction

  function void check_holds();
    foreach (phase_first[p]) begin
      wait_t longest;
      longest = '{0, 0, 0};
      foreach (waits[w])
        if (waits[w].first >= phase_first[p] && waits[w].first < phase_first[p] + 200 &&
            waits[w].length > longest.length)
          longest = waits[w];
      bcp_info(name, $sformatf("%s at cycle %0d: link %0d waited %0d cycles from %0d, neighbours took %0d words meanwhile",
                               phase_name[p], phase_first[p], held, longest.length, longest.first,
                               longest.neighbour_words));
      if (longest.length < HOLD_MIN)
        bcp_error(name, $sformatf("%s at cycle %0d: link %0d was held for at most %0d cycles",
                                  phase_name[p], phase_first[p], held, longest.length));
      else if (longest.neighbour_words < 4)
        bcp_error(name, $sformatf("%s at cycle %0d: the neighbours took %0d words while link %0d waited %0d cycles",
                                  phase_name[p], phase_first[p], longest.neighbour_words, held,
                                  longest.length));
    end
  endfunction

  task body();
    longint unsigned now;
    group = $urandom_range(5, 0);
    held = 4 * group + $urandom_range(3, 0);
    histogram_on();
    fork
      watch_held();
    join_none

    sb.load_settings();
    sb.mark_links();
    sb.start_run();
    now = bcp_cycle();
    for (int lane = 4 * group; lane < 4 * group + 4; lane++)
      if (lane != held) env.gen.add_burst(lane, now + 500, now + 6_800, 4.0e6);
    for (int round = 0; round < 3; round++) begin
      full_sorter(now + 1_000 + 1_800 * round, round);
      span_heartbeat(now + 1_600 + 1_800 * round, round);
      span_single(now + 2_200 + 1_800 * round, round);
    end
    env.gen.build_span(now + 1, now + 7_000);
    env.gen.singles[held].delete();
    env.load_links();
    env.enable_links();
    env.wait_cycle(now + 7_000);
    env.wait_links_idle(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run($sformatf("link %0d held in group %0d", held, group));
    void'(sb.account_links());

    check_holds();
    expect_links_whole(group_lanes(group));
    expect_counter(BCP_CNT_DROPPED, 0);
    expect_counter(BCP_CNT_SORTER_OVERFLOWS, 0);
    hist.enabled = 0;
  endtask
endclass

// All four links of one group burst at 4 Mcps each with a heartbeat every 16
// cycles, which is 16 Mcps of singles and 16 M heartbeats/s into the group.
class bcp_test_group_burst extends bcp_group_test;
  function new(bcp_env env);
    super.new(env, "group_burst");
    cycle_budget = 70_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  task body();
    longint unsigned now;
    int unsigned group_singles;
    int unsigned most_fill;
    group = $urandom_range(5, 0);
    histogram_on();
    sb.load_settings();
    sb.mark_links();
    sb.start_run();
    now = bcp_cycle();
    for (int lane = 4 * group; lane < 4 * group + 4; lane++)
      env.gen.add_burst(lane, now + 500, now + 12_500, 4.0e6);
    start_traffic(13_000);
    env.wait_cycle(now + 13_000);
    env.wait_links_idle(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run($sformatf("group %0d bursts", group));
    void'(sb.account_links());

    group_singles = 0;
    most_fill = 0;
    for (int lane = 4 * group; lane < 4 * group + 4; lane++) begin
      group_singles += env.links[lane].sent_singles;
      if (env.links[lane].max_fill > most_fill) most_fill = env.links[lane].max_fill;
    end
    bcp_info(name, $sformatf("group %0d: %0d singles, largest link buffer fill %0d of %0d", group,
                             group_singles, most_fill, env.links[4 * group].depth));
    if (group_singles < 2_400)
      bcp_error(name, $sformatf("group %0d sent only %0d singles in the burst", group, group_singles));
    expect_links_whole('1);
    hist.enabled = 0;
  endtask
endclass

// A run is reset with traffic on the links, and every link of one group gets
// a new word in every reset cycle. No word may be taken in reset, the word
// offered in the first cycle after it is taken and discarded uncounted, as
// in any idle cycle, and in the next run the word that every link of the
// group offers in the first cycle of the run is taken and counted.
class bcp_test_group_reset_words extends bcp_group_test;
  localparam int unsigned RESET_CYCLES = 8;

  function new(bcp_env env);
    super.new(env, "group_reset_words");
    cycle_budget = 90_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  task reset_with_words();
    logic [BCP_LANES-1:0] lanes;
    logic [BCP_LANES-1:0] offered;
    logic [BCP_LANES-1:0] ready;

    // three words a link a cycle ahead, so that one is left for the first reset cycle
    lanes = group_lanes(group);
    @(env.sys.cb);
    for (int lane = 4 * group; lane < 4 * group + 4; lane++)
      for (int k = 0; k < 3; k++)
        env.links[lane].add_word(bcp_cycle(), single_word(lane, real_time(bcp_cycle()), 14 + k, 700));
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b0;
    env.monitor.stop_run(bcp_cycle(), 1);
    env.running = 0;

    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      for (int lane = 4 * group; lane < 4 * group + 4; lane++)
        env.links[lane].add_word(bcp_cycle(), cycle % 2 == 0 ?
                                 single_word(lane, real_time(bcp_cycle()), 18 + cycle, 710 + cycle) :
                                 bcp_heartbeat_word(50'(real_time(bcp_cycle()) - 20_000)));
      @(env.sys.cb);
      offered = env.bus.cb.tvalid;
      ready = env.bus.cb.tready;
      if (ready !== '0)
        bcp_error(name, $sformatf("reset cycle %0d: s_axis_tready %h", cycle, ready));
      if ((offered & lanes) != lanes)
        bcp_error(name, $sformatf("reset cycle %0d: group %0d offered words on %h only", cycle,
                                  group, offered & lanes));
    end
    sb.forget_state();

    env.sys.cb.rst_n <= 1'b1;
    @(env.sys.cb);
    env.reset_release_cycle = bcp_cycle();
    offered = env.bus.cb.tvalid;
    ready = env.bus.cb.tready;
    if ((offered & lanes) != lanes)
      bcp_error(name, $sformatf("group %0d offered words on %h only in the first cycle after reset",
                                group, offered & lanes));
    if ((offered & lanes & ~ready) != 0)
      bcp_error(name, $sformatf("first cycle after reset: lanes %h offered, ready %h", offered & lanes,
                                ready & lanes));
    bcp_info(name, $sformatf("reset released at cycle %0d, group %0d ready %h", bcp_cycle(), group,
                             ready & lanes));
  endtask

  // singles that the group's links offer around RUN = 1, one a cycle
  task start_with_words(output logic [71:0] first_words[4]);
    longint unsigned now;
    bcp_run_record run;
    logic [BCP_LANES-1:0] offered;
    now = bcp_cycle();
    for (int lane = 4 * group; lane < 4 * group + 4; lane++) begin
      env.links[lane].heartbeats_on = 0;
      for (int k = 0; k < 10; k++)
        env.links[lane].add_word(now + 64'(k), single_word(lane, real_time(now + 64'(k)) + 64'(lane),
                                                          32 + k, 800 + 10 * k + lane % 4));
    end
    env.wait_cycles(2);
    sb.start_run();
    run = env.last_run();
    if (bcp_cycle() != run.start_cycle) bcp_fail("RUN = 1 was not followed at its own edge");
    @(env.bus.cb);
    offered = env.bus.cb.tvalid;
    for (int k = 0; k < 4; k++) begin
      int lane;
      lane = 4 * group + k;
      first_words[k] = {env.bus.cb.tuser[8*lane+:8], env.bus.cb.tdata[64*lane+:64]};
      if (!offered[lane] || first_words[k][71:70] != BCP_KIND_SINGLE)
        bcp_error(name, $sformatf("lane %0d offered no single in the first cycle of the run", lane));
    end
    env.wait_cycles(30);
    for (int lane = 4 * group; lane < 4 * group + 4; lane++) env.links[lane].heartbeats_on = 1;
  endtask

  // each first-cycle word is a run transfer, once, and the model stores it
  function void check_first_words(const ref logic [71:0] first_words[4]);
    for (int k = 0; k < 4; k++) begin
      int lane;
      int found;
      lane = 4 * group + k;
      found = 0;
      foreach (sb.model.xfers[i])
        if (sb.model.xfers[i].lane == lane && sb.model.xfers[i].word === first_words[k]) begin
          found++;
          if (sb.model.fate[i] != BCP_FATE_STORED)
            bcp_error(name, $sformatf("lane %0d: the first word of the run is %s in the model", lane,
                                      sb.model.fate[i].name()));
        end
      if (found != 1)
        bcp_error(name, $sformatf("lane %0d: the word offered in the first cycle of the run was taken %0d times in the run",
                                  lane, found));
    end
  endfunction

  task body();
    longint unsigned now;
    logic [71:0] first_words[4];
    group = $urandom_range(5, 0);
    histogram_on();

    // a run reset with the links busy
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.build_span(now + 1, now + 4_000);
    env.load_links();
    env.enable_links();
    env.wait_cycle(now + 3_000);
    sb.stop_service();
    reset_with_words();

    // idle words are discarded uncounted
    env.wait_cycles(40);
    for (int i = 0; i < BCP_COUNTERS; i++) env.read_expect(bcp_counter_addr(i), 32'd0);
    env.read_expect(BCP_REG_STATUS, 32'd0);
    expect_links_whole(group_lanes(group));

    // the next run, with a word on every link of the group in its first cycle
    env.wait_links_idle(2_000);
    sb.load_settings();
    sb.mark_links();
    start_with_words(first_words);
    now = bcp_cycle();
    random_traffic(6_000);
    env.wait_links_idle(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("after reset");
    void'(sb.account_links(1));
    check_first_words(first_words);
    expect_links_whole('1);
    hist.enabled = 0;
  endtask
endclass

// DR-30: link 0 is enabled and dead from the start of the run, so the run
// clock must be seeded from another link. The others send heartbeats alone
// until link 0 has timed out at 3 us, then traffic. In the second run link 0
// sends a link error word before any other link sends, which must not seed.
class bcp_test_seed_dead_link0 extends bcp_group_test;
  function new(bcp_env env);
    super.new(env, "seed_dead_link0");
    cycle_budget = 50_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.link_timeout = 3;
  endfunction

  task dead_run(bit error_first, string label);
    longint unsigned now;
    int seed_lane;
    // every link quiet before RUN = 1, so that link 0 can send first
    env.links[0].heartbeats_on = 0;
    env.enable_links(24'h1);
    env.wait_cycles(4);
    sb.load_settings();
    sb.mark_links();
    sb.start_run();
    now = bcp_cycle();
    if (error_first) env.links[0].add_error_word(now);
    env.links[0].add_dead(now + 4, now + 7_000);
    for (int lane = 1; lane < BCP_LANES; lane++) env.links[lane].add_silence(now, now + 400);
    env.gen.build_span(now + 1, now + 7_000);
    env.load_links();
    env.wait_cycles(6);
    env.enable_links();
    env.wait_cycle(now + 7_000);
    env.wait_links_idle(2_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run(label);
    void'(sb.account_links());
    env.links[0].heartbeats_on = 1;

    seed_lane = sb.model.seed_xfer < 0 ? -1 : sb.model.xfers[sb.model.seed_xfer].lane;
    bcp_info(name, $sformatf("%s: seed from lane %0d, coarse time %0d", label, seed_lane,
                             sb.model.seed_coarse));
    if (seed_lane <= 0) bcp_error(name, $sformatf("%s: the model seeds from lane %0d", label, seed_lane));
    if (sb.observed.size() == 0 || sb.observed[0] !== bcp_mark_word(sb.model.seed_coarse))
      bcp_error(name, $sformatf("%s: first list word %s, expected the mark of the seed at %0d", label,
                                sb.observed.size() == 0 ? "none" : bcp_word_text(sb.observed[0]),
                                sb.model.seed_coarse));
    if (sb.model.timeout_status != 24'h1)
      bcp_error(name, $sformatf("%s: timeouts predicted on %h, expected lane 0 alone", label,
                                sb.model.timeout_status));
    if (error_first && sb.model.link_error_status != 24'h1)
      bcp_error(name, $sformatf("%s: link errors predicted on %h", label, sb.model.link_error_status));
    expect_counter(BCP_CNT_DROPPED, 0);
    if (sb.counter_value[BCP_CNT_ACCEPTED] < 500)
      bcp_error(name, $sformatf("%s: only %0d singles accepted", label, sb.counter_value[BCP_CNT_ACCEPTED]));
  endtask

  task body();
    histogram_on();
    dead_run(0, "link 0 dead");
    dead_run(1, "link 0 dead after an error word");
    expect_links_whole('1);
    hist.enabled = 0;
  endtask
endclass

// DR-31: one module's clock trails the others by 10 us, within the range
// check. Its lane holds the merge, the other links fill and lose singles at
// their buffers, and the model predicts from what each link delivered.
class bcp_test_module_lagging_10us extends bcp_group_test;
  localparam longint LAG = 64'sd640 * 1024;

  function new(bcp_env env);
    super.new(env, "module_lagging_10us");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 16.0e6;
    env.allow_lost_singles = 1;
  endfunction

  task body();
    longint unsigned now;
    int lagging;
    int unsigned lost;
    int unsigned lost_healthy;
    logic [31:0] value;
    bit raised;

    lagging = $urandom_range(23, 0);
    group = lagging / 4;
    env.links[lagging].add_clock_jump(0, -LAG);
    histogram_on();
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h3E);
    sb.load_settings();
    sb.mark_links();
    sb.start_run();
    now = bcp_cycle();
    start_traffic(10_000);
    env.wait_cycle(now + 10_000);
    env.wait_links_idle(4_000);
    env.wait_cycles(64);

    // the ingress sources before the drain, which sets DONE
    sb.read(BCP_REG_IRQ_STATUS, value);
    env.wait_cycles(2);
    raised = value[4:3] != 0 && env.sys.cb.irq === 1'b1;
    bcp_info(name, $sformatf("IRQ_STATUS %h, irq %0d before the drain", value, env.sys.cb.irq));
    sb.finish_run();
    sb.check_run($sformatf("module %0d 10 us behind", lagging));
    lost = sb.account_links();

    lost_healthy = lost - env.links[lagging].lost_singles;
    bcp_info(name, $sformatf("module %0d lagging: %0d singles lost at the link buffers of the others, SORTER_OVERFLOWS %0d, DROPPED %0d",
                             lagging, lost_healthy, sb.counter_value[BCP_CNT_SORTER_OVERFLOWS],
                             sb.counter_value[BCP_CNT_DROPPED]));
    if (env.links[lagging].lost_singles != 0)
      bcp_error(name, {"the lagging module lost singles: ", env.links[lagging].summary()});
    if (lost_healthy == 0) bcp_error(name, "no single was lost at the other links' buffers");
    if (sb.counter_value[BCP_CNT_SORTER_OVERFLOWS] == 0)
      bcp_error(name, "SORTER_OVERFLOWS stayed at zero on the healthy lanes");
    if (!raised) bcp_error(name, "neither the LINK nor the DROP status bit and interrupt was raised");
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    hist.enabled = 0;
  endtask
endclass

// DR-23 and DR-28: lanes of one leaf hold ten due singles while their partner
// lane is silent for 10 us. The merge registers on their path fill, so a due
// entry stays in its sorter with its leaf register occupied, and the
// heartbeats that go on arriving must stop at 131,071 LSB above it and wait
// on the link.
class bcp_test_merge_stall_due_entry extends bcp_group_test;
  function new(bcp_env env);
    super.new(env, "merge_stall_due_entry");
    cycle_budget = 60_000;
  endfunction

  function bcp_case stall_case(int left, int partner);
    bcp_case stall;
    longint unsigned start;
    int held[10];
    stall = new($sformatf("merge_stall_due_entry lanes %0d and %0d, partner %0d", left, left + 1,
                          partner));
    stall.settings["MODULE_EN"] = $sformatf("%06h", 24'(3) << left | 24'(1) << partner);
    start = 64'd5000;
    stall.add_heartbeat(0, left, 50'(start << 10));
    stall.add_heartbeat(0, left + 1, 50'(start << 10));
    stall.add_heartbeat(0, partner, 50'(start << 10));

    // seven singles on the lower lane and three on the upper, one tick apart
    foreach (held[k]) held[k] = (k % 3 == 1) ? left + 1 : left;
    foreach (held[k])
      stall.add_single(4 + k, held[k], 50'((start + 10 + k) << 10), 16 * k + 1, 500 + k);
    stall.add_heartbeat(16, left, 50'((start + 30) << 10));
    stall.add_heartbeat(16, left + 1, 50'((start + 30) << 10));
    for (int offset = 32; offset <= 640; offset += 16) begin
      stall.add_heartbeat(offset, left, 50'((start + offset - 2) << 10));
      stall.add_heartbeat(offset, left + 1, 50'((start + offset - 2) << 10));
    end

    // the partner wakes with a single 100 LSB after each held one
    foreach (held[k]) begin
      stall.add_single(650 + 2 * k, partner, 50'(((start + 10 + k) << 10) + 100), 16 * k + 2, 600 + k);
      stall.add_heartbeat(651 + 2 * k, partner, 50'(((start + 10 + k) << 10) + 101));
      if (held[k] < partner)
        stall.add_expected_event(bcp_pair_word(0, held[k] * 256 + 16 * k + 1,
                                               partner * 256 + 16 * k + 2, 100, 500 + k, 600 + k));
      else
        stall.add_expected_event(bcp_pair_word(0, partner * 256 + 16 * k + 2,
                                               held[k] * 256 + 16 * k + 1, -100, 600 + k, 500 + k));
    end
    stall.add_heartbeat(680, left, 50'((start + 678) << 10));
    stall.add_heartbeat(680, left + 1, 50'((start + 678) << 10));
    stall.add_heartbeat(680, partner, 50'((start + 678) << 10));
    stall.stop_offset = 700;
    return stall;
  endfunction

  task play_stall(int left, int partner);
    int unsigned depth[2];
    for (int k = 0; k < 2; k++) begin
      depth[k] = env.links[left + k].depth;
      env.links[left + k].depth = 64;
    end
    play_case(stall_case(left, partner));
    for (int k = 0; k < 2; k++) env.links[left + k].depth = depth[k];
    expect_counter(BCP_CNT_PROMPTS, 10);
    expect_counter(BCP_CNT_DROPPED, 0);
    expect_counter(BCP_CNT_SORTER_OVERFLOWS, 0);
    if (env.links[left].max_fill < 20 && env.links[left + 1].max_fill < 20)
      bcp_error(name, $sformatf("lanes %0d and %0d held at most %0d and %0d words on their links, so no heartbeat waited",
                                left, left + 1, env.links[left].max_fill,
                                env.links[left + 1].max_fill));
    bcp_info(name, $sformatf("lanes %0d and %0d held up to %0d and %0d words on their links", left,
                             left + 1, env.links[left].max_fill, env.links[left + 1].max_fill));
  endtask

  task body();
    histogram_on();
    play_stall(0, 12);
    env.links[0].max_fill = 0;
    env.links[1].max_fill = 0;
    play_stall(22, 10);
    hist.enabled = 0;
  endtask
endclass

// DR-33: in one group, one link offers a link error word on every cycle it
// can and another a range error, while the group's other two modules are
// disabled and the other groups run normal traffic. The two links are then
// picked in turn, each in every second cycle, and neither word may hold the
// link timer, so both lanes time out within the window after their last kept
// word and release the merge.
class bcp_test_faulty_link_timeout extends bcp_group_test;
  localparam int TIMEOUT = 3;

  function new(bcp_env env);
    super.new(env, "faulty_link_timeout");
    cycle_budget = 40_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.settings.link_timeout = TIMEOUT;
  endfunction

  // last transfer of the lane that was not a link error
  function longint unsigned last_word(int lane);
    longint unsigned last;
    last = 0;
    foreach (env.monitor.xfers[i])
      if (env.monitor.xfers[i].lane == lane && !env.monitor.xfers[i].word[71] &&
          env.monitor.xfers[i].cycle > last)
        last = env.monitor.xfers[i].cycle;
    return last;
  endfunction

  task body();
    longint unsigned now;
    longint unsigned last;
    logic [31:0] value;
    logic [31:0] early;
    logic [31:0] late;
    logic [BCP_LANES-1:0] faulty_lanes;
    int faulty;
    int jumping;
    int period;
    int closed_singles;

    group = $urandom_range(5, 0);
    faulty = 4 * group + $urandom_range(3, 0);
    jumping = 4 * group + (faulty + $urandom_range(3, 1)) % 4;
    faulty_lanes = 24'(1) << faulty | 24'(1) << jumping;
    period = env.links[jumping].heartbeat_period;
    sb.settings.module_en = ~group_lanes(group) | faulty_lanes;
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h08);
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();

    // Link errors back to back, then normal words on the closed lane. The
    // stream stops first, so that the buffer drains before the singles come.
    env.links[faulty].add_dead(now + 1_000, now + 3_000);
    env.links[faulty].add_error_stream(now + 1_000, now + 2_950);

    // a 2 ms clock jump, then a heartbeat every cycle
    env.links[jumping].add_clock_jump(now + 1_000, 64'sd131_072_000);
    env.links[jumping].add_silence(now + 1_000, now + 6_000);
    start_traffic(6_000);
    env.wait_cycle(now + 1_000);
    env.links[jumping].heartbeat_period = 1;

    env.wait_cycle(now + 1_040);
    last = last_word(faulty);
    if (last + 64 < now + 1_000 || last > now + 1_040)
      bcp_fail($sformatf("lane %0d sent its last word at cycle %0d", faulty, last - now));
    env.wait_cycle(last + (TIMEOUT - 1) * 64 - 8);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (value[faulty])
      bcp_error(name, $sformatf("lane %0d timed out within %0d us of its last kept word", faulty,
                                TIMEOUT - 1));
    env.wait_cycle(last + TIMEOUT * 64 + 12);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (!value[faulty])
      bcp_error(name, $sformatf("lane %0d not timed out %0d us after its last kept word", faulty,
                                TIMEOUT));
    sb.read(BCP_REG_IRQ_STATUS, value);
    if (!value[3]) bcp_error(name, $sformatf("IRQ_STATUS %h without LINK", value));
    env.wait_cycles(2);
    if (env.sys.cb.irq !== 1'b1) bcp_error(name, "irq low with LINK set and enabled");

    // the range errors follow at most 16 words that were still kept
    env.wait_cycle(now + 1_000 + 32 + TIMEOUT * 64 + 12);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (value[BCP_LANES-1:0] != faulty_lanes)
      bcp_error(name, $sformatf("TIMEOUT_STATUS %h with lanes %0d and %0d faulty", value, faulty,
                                jumping));

    // both lanes closed, so pairs flow while the faults last
    env.wait_cycle(now + 1_500);
    sb.read(BCP_REG_PROMPTS, early);
    env.wait_cycle(now + 2_900);
    sb.read(BCP_REG_PROMPTS, late);
    if (late <= early)
      bcp_error(name, $sformatf("PROMPTS stayed at %0d while lanes %0d and %0d were faulty", early,
                                faulty, jumping));

    env.wait_cycle(now + 5_000);
    env.links[jumping].heartbeat_period = period;
    env.wait_cycle(now + 6_064);
    sb.finish_run();
    sb.check_run("faulty links");
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);

    if (sb.model.timeout_status != faulty_lanes)
      bcp_error(name, $sformatf("timeouts predicted on %h, expected lanes %0d and %0d",
                                sb.model.timeout_status, faulty, jumping));
    closed_singles = 0;
    foreach (sb.model.xfers[i])
      if (sb.model.xfers[i].lane == faulty && sb.model.fate[i] == BCP_FATE_TIMED_OUT &&
          sb.model.xfers[i].word[71:70] == BCP_KIND_SINGLE)
        closed_singles++;
    if (closed_singles == 0)
      bcp_error(name, $sformatf("no single reached lane %0d after its timeout", faulty));
    expect_links_whole(~faulty_lanes);
  endtask
endclass

function automatic bcp_base_test bcp_create_group_test(string name, bcp_env env);
  case (name)
    "group_span_hold": begin
      bcp_test_group_span_hold test = new(env);
      return test;
    end
    "group_burst": begin
      bcp_test_group_burst test = new(env);
      return test;
    end
    "group_reset_words": begin
      bcp_test_group_reset_words test = new(env);
      return test;
    end
    "seed_dead_link0": begin
      bcp_test_seed_dead_link0 test = new(env);
      return test;
    end
    "module_lagging_10us": begin
      bcp_test_module_lagging_10us test = new(env);
      return test;
    end
    "merge_stall_due_entry": begin
      bcp_test_merge_stall_due_entry test = new(env);
      return test;
    end
    "faulty_link_timeout": begin
      bcp_test_faulty_link_timeout test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
