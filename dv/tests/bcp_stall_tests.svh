// Poisson coincidences at the histogram target rate, with the memory of
// stress48 (40-cycle reads, 30 % backpressure on every ready), scored in full
// by the model. The coincidence unit must never wait for the histogram path.
class bcp_test_hist_stall_8m extends bcp_release_test;
  longint unsigned traffic_cycles = 400_000;
  real             singles_rate = 44.5e6;
  int              failed_targets;

  function new(bcp_env env);
    super.new(env, "hist_stall_8m");
    cycle_budget = 1_200_000;
    void'($value$plusargs("STALL_CYCLES=%d", traffic_cycles));
    void'($value$plusargs("STALL_RATE=%f", singles_rate));
  endfunction

  function void configure();
    random_time_base();
    sb.settings.list_size = 32768;
    env.gen.keep_events = 0;
  endfunction

  function void target(string label, bit pass, string figures);
    $display("TARGET %s: %s: %s", label, figures, pass ? "PASS" : "FAIL");
    if (!pass) failed_targets++;
  endfunction

  function real seconds(longint unsigned cycles);
    return real'(cycles) * BCP_CLK_PERIOD * 1.0e-9;
  endfunction

  task body();
    longint unsigned first;
    longint unsigned last;
    longint unsigned stalls;
    longint unsigned hist_first;
    longint unsigned hist_last;
    int unsigned first_beat;
    int unsigned increments;
    int unsigned lost;
    real offered;
    real sustained;

    // the correlated mix of stress48 without its bursts
    for (int crystal = 0; crystal < 24 * 256; crystal++)
      sb.settings.calibration[crystal] = {10'($urandom_range(400, 0) - 200),
                                          16'($urandom_range(16'h4400, 16'h3C00))};
    sb.settings.e_lo = 1566;
    sb.settings.e_hi = 2544;
    hist.enabled = 1;
    hist.separate = 1;
    hist.plane_per_ring_pair();
    env.gen.singles_rate = singles_rate;
    env.gen.random_percent = 88;
    env.gen.scatter_percent = 15;
    env.gen.multiple_percent = 5;
    env.gen.compton_percent = 20;

    sb.load_settings();
    first_beat = env.dram.beats.size();
    stalls = bcp_monitor_pkg::coinc_stall_cycles;
    sb.start_run();
    first = bcp_cycle() + 1;
    last = first + traffic_cycles;
    start_traffic(traffic_cycles);
    env.wait_cycle(last);
    env.wait_cycles(64);
    sb.finish_run();
    stalls = bcp_monitor_pkg::coinc_stall_cycles - stalls;
    sb.check_run("8 M/s");

    lost = 0;
    foreach (env.links[i]) lost += env.links[i].lost_singles;
    increments = hist.binned_prompts + hist.binned_delays - hist.saturated;
    offered = real'(hist.binned_prompts + hist.binned_delays) / seconds(last - first);
    first = 0;
    last = 0;
    for (int i = first_beat; i < env.dram.beats.size(); i++)
      if (env.dram.beats[i].id == `BCP_ID_HIST) begin
        if (first == 0) first = env.dram.beats[i].cycle;
        last = env.dram.beats[i].cycle;
      end
    hist_first = first;
    hist_last = last;
    sustained = hist_last > hist_first ? real'(increments) / seconds(hist_last - hist_first) : 0.0;
    $display("STALL 8 M/s: %0d singles at %0.1f Mcps in %0d cycles, ACCEPTED %0d, PROMPTS %0d, DELAYS %0d, %0d increments, link buffer overflows %0d",
             env.gen.singles_made, singles_rate * 1.0e-6, traffic_cycles,
             sb.counter_value[BCP_CNT_ACCEPTED], sb.counter_value[BCP_CNT_PROMPTS],
             sb.counter_value[BCP_CNT_DELAYS], hist.binned_prompts + hist.binned_delays, lost);
    target("(b) histogram increments at the target rate", offered >= 8.0e6 && sustained >= 8.0e6,
           $sformatf("offered %0.2f M/s, sustained %0.2f M/s, target 8 M/s", offered * 1.0e-6,
                     sustained * 1.0e-6));
    target("(b) coincidence stall cycles at the target rate", stalls == 0 && lost == 0,
           $sformatf("%0d cycles with an event word held by the LOR and histogram path, target 0; link buffer overflows %0d",
                     stalls, lost));
    if (failed_targets != 0) bcp_error(name, $sformatf("%0d targets missed", failed_targets));
  endtask
endclass

// The mix of stress48 at 48 Mcps with four modules held at 4 Mcps for the
// whole run, as four overlapping bursts of stress48 would. Their randoms lift
// the increments above the histogrammer's capacity for words of their own, so
// the coincidence unit waits on the LOR unit, the merge falls behind the links
// and the bursting links fill. Every delivered single is scored by the model,
// and no single may be lost at the link buffers.
class bcp_test_hist_hold_bursts extends bcp_release_test;
  longint unsigned traffic_cycles = 24_000;
  real             singles_rate = 48.0e6;
  real             burst_module_rate = 4.0e6;

  function new(bcp_env env);
    super.new(env, "hist_hold_bursts");
    cycle_budget = 140_000;
  endfunction

  function void configure();
    random_time_base();
    sb.settings.list_size = 32768;
    env.gen.keep_events = 0;
    env.allow_lost_singles = 1;
  endfunction

  task body();
    longint unsigned first;
    longint unsigned stalls;
    int unsigned lost;
    int unsigned most_fill;
    int bursting[4];

    for (int crystal = 0; crystal < 24 * 256; crystal++)
      sb.settings.calibration[crystal] = {10'($urandom_range(400, 0) - 200),
                                          16'($urandom_range(16'h4400, 16'h3C00))};
    sb.settings.e_lo = 1566;
    sb.settings.e_hi = 2544;
    hist.enabled = 1;
    hist.separate = 1;
    hist.plane_per_ring_pair();
    env.gen.singles_rate = singles_rate;
    env.gen.random_percent = 88;
    env.gen.scatter_percent = 15;
    env.gen.multiple_percent = 5;
    env.gen.compton_percent = 20;

    // one module in each of four groups, spread around the ring
    bursting[0] = $urandom_range(5, 0);
    for (int i = 1; i < 4; i++) bursting[i] = bursting[0] + 6 * i;

    sb.load_settings();
    stalls = bcp_monitor_pkg::coinc_stall_cycles;
    sb.start_run();
    first = bcp_cycle() + 1;
    foreach (bursting[i])
      env.gen.add_burst(bursting[i], first, first + traffic_cycles,
                        burst_module_rate - singles_rate / 24.0);
    start_traffic(traffic_cycles);
    env.wait_cycle(first + traffic_cycles);
    env.wait_links_idle(50_000);
    env.wait_cycles(64);
    sb.finish_run();
    stalls = bcp_monitor_pkg::coinc_stall_cycles - stalls;
    sb.check_run("bursts over the histogram capacity");

    lost = 0;
    most_fill = 0;
    foreach (env.links[i]) begin
      lost += env.links[i].lost_singles;
      if (env.links[i].max_fill > most_fill) most_fill = env.links[i].max_fill;
    end
    $display("HOLD modules %0d, %0d, %0d and %0d at %0.1f Mcps: %0d singles, PROMPTS %0d, DELAYS %0d, %0d cycles with an event word held, largest link buffer fill %0d of %0d, %0d singles lost at the link buffers",
             bursting[0], bursting[1], bursting[2], bursting[3], burst_module_rate * 1.0e-6,
             env.gen.singles_made,
             sb.counter_value[BCP_CNT_PROMPTS], sb.counter_value[BCP_CNT_DELAYS], stalls, most_fill,
             env.links[0].depth, lost);
    if (lost != 0 || sb.counter_value[BCP_CNT_DROPPED] != 0)
      bcp_error(name, $sformatf("%0d singles lost at the link buffers, DROPPED %0d", lost,
                                sb.counter_value[BCP_CNT_DROPPED]));
  endtask
endclass

// LIST_TAIL and LIST_SIZE written in IDLE, after reset and after a run, never
// raise LIST_LEVEL and leave LIST_HEAD where the last run left it.
class bcp_test_ring_idle_writes extends bcp_release_test;
  localparam logic [31:0] LIST_LEVEL = 32'h2;

  function new(bcp_env env);
    super.new(env, "ring_idle_writes");
    cycle_budget = 120_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
    sb.settings.list_size = 32768;
  endfunction

  task expect_quiet(logic [31:0] head, string label);
    logic [31:0] value;
    bit slverr;
    env.wait_cycles(4);
    env.read_reg(BCP_REG_IRQ_STATUS, value, slverr);
    if (slverr || (value & LIST_LEVEL) != 0)
      bcp_error(name, $sformatf("%s: IRQ_STATUS %h, LIST_LEVEL raised in IDLE", label, value));
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, $sformatf("%s: irq %b in IDLE", label, env.sys.cb.irq));
    env.read_reg(BCP_REG_LIST_HEAD, value, slverr);
    if (slverr || value != head)
      bcp_error(name, $sformatf("%s: LIST_HEAD %h, expected %h", label, value, head));
  endtask

  task idle_writes(logic [31:0] head, logic [31:0] ring_size, string label);
    logic [31:0] low_size;
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, LIST_LEVEL);
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 8);

    // tail ahead of the head, which the old fill read as a full ring
    env.write_expect(BCP_REG_LIST_TAIL, (head + 32'h80) % ring_size);
    expect_quiet(head, {label, ": LIST_TAIL ahead"});
    env.write_expect(BCP_REG_LIST_TAIL, (head + ring_size - 8) % ring_size);
    expect_quiet(head, {label, ": LIST_TAIL just behind"});

    // a ring smaller than the head's offset
    env.write_expect(BCP_REG_LIST_TAIL, 0);
    low_size = 32'h100;
    env.write_expect(BCP_REG_LIST_SIZE, low_size);
    expect_quiet(head, $sformatf("%s: LIST_SIZE %h", label, low_size));
    env.write_expect(BCP_REG_LIST_TAIL, 32'hF8);
    expect_quiet(head, {label, ": LIST_TAIL in the small ring"});
    env.write_expect(BCP_REG_LIST_SIZE, ring_size);
    expect_quiet(head, {label, ": LIST_SIZE restored"});

    env.write_expect(BCP_REG_IRQ_EN, 0);
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 0);
    sb.tail = 32'hF8;
  endtask

  task body();
    logic [31:0] head;
    logic [31:0] value;
    bit slverr;

    idle_writes(0, 4096, "after reset");

    // a run from the tail left by the IDLE writes, which starts LIST_HEAD there
    sb.load_settings();
    sb.start_run();
    env.read_reg(BCP_REG_LIST_HEAD, value, slverr);
    if (value == 0) bcp_error(name, "LIST_HEAD kept its reset value in a run from LIST_TAIL F8");
    random_traffic(12_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("first run");
    env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    if (head < 32'h200)
      bcp_error(name, $sformatf("LIST_HEAD %h after the run, which should have written more than 264 bytes", head));
    idle_writes(head, sb.settings.list_size, "after a run");

    // the next run starts the head at the new tail in the ring as it is now
    sb.settings.list_size = 1024;
    sb.load_settings();
    sb.start_run();
    random_traffic(8_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("second run");
    env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    idle_writes(head, sb.settings.list_size, "after the second run");
  endtask
endclass

// Gate edges swept across the edge at which RUN = 1 takes effect and the one
// at which RUN = 0 does, one edge a run. A change between edges c and c + 1
// is sampled at c + 1 and gives a word exactly when S < c + 1 <= E.
class bcp_test_gate_run_edges extends bcp_release_test;
  localparam int SPAN = 6;
  localparam longint unsigned RUN_COARSE_STEP = 64'd1 << 20;

  int unsigned runs;
  bit          level[4];
  logic [31:0] tail;
  bit          seen_start[int];
  bit          seen_stop[int];

  function new(bcp_env env);
    super.new(env, "gate_run_edges");
    cycle_budget = 40_000;
  endfunction

  function void configure();
    env.dram.ready_stall_percent = 0;
    foreach (env.links[i]) env.links[i].heartbeats_on = 0;
  endfunction

  // two heartbeats a lane seed the run and give the stream a bound
  function void seed_links(longint unsigned origin);
    longint unsigned first_coarse;
    first_coarse = 64'd5_000 + runs * RUN_COARSE_STEP;
    for (int lane = 0; lane < 2; lane++) begin
      env.links[lane].add_word(origin + 4, bcp_heartbeat_word(50'(first_coarse << 10)));
      env.links[lane].add_word(origin + 44, bcp_heartbeat_word(50'((first_coarse + 40) << 10)));
    end
  endfunction

  // The input changes 2 ns after an edge near the one at which the write
  // completes. The level is driven here rather than through the gate driver,
  // so that the change lands on a chosen edge while the write is in flight.
  task edge_and_write(int index, int offset, logic [31:0] run_value, output longint unsigned written,
                      output longint unsigned sampled);
    @(env.sys.cb);
    level[index] = !level[index];
    fork
      begin
        env.wait_cycles(8);
        env.write_expect(BCP_REG_RUN, run_value);
        written = env.apb.last_cycle;
      end
      begin
        env.wait_cycles(longint'(8 + 3 + offset));
        #2;
        env.gate.vif.gate_in[index] = level[index];
        sampled = bcp_cycle() + 1;
      end
    join
  endtask

  task one_run(int index, bit at_start, int offset);
    longint unsigned start;
    longint unsigned stop;
    longint unsigned sampled;
    logic [31:0] head;
    int unsigned count;
    int unsigned words;
    bit expected;

    if (at_start) begin
      edge_and_write(index, offset, 1, start, sampled);
      seed_links(start);
      env.wait_cycle(start + 60);
      env.stop_run();
      stop = env.apb.last_cycle;
    end else begin
      env.start_run();
      start = env.apb.last_cycle;
      seed_links(start);
      env.wait_cycle(start + 50);
      edge_and_write(index, offset, 0, stop, sampled);
    end
    env.wait_done(4_000, 8);

    sb.read(BCP_REG_LIST_HEAD, head);
    count = ((head - tail + sb.settings.list_size) % sb.settings.list_size) / 8;
    words = 0;
    for (int unsigned i = 0; i < count; i++) begin
      logic [63:0] word;
      word = env.dram.peek(sb.settings.list_base + (tail + 8 * i) % sb.settings.list_size);
      if (word[63:61] != 3'b101) continue;
      if (int'(word[41:40]) != index || word[42] != level[index])
        bcp_error(name, $sformatf("run %0d: %s from no edge of this run", runs, bcp_word_text(word)));
      else words++;
    end
    tail = head;
    sb.write(BCP_REG_LIST_TAIL, tail);

    expected = sampled > start && sampled <= stop;
    if (at_start) seen_start[int'(sampled - start)] = 1;
    else seen_stop[int'(sampled) - int'(stop)] = 1;
    if (words != 32'(expected))
      bcp_error(name, $sformatf("run %0d: edge sampled %0d after RUN = 1 and %0d after RUN = 0 gave %0d gate words, expected %0d",
                                runs, longint'(sampled - start), longint'(sampled) - longint'(stop),
                                words, expected));
    runs++;
  endtask

  task body();
    sb.write(BCP_REG_MODULE_EN, 32'h3);
    sb.write(BCP_REG_LIST_BASE, sb.settings.list_base);
    sb.write(BCP_REG_LIST_SIZE, sb.settings.list_size);
    env.dram.clear_regions();
    env.dram.add_region("list", sb.settings.list_base, sb.settings.list_size);
    env.enable_links(24'h3);
    tail = 0;

    for (int offset = -SPAN; offset <= SPAN; offset++) one_run(runs % 4, 1, offset);
    for (int offset = -SPAN; offset <= SPAN; offset++) one_run(runs % 4, 0, offset);

    // both boundaries and their neighbours must have been hit
    foreach (seen_start[i]) bcp_info(name, $sformatf("sampled %0d after RUN = 1", i), 2);
    if (!seen_start.exists(0) || !seen_start.exists(1))
      bcp_error(name, "the sweep missed the edge at which RUN = 1 takes effect");
    if (!seen_stop.exists(0) || !seen_stop.exists(1))
      bcp_error(name, "the sweep missed the edge at which RUN = 0 takes effect");
  endtask
endclass

function automatic bcp_base_test bcp_create_stall_test(string name, bcp_env env);
  case (name)
    "hist_stall_8m": begin
      bcp_test_hist_stall_8m test = new(env);
      return test;
    end
    "hist_hold_bursts": begin
      bcp_test_hist_hold_bursts test = new(env);
      return test;
    end
    "ring_idle_writes": begin
      bcp_test_ring_idle_writes test = new(env);
      return test;
    end
    "gate_run_edges": begin
      bcp_test_gate_run_edges test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
