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

function automatic bcp_base_test bcp_create_stall_test(string name, bcp_env env);
  case (name)
    "hist_stall_8m": begin
      bcp_test_hist_stall_8m test = new(env);
      return test;
    end
    "ring_idle_writes": begin
      bcp_test_ring_idle_writes test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
