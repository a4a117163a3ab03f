// List write requests at the master port: the cycle in which each AW was
// first seen, its address and length, and the cycles of the B responses
class bcp_list_aw_watch;
  virtual bcp_axi_if vif;
  longint unsigned first_cycle[$];
  logic [31:0]     addr[$];
  logic [7:0]      len[$];
  longint unsigned b_cycle[$];

  protected bit waiting;

  function new(virtual bcp_axi_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    first_cycle.delete();
    addr.delete();
    len.delete();
    b_cycle.delete();
  endfunction

  // the first request to an address from a cycle on, or -1
  function int find(logic [31:0] address, longint unsigned from);
    foreach (addr[i]) if (addr[i] == address && first_cycle[i] >= from) return i;
    return -1;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        waiting = 0;
        continue;
      end
      if (vif.cb.awvalid && vif.cb.awid == `BCP_ID_LIST) begin
        if (!waiting) begin
          first_cycle.push_back(bcp_cycle());
          addr.push_back(vif.cb.awaddr);
          len.push_back(vif.cb.awlen);
        end
        waiting = !vif.awready;
      end
      if (vif.bvalid && vif.cb.bready && vif.bid == `BCP_ID_LIST) b_cycle.push_back(bcp_cycle());
    end
  endtask
endclass

// Reserved bits of RUN set in every write of a scored run: RUN = 0 in IDLE,
// the start, RUN = 1 while running, the drain, and both values while
// draining. The other bit-field registers read their reserved bits as zero.
class bcp_test_run_reserved_bits extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "run_reserved_bits");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.allow_list_loss = 1;
  endfunction

  function logic [31:0] reserved_ones();
    return {31'($urandom) | 31'h4000_0000, 1'b0};
  endfunction

  task expect_state(logic [1:0] state, string label);
    logic [31:0] value;
    bit slverr;
    env.read_reg(BCP_REG_RUN, value, slverr);
    if (slverr || value !== {31'd0, state == `BCP_STATE_RUNNING})
      bcp_error(name, $sformatf("%s: RUN reads %h%s", label, value, slverr ? " with PSLVERR" : ""));
    env.read_reg(BCP_REG_STATUS, value, slverr);
    if (slverr || value[1:0] != state)
      bcp_error(name, $sformatf("%s: STATUS %h, expected state %0d", label, value, state));
  endtask

  task body();
    logic [31:0] word;
    logic [31:0] status;
    bit slverr;

    // IDLE
    env.write_expect(BCP_REG_RUN, 32'hFFFF_FFFE);
    env.write_expect(BCP_REG_RUN, reserved_ones());
    expect_state(`BCP_STATE_IDLE, "RUN = 0 in IDLE");
    env.write_expect(BCP_REG_CONFIG, 32'hFFFF_FFFF);
    env.read_expect(BCP_REG_CONFIG, 32'h7);
    env.write_expect(BCP_REG_IRQ_EN, 32'hFFFF_FFFF);
    env.read_expect(BCP_REG_IRQ_EN, 32'h3F);
    env.write_expect(BCP_REG_IRQ_EN, 32'h0);
    env.write_expect(BCP_REG_MODULE_EN, 32'hFFFF_FFFF);
    env.read_expect(BCP_REG_MODULE_EN, 32'h00FF_FFFF);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.read_expect(BCP_REG_IRQ_STATUS, 32'h0);

    // start and RUN = 1 again while running
    sb.settings.list_size = 256;
    sb.load_settings();
    word = reserved_ones() | 32'h1;
    sb.start_run(word);
    expect_state(`BCP_STATE_RUNNING, $sformatf("RUN = %h in IDLE", word));
    env.write_expect(BCP_REG_RUN, 32'hFFFF_FFFF);
    env.write_expect(BCP_REG_RUN, 32'h8000_0001);
    expect_state(`BCP_STATE_RUNNING, "RUN = 1 while running");

    // The ring is left unread for the end of the traffic, so the drain waits
    // on software and the writes below meet it.
    start_traffic(5_000);
    env.wait_cycles(3_500);
    sb.paused = 1;
    env.wait_cycles(1_564);
    word = reserved_ones();
    env.stop_run(word);
    expect_state(`BCP_STATE_DRAINING, $sformatf("RUN = %h while running", word));
    env.write_expect(BCP_REG_RUN, reserved_ones());
    env.write_expect(BCP_REG_RUN, 32'hFFFF_FFFF, 1);
    env.write_expect(BCP_REG_RUN, reserved_ones() | 32'h1, 1);
    expect_state(`BCP_STATE_DRAINING, "RUN written while draining");

    sb.paused = 0;
    env.wait_done(100_000);
    sb.finish_drained();
    sb.check_run("reserved bits");
    env.read_reg(BCP_REG_STATUS, status, slverr);
    if (status[2:0] != 3'b100) bcp_error(name, $sformatf("STATUS %h after the drain", status));
    env.read_expect(BCP_REG_RUN, 32'h0);
    sb.settings.list_size = 4096;
    sb.allow_list_loss = 0;
  endtask
endclass

// Lane 0 sends a single every SPACING cycles while one counter is read back to
// back, first SINGLES_IN and then DROPPED with every single late. Each read
// is split into the singles it counts and those it does not, by the cycle of
// their transfer. A read never counts a single taken in its own setup or
// access cycle, and one threshold in cycles must split every read, whatever
// the phase of the read against the transfer.
class bcp_test_counter_read_sweep extends bcp_release_test;
  localparam int SINGLES = 60;
  localparam longint unsigned SPACING = 37;

  function new(bcp_env env);
    super.new(env, "counter_read_sweep");
    cycle_budget = 40_000;
  endfunction

  function void configure();
    random_time_base();
  endfunction

  task sweep(logic [11:0] counter, bit late, string label);
    longint unsigned origin;
    longint unsigned read_cycle[$];
    logic [31:0] read_value[$];
    longint unsigned taken[$];
    bcp_run_record run;
    longint first_seen;
    longint last_unseen;
    bit any_seen;
    bit any_unseen;

    quiet_links();
    env.enable_links('0);
    env.wait_cycles(40);
    sb.settings.module_en = 24'h1;
    sb.settings.link_timeout = 0;
    sb.load_settings();
    sb.paused = 1;
    sb.start_run();
    origin = bcp_cycle() + 20;

    // a heartbeat ahead of every single makes each one late
    if (late)
      env.links[0].add_word(origin - 10, bcp_heartbeat_word(
                            50'((env.time_base + origin + SPACING * SINGLES + 100) * BCP_FINE_PER_TICK)));
    for (int k = 0; k < SINGLES; k++) begin
      bcp_single_t single;
      longint unsigned cycle;
      cycle = origin + SPACING * k;
      single.time50 = 50'((env.time_base + cycle) * BCP_FINE_PER_TICK + 512);
      single.module_id = 5'd0;
      single.crystal = 8'(k);
      single.energy = 12'd2000;
      env.links[0].add_word(cycle, bcp_single_word(single));
    end
    env.enable_links(24'h1);

    sleep_until(origin - 8);
    while (bcp_cycle() < origin + SPACING * SINGLES + 40) begin
      logic [31:0] value;
      bit slverr;
      env.read_reg(counter, value, slverr);
      if (slverr) bcp_error(name, $sformatf("%s: read with PSLVERR", label));
      read_cycle.push_back(env.apb.last_cycle);
      read_value.push_back(value);
    end
    env.wait_links_idle(10_000);
    sb.paused = 0;
    sb.finish_run();
    sb.check_run(label);

    run = env.last_run();
    foreach (run.xfers[i])
      if (run.xfers[i].lane == 0 && run.xfers[i].word[71:70] == BCP_KIND_SINGLE)
        taken.push_back(run.xfers[i].cycle);
    if (taken.size() != SINGLES) begin
      bcp_error(name, $sformatf("%s: %0d singles taken, %0d sent", label, taken.size(), SINGLES));
      return;
    end

    any_seen = 0;
    any_unseen = 0;
    first_seen = 0;
    last_unseen = 0;
    foreach (read_value[r]) begin
      if (r != 0 && read_value[r] < read_value[r-1])
        bcp_error(name, $sformatf("%s: read %0d after %0d", label, read_value[r], read_value[r-1]));
      if (read_value[r] > SINGLES) begin
        bcp_error(name, $sformatf("%s: read %0d of %0d singles", label, read_value[r], SINGLES));
        continue;
      end
      foreach (taken[i]) begin
        longint distance;
        distance = longint'(read_cycle[r]) - longint'(taken[i]);
        if (i < read_value[r]) begin
          if (!any_seen || distance < first_seen) first_seen = distance;
          any_seen = 1;
        end else begin
          if (!any_unseen || distance > last_unseen) last_unseen = distance;
          any_unseen = 1;
        end
      end
    end
    if (!any_seen || !any_unseen) begin
      bcp_error(name, $sformatf("%s: the reads never saw the count change", label));
      return;
    end
    if (first_seen < 2)
      bcp_error(name, $sformatf("%s: a read ending %0d cycles after a single was taken counts it, so the event fell in its setup or access cycle",
                                label, first_seen));
    if (first_seen <= last_unseen)
      bcp_error(name, $sformatf("%s: a single taken %0d cycles before a read was counted, another taken %0d cycles before one was not",
                                label, first_seen, last_unseen));
    bcp_info(name, $sformatf("%s: %0d reads, every single counted by reads ending %0d or more cycles after its transfer, none by reads ending %0d or fewer",
                             label, read_value.size(), first_seen, last_unseen));
  endtask

  task body();
    sweep(BCP_REG_SINGLES_IN, 0, "SINGLES_IN");
    sweep(BCP_REG_DROPPED, 1, "DROPPED");
  endtask
endclass

// A LIST_TAIL write swept over the cycles around the one in which the writer
// checks room for a held burst. A train of pairs gives exactly 48 list words,
// three full bursts, into a ring of 256 bytes that software leaves unread
// until the sweep write: the first burst goes out, and the second would make
// the issue pointer reach LIST_TAIL, so it is held. The write moves LIST_TAIL
// past the first burst. The check in the write's own cycle uses the old value,
// so the held burst's AW is never seen before the cycle after the write.
class bcp_test_list_tail_room extends bcp_release_test;
  localparam int PAIRS = 47;
  localparam longint unsigned SPACING = 7;
  localparam longint unsigned EARLY = 40;
  localparam longint unsigned LATE = 12;

  bcp_list_aw_watch watch;

  function new(bcp_env env);
    super.new(env, "list_tail_room");
    cycle_budget = 150_000;
    watch = new(env.dram.vif);
  endfunction

  // memory without stalls, so that every run has the same timing
  function void configure();
    env.dram.ready_stall_percent = 0;
    env.dram.response_delay_percent = 0;
    env.dram.response_gap_max = 0;
  endfunction

  // Pairs of modules 0 and 12, SPACING cycles apart, so that no delayed
  // window (D is 9.14 spacings) holds a single.
  function bcp_case train();
    bcp_case pairs;
    longint unsigned start;
    longint unsigned end_offset;
    pairs = new("pairs");
    pairs.settings["MODULE_EN"] = "1001";
    pairs.settings["POLICY"] = "0";
    pairs.settings["COINC_WIN"] = "262";
    pairs.settings["DELAY_OFS"] = "64";
    pairs.settings["MIN_MOD_SEP"] = "6";
    pairs.settings["E_LO"] = "0";
    pairs.settings["E_HI"] = "4095";
    start = 64'd5000 << 10;
    for (int k = 0; k < PAIRS; k++) begin
      longint unsigned stamp;
      stamp = start + longint'(k) * SPACING * 1024;
      pairs.add_single(2 + SPACING * k, 0, 50'(stamp), k % 256, 1000 + k);
      pairs.add_single(2 + SPACING * k, 12, 50'(stamp + 100), (7 * k + 3) % 256, 1500 + k);
    end
    end_offset = 2 + SPACING * PAIRS + 100;
    for (int beat = 0; beat < 4; beat++) begin
      pairs.add_heartbeat(end_offset + 16 * beat, 0, 50'(start + ((end_offset + 16 * beat) << 10)));
      pairs.add_heartbeat(end_offset + 16 * beat, 12, 50'(start + ((end_offset + 16 * beat) << 10)));
    end
    pairs.stop_offset = end_offset + 80;
    return pairs;
  endfunction

  // One run of the train. With a write offset the ring is left unread until
  // software services it at that offset, and the edge of its LIST_TAIL write
  // is returned, counted from the origin of the train.
  task run_train(bcp_case stimulus, longint unsigned write_at, output longint unsigned origin,
                 output longint unsigned write_edge, output logic [31:0] start_tail,
                 input string label);
    logic [49:0] first;
    logic [31:0] tail_old;
    write_edge = 0;
    quiet_links();
    env.enable_links('0);
    env.wait_cycles(40);
    sb.settings.take(stimulus.settings);
    sb.settings.calibration = stimulus.calibration;
    sb.load_settings();
    start_tail = sb.tail;
    watch.clear();
    sb.paused = write_at != 0;
    sb.start_run();
    origin = bcp_cycle() + 4;
    first = stimulus.first_time();
    env.set_time_base(longint'(first[49:10]) - longint'(origin) - 2);
    foreach (stimulus.stimulus[i])
      env.links[stimulus.stimulus[i].lane].add_word(origin + 1 + stimulus.stimulus[i].cycle,
                                                    stimulus.stimulus[i].word);
    env.wait_cycle(origin);
    env.enable_links(sb.settings.module_en);
    if (write_at != 0) begin
      sleep_until(origin + write_at);
      tail_old = sb.tail;
      sb.service_once();
      write_edge = env.apb.last_cycle - origin;
      if (sb.tail != (tail_old + 128) % sb.settings.list_size)
        bcp_error(name, $sformatf("%s: LIST_TAIL moved from %0h to %0h, not past the first burst", label,
                                  tail_old, sb.tail));
      sb.paused = 0;
    end
    env.wait_cycle(origin + 1 + stimulus.stop_offset);
    env.wait_links_idle(50_000);
    env.wait_cycles(8);
    sb.finish_run();
    sb.check_run(label);
  endtask

  task body();
    bcp_case stimulus;
    longint unsigned origin;
    longint unsigned write_edge;
    longint unsigned second_aw;
    longint unsigned first_b;
    longint unsigned low;
    longint unsigned high;
    int held;
    int index;
    logic [31:0] start_tail;
    longint unsigned release_delay;

    fork
      watch.run();
    join_none
    stimulus = train();

    // the timing of the bursts with room to spare
    sb.settings.list_size = 4096;
    run_train(stimulus, 0, origin, write_edge, start_tail, "free ring");
    if (sb.model.tokens.size() != 48) bcp_fail($sformatf("the train gives %0d list words, not 48", sb.model.tokens.size()));
    if (watch.first_cycle.size() != 3 || watch.b_cycle.size() != 3)
      bcp_fail($sformatf("%0d list bursts and %0d B responses for 48 words", watch.first_cycle.size(),
                         watch.b_cycle.size()));
    second_aw = watch.first_cycle[1] - origin;
    first_b = watch.b_cycle[0] - origin;
    bcp_info(name, $sformatf("free ring: the second burst is requested %0d cycles after the origin, the first one's B came at %0d",
                             second_aw, first_b));

    low = second_aw > EARLY + 6 ? second_aw - EARLY : 6;
    if (low < first_b + 2) low = first_b + 2;
    high = second_aw + LATE;
    sb.settings.list_size = 256;
    held = 0;
    for (longint unsigned edge_target = low; edge_target <= high; edge_target++) begin
      logic [31:0] expected_addr;
      longint unsigned requested;
      string label;
      label = $sformatf("write at %0d", edge_target);
      run_train(stimulus, edge_target - 6, origin, write_edge, start_tail, label);
      expected_addr = sb.settings.list_base + (start_tail + 128) % sb.settings.list_size;
      index = watch.find(expected_addr, origin);
      if (index < 0) begin
        bcp_error(name, $sformatf("%s: no burst to %h", label, expected_addr));
        continue;
      end
      if (watch.len[index] != 8'd15)
        bcp_error(name, $sformatf("%s: the held burst has AWLEN %0d", label, watch.len[index]));
      requested = watch.first_cycle[index] - origin;
      if (requested <= write_edge)
        bcp_error(name, $sformatf("%s: the held burst was requested %0d cycles after the origin, with the LIST_TAIL write at %0d",
                                  label, requested, write_edge));
      if (requested < second_aw)
        bcp_error(name, $sformatf("%s: the second burst was requested at %0d, before it could be full at %0d",
                                  label, requested, second_aw));

      // a held burst leaves a fixed number of cycles after the write
      if (requested > second_aw) begin
        if (held != 0 && requested - write_edge != release_delay)
          bcp_error(name, $sformatf("%s: the held burst was requested %0d cycles after the write, %0d in an earlier run",
                                    label, requested - write_edge, release_delay));
        release_delay = requested - write_edge;
        held++;
      end
      bcp_info(name, $sformatf("%s: LIST_TAIL written at %0d, held burst requested at %0d", label,
                               write_edge, requested));
    end
    if (held == 0) bcp_error(name, "no run held the second burst for room");
    bcp_info(name, $sformatf("%0d runs, %0d with the second burst held", high - low + 1, held));
    sb.settings.list_size = 4096;
  endtask
endclass

// LIST_TAIL, LIST_SIZE and LIST_BASE written in IDLE after reset and after a
// run, with LIST_LEVEL enabled at one word. LIST_HEAD keeps its value in IDLE,
// even outside the new ring, no write in IDLE raises LIST_LEVEL, and the next
// run starts its ring at LIST_TAIL.
class bcp_test_list_idle extends bcp_release_test;
  localparam logic [31:0] LEVEL_BIT = 32'h2;

  function new(bcp_env env);
    super.new(env, "list_idle");
    cycle_budget = 80_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
  endfunction

  task check_idle(logic [31:0] head, string label);
    logic [31:0] value;
    bit slverr;
    env.wait_cycles(4);
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, $sformatf("%s: irq raised in IDLE", label));
    env.read_reg(BCP_REG_LIST_HEAD, value, slverr);
    if (slverr || value != head)
      bcp_error(name, $sformatf("%s: LIST_HEAD %h, expected %h", label, value, head));
    env.read_reg(BCP_REG_IRQ_STATUS, value, slverr);
    if (slverr || (value & LEVEL_BIT) != 0) begin
      bcp_error(name, $sformatf("%s: IRQ_STATUS %h has LIST_LEVEL set", label, value));
      env.write_expect(BCP_REG_IRQ_STATUS, LEVEL_BIT);
    end
  endtask

  task idle_write(logic [11:0] addr, logic [31:0] data, logic [31:0] head, string label);
    env.write_expect(addr, data);
    check_idle(head, $sformatf("%s, %h written to %h", label, data, addr));
  endtask

  task expect_head(logic [31:0] head, string label);
    env.read_expect(BCP_REG_LIST_HEAD, head);
  endtask

  task expect_level(bit set, string label);
    logic [31:0] value;
    bit slverr;
    env.read_reg(BCP_REG_IRQ_STATUS, value, slverr);
    if (slverr || ((value & LEVEL_BIT) != 0) != set)
      bcp_error(name, $sformatf("%s: IRQ_STATUS %h, LIST_LEVEL expected %0d", label, value, set));
  endtask

  // a scored run of traffic in the ring the settings name, from LIST_TAIL
  task scored_ring_run(logic [31:0] start_tail, longint unsigned cycles, string label);
    logic [31:0] head;
    bit slverr;
    sb.tail = start_tail;
    sb.load_settings();
    sb.start_run();
    env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    if (slverr || head != start_tail)
      bcp_error(name, $sformatf("%s: LIST_HEAD %h at the start of the run, LIST_TAIL %h", label, head,
                                start_tail));
    random_traffic(cycles);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run(label);
    if (sb.observed.size() == 0) bcp_error(name, $sformatf("%s: no list word", label));
    expect_level(1, label);
  endtask

  task body();
    logic [31:0] head;
    bit slverr;

    // after reset
    env.write_expect(BCP_REG_IRQ_EN, LEVEL_BIT);
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 32'd8);
    idle_write(BCP_REG_LIST_TAIL, 32'h80, 32'h0, "after reset");
    idle_write(BCP_REG_LIST_SIZE, 32'd256, 32'h0, "after reset");
    idle_write(BCP_REG_LIST_TAIL, 32'hF8, 32'h0, "after reset");
    idle_write(BCP_REG_LIST_BASE, 32'h0002_0000, 32'h0, "after reset");
    idle_write(BCP_REG_LIST_SIZE, 32'd4096, 32'h0, "after reset");

    // a run without link words writes no word and raises nothing
    env.start_run();
    expect_head(32'hF8, "run without words");
    env.wait_cycles(300);
    expect_level(0, "run without words");
    env.stop_run();
    env.wait_done(10_000);
    check_idle(32'hF8, "after the run without words");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);

    // a scored run from that tail, then a stale head in IDLE
    sb.settings.list_base = 32'h0002_0000;
    sb.settings.list_size = 4096;
    scored_ring_run(32'hF8, 6_000, "ring from a tail written in IDLE");
    env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    if (head != sb.tail) bcp_error(name, $sformatf("LIST_HEAD %h after the run, software read up to %h", head, sb.tail));
    if (head < 256) bcp_fail($sformatf("the run ended at LIST_HEAD %h, inside the smaller ring to come", head));
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    check_idle(head, "after the scored run");
    idle_write(BCP_REG_LIST_TAIL, head - 8, head, "after a run");
    idle_write(BCP_REG_LIST_TAIL, head + 8, head, "after a run");
    idle_write(BCP_REG_LIST_TAIL, 32'h40, head, "after a run");
    idle_write(BCP_REG_LIST_SIZE, 32'd256, head, "after a run");
    idle_write(BCP_REG_LIST_BASE, 32'h0003_0000, head, "after a run");
    idle_write(BCP_REG_LIST_IRQ_LEVEL, 32'd8, head, "after a run");

    // the next run in the smaller ring
    sb.settings.list_base = 32'h0003_0000;
    sb.settings.list_size = 256;
    scored_ring_run(32'h40, 3_000, "smaller ring after a stale head");
    sb.settings.list_base = 32'h0001_0000;
    sb.settings.list_size = 4096;
  endtask
endclass

function automatic bcp_base_test bcp_create_gap_test(string name, bcp_env env);
  case (name)
    "run_reserved_bits": begin
      bcp_test_run_reserved_bits test = new(env);
      return test;
    end
    "counter_read_sweep": begin
      bcp_test_counter_read_sweep test = new(env);
      return test;
    end
    "list_idle": begin
      bcp_test_list_idle test = new(env);
      return test;
    end
    "list_tail_room": begin
      bcp_test_list_tail_room test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
