// AXI handshakes at the master port, by channel and ID
class bcp_axi_counter;
  virtual bcp_axi_if vif;
  longint unsigned aw[2];
  longint unsigned b[2];
  longint unsigned ar;
  longint unsigned r;
  bit w_open;
  int unsigned most_reads;
  int unsigned most_hist_writes;
  int unsigned most_list_bursts;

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
        most_reads = 0;
        most_hist_writes = 0;
        most_list_bursts = 0;
        continue;
      end
      if (vif.cb.awvalid && vif.awready) aw[vif.cb.awid == `BCP_ID_LIST ? 0 : 1]++;
      if (vif.bvalid && vif.cb.bready) b[vif.bid == `BCP_ID_LIST ? 0 : 1]++;
      if (vif.cb.arvalid && vif.arready) ar++;
      if (vif.rvalid && vif.cb.rready) r++;
      if (vif.cb.wvalid && vif.wready) w_open = !vif.cb.wlast;
      if (ar - r > most_reads) most_reads = int'(ar - r);
      if (aw[1] - b[1] > most_hist_writes) most_hist_writes = int'(aw[1] - b[1]);
      if (aw[0] - b[0] > most_list_bursts) most_list_bursts = int'(aw[0] - b[0]);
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
    bcp_info(name, $sformatf("CAL_DATA at 0 reads %h for gain %h and offset %0d", data,
                             sb.sram[0][15:0], $signed(sb.sram[0][25:16])));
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

// Edges just after RUN = 0 takes effect give no gate word, since the inputs
// are held through the drain. An edge in IDLE is kept apart and reported,
// since the rules leave it open.
class bcp_test_gate_drain extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "gate_drain");
    cycle_budget = 90_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
    sb.expect_no_overflow = 0;
  endfunction

  task body();
    longint unsigned now;
    longint unsigned stop;
    longint unsigned done_cycle;
    int unsigned drain_words;
    logic [31:0] status;
    bit slverr;

    // bursts keep the sorters busy when the drain starts
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gen.add_burst(4, now + 2_000, now + 9_000, 6.0e6);
    env.gen.add_burst(16, now + 2_500, now + 9_000, 6.0e6);
    env.gate.add_pulses(1, now + 1_000, 1_500, 300, 2);
    start_traffic(9_000);
    env.wait_cycle(now + 5_000);

    env.stop_run();
    stop = env.apb.last_cycle;
    env.gate.set_level(stop + 1, 0, 1'b1);
    env.gate.set_level(stop + 4, 2, 1'b1);
    env.gate.set_level(stop + 9, 0, 1'b0);
    env.gate.set_level(stop + 9, 1, 1'b1);
    env.wait_cycles(16);
    env.read_reg(BCP_REG_STATUS, status, slverr);
    if (status[1:0] != `BCP_STATE_DRAINING)
      bcp_error(name, $sformatf("STATUS %h 20 cycles into the drain; the edges did not fall in it", status));
    env.wait_done(100_000, 4);
    done_cycle = env.apb.last_cycle;
    sb.finish_drained();
    sb.check_run("edges in the drain");
    drain_words = 0;
    foreach (env.gate.edges[i])
      if (env.gate.edges[i].cycle > stop && env.gate.edges[i].cycle < done_cycle) drain_words++;
    bcp_info(name, $sformatf("%0d edges in a drain of about %0d cycles, %0d gate words in the run",
                             drain_words, done_cycle - stop, sb.gate_words));
    if (sb.gate_words != 4) bcp_error(name, $sformatf("%0d gate words, 4 expected from the pulses of the run",
                                                      sb.gate_words));
    if (drain_words != 4) bcp_error(name, $sformatf("%0d of the 4 edges fell in the drain", drain_words));

    // an edge in IDLE, then a run in which that input falls again
    env.gate.set_level(bcp_cycle() + 50, 3, 1'b1);
    env.wait_cycles(400);
    sb.gate_inputs_unchecked = 4'b1000;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gate.set_level(now + 1_500, 3, 1'b0);
    random_traffic(3_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("edge in IDLE");
    sb.gate_inputs_unchecked = '0;
    foreach (sb.unchecked_gates[i])
      bcp_info(name, $sformatf("input 3 after an edge in IDLE: %s", bcp_word_text(sb.unchecked_gates[i])));
    if (sb.unchecked_gates.size() == 0 || sb.unchecked_gates[sb.unchecked_gates.size() - 1][42] != 1'b0)
      bcp_error(name, "no gate word for the fall of input 3 inside the run");
  endtask
endclass

// One run per gate edge. The edge is swept over every cycle from 8 before
// RUN = 1 takes effect to 8 after it, and from 16 before RUN = 0 takes effect
// to 4 after the end of an undisturbed drain. Each run sends two heartbeats on
// lanes 0 and 1 at times of its own and toggles its own input, so a word that
// reaches the ring of this run or a later one shows by its input and its time.
// An edge gives exactly one word when the rule of run boundaries says so and
// none otherwise, and an edge in the drain never lengthens it.
class bcp_test_gate_drain_sweep extends bcp_release_test;
  localparam int START_BEFORE = 8;
  localparam int START_AFTER = 8;
  localparam int STOP_BEFORE = 16;
  localparam longint unsigned AFTER_END = 4;
  localparam longint unsigned RUN_COARSE_STEP = 64'd1 << 20;
  localparam longint unsigned START_LEAD = 24;
  localparam longint unsigned STOP_AFTER_START = 55;

  // an APB write called just after edge n completes at edge n + 3
  localparam longint unsigned WRITE_EDGES = 3;

  typedef enum {
    EDGE_NONE,
    EDGE_NEAR_START,
    EDGE_NEAR_STOP
  } edge_place_e;

  int unsigned runs;
  bit level[4];
  logic [31:0] tail;
  longint unsigned last_done;
  bit start_offsets[int];
  bit stop_offsets[int];

  function new(bcp_env env);
    super.new(env, "gate_drain_sweep");
    cycle_budget = 60_000;
  endfunction

  // memory without stalls, so that drains without an edge all take as long
  function void configure();
    env.dram.ready_stall_percent = 0;
    env.dram.response_delay_percent = 0;
    env.dram.response_gap_max = 0;
    foreach (env.links[i]) env.links[i].heartbeats_on = 0;
  endfunction

  function int unsigned list_beats_since(longint unsigned cycle);
    int unsigned count;
    count = 0;
    foreach (env.dram.beats[i])
      if (env.dram.beats[i].id == `BCP_ID_LIST && env.dram.beats[i].cycle >= cycle) count++;
    return count;
  endfunction

  // The first cycle with DONE set is two before irq is first seen high,
  // because IRQ_STATUS is set with DONE and irq follows it by one register.
  task wait_done_irq(output longint unsigned done_cycle);
    longint unsigned limit;
    limit = bcp_cycle() + 2_000;
    do begin
      @(env.sys.cb);
      if (bcp_cycle() > limit) bcp_fail("no DONE interrupt 2,000 cycles after RUN = 0");
    end while (env.sys.cb.irq !== 1'b1);
    done_cycle = bcp_cycle() - 2;
  endtask

  // A run with an edge on `index` at `offset` cycles from the edge at which
  // RUN = 1 or RUN = 0 takes effect, or none. The ring is read up to
  // LIST_HEAD once DONE is set.
  task drain_once(int index, edge_place_e place, int offset, output longint unsigned length);
    longint unsigned first_coarse;
    longint unsigned origin;
    longint unsigned stop;
    longint unsigned planned;
    longint unsigned done_cycle;
    longint unsigned edge_cycle;
    logic [31:0] head;
    logic [31:0] head_later;
    int unsigned count;
    int unsigned own;
    int unsigned expected;
    int edge_offset;
    bit edge_made;

    if (runs != 0 && list_beats_since(last_done) != 0)
      bcp_error(name, $sformatf("run %0d: %0d list beats written after DONE of the run before", runs,
                                list_beats_since(last_done)));
    first_coarse = 64'd5_000 + runs * RUN_COARSE_STEP;
    sb.write(BCP_REG_IRQ_STATUS, 32'h1);
    edge_made = place != EDGE_NONE;
    if (edge_made) level[index] = !level[index];

    planned = bcp_cycle() + START_LEAD;
    if (place == EDGE_NEAR_START)
      env.gate.set_level(64'(longint'(planned) + offset), index, level[index]);
    sleep_until(planned - WRITE_EDGES);
    env.start_run();
    origin = env.apb.last_cycle;
    if (origin != planned)
      bcp_error(name, $sformatf("run %0d: RUN = 1 took effect at %0d, planned for %0d", runs, origin, planned));
    for (int lane = 0; lane < 2; lane++) begin
      env.links[lane].add_word(origin + 4, bcp_heartbeat_word(50'(first_coarse << 10)));
      env.links[lane].add_word(origin + 44, bcp_heartbeat_word(50'((first_coarse + 40) << 10)));
    end
    planned = origin + STOP_AFTER_START;
    if (place == EDGE_NEAR_STOP)
      env.gate.set_level(64'(longint'(planned) + offset), index, level[index]);
    sleep_until(planned - WRITE_EDGES);
    env.stop_run();
    stop = env.apb.last_cycle;
    if (stop != planned)
      bcp_error(name, $sformatf("run %0d: RUN = 0 took effect at %0d, planned for %0d", runs, stop, planned));

    wait_done_irq(done_cycle);
    length = done_cycle - stop;
    edge_cycle = 0;
    expected = 0;
    edge_offset = 0;
    if (edge_made) begin
      if (place == EDGE_NEAR_STOP) sleep_until(64'(longint'(stop) + offset + 8));
      edge_cycle = env.gate.edges[env.gate.edges.size() - 1].cycle;
      expected = bcp_gate_edge_recorded(edge_cycle, origin, stop) ? 1 : 0;
      if (place == EDGE_NEAR_START) begin
        edge_offset = int'(longint'(edge_cycle) - longint'(origin));
        start_offsets[edge_offset] = 1;
      end else begin
        edge_offset = int'(longint'(edge_cycle) - longint'(stop));
        stop_offsets[edge_offset] = 1;
      end
    end
    env.wait_cycles(8);

    // the ring as software sees it at DONE
    sb.read(BCP_REG_LIST_HEAD, head);
    count = ((head - tail + sb.settings.list_size) % sb.settings.list_size) / 8;
    own = 0;
    for (int unsigned i = 0; i < count; i++) begin
      logic [63:0] word;
      longint unsigned word_coarse;
      bit in_run;
      word = env.dram.peek(sb.settings.list_base + (tail + 8 * i) % sb.settings.list_size);
      // the calibrated stream bound lies 512 LSB below the heartbeats
      word_coarse = word[39:0];
      in_run = word_coarse + 1 >= first_coarse && word_coarse <= first_coarse + 40;
      case (word[63:61])
        3'b100: begin
          if (!in_run) bcp_error(name, $sformatf("run %0d: %s is not a mark of this run", runs,
                                                 bcp_word_text(word)));
        end
        3'b101: begin
          if (edge_made && in_run && int'(word[41:40]) == index && word[42] == level[index]) own++;
          else
            bcp_error(name, $sformatf("run %0d: %s at ring word %0d comes from no edge of this run",
                                      runs, bcp_word_text(word), i));
        end
        default:
          bcp_error(name, $sformatf("run %0d: unexpected %s in a run without singles", runs,
                                    bcp_word_text(word)));
      endcase
    end
    tail = head;
    sb.write(BCP_REG_LIST_TAIL, tail);

    // nothing moves once DONE is set
    sb.read(BCP_REG_LIST_HEAD, head_later);
    if (head_later != head)
      bcp_error(name, $sformatf("run %0d: LIST_HEAD moved from %h to %h after DONE", runs, head,
                                head_later));
    if (list_beats_since(done_cycle) != 0)
      bcp_error(name, $sformatf("run %0d: %0d list beats written after DONE", runs,
                                list_beats_since(done_cycle)));
    last_done = done_cycle;

    if (edge_made) begin
      if (own != expected)
        bcp_error(name, $sformatf("run %0d: %0d gate words for the edge %0d cycles from RUN = %0d, %0d expected",
                                  runs, own, edge_offset, place == EDGE_NEAR_START, expected));
      bcp_info(name, $sformatf("run %0d: edge on input %0d at %0d cycles from RUN = %0d, drain %0d cycles, %0d words",
                               runs, index, edge_offset, place == EDGE_NEAR_START, length, own));
    end
    runs++;
  endtask

  // Words that fill a 128-byte block leave without the final flush and end
  // the drain earlier, so a run without an edge moves the ring on.
  task align_ring();
    longint unsigned length;
    while (tail[6:3] >= 13) drain_once(0, EDGE_NONE, 0, length);
  endtask

  task body();
    longint unsigned undisturbed;
    longint unsigned length;

    sb.write(BCP_REG_MODULE_EN, 32'h3);
    sb.write(BCP_REG_LIST_BASE, sb.settings.list_base);
    sb.write(BCP_REG_LIST_SIZE, sb.settings.list_size);
    sb.write(BCP_REG_IRQ_EN, 32'h1);
    env.dram.clear_regions();
    env.dram.add_region("list", sb.settings.list_base, sb.settings.list_size);
    env.enable_links(24'h3);
    tail = 0;

    drain_once(0, EDGE_NONE, 0, undisturbed);
    bcp_info(name, $sformatf("a drain without an edge takes %0d cycles", undisturbed));

    for (int offset = -START_BEFORE; offset <= START_AFTER; offset++) begin
      align_ring();
      drain_once(int'(runs % 4), EDGE_NEAR_START, offset, length);
    end
    for (int offset = -STOP_BEFORE; offset <= int'(undisturbed + AFTER_END); offset++) begin
      align_ring();
      drain_once(int'(runs % 4), EDGE_NEAR_STOP, offset, length);
      if (offset >= 0 && length > undisturbed)
        bcp_error(name, $sformatf("run %0d: a drain of %0d cycles with an edge at %0d, %0d without",
                                  runs - 1, length, offset, undisturbed));
    end

    // a last run catches a word left over by the last edge
    drain_once(0, EDGE_NONE, 0, length);

    for (int offset = -START_BEFORE; offset <= START_AFTER; offset++)
      if (!start_offsets.exists(offset))
        bcp_error(name, $sformatf("no edge fell %0d cycles from RUN = 1", offset));
    for (int offset = -STOP_BEFORE; offset <= int'(undisturbed + AFTER_END); offset++)
      if (!stop_offsets.exists(offset))
        bcp_error(name, $sformatf("no edge fell %0d cycles from RUN = 0", offset));
  endtask
endclass

// Gate inputs that toggle from shortly before RUN = 0 until DONE, every cycle
// and every 2, 3, 8 and 15 cycles, then all four every cycle. Only edges up to
// RUN = 0 may give words, the drain must end within DRAIN_LIMIT cycles, and
// the next run must find no word of the drain in its ring. A drain that never
// ends runs into the cycle budget.
class bcp_test_gate_toggle_drain extends bcp_release_test;
  localparam longint unsigned LEAD = 32;
  localparam longint unsigned EDGE_MARGIN = 6;
  localparam longint unsigned DRAIN_LIMIT = 1_000;
  localparam longint unsigned SPAN = 4_000;

  bit level[4];
  bit toggling;

  function new(bcp_env env);
    super.new(env, "gate_toggle_drain");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
    sb.expect_no_overflow = 0;
  endfunction

  function int unsigned list_beats_since(longint unsigned cycle);
    int unsigned count;
    count = 0;
    foreach (env.dram.beats[i])
      if (env.dram.beats[i].id == `BCP_ID_LIST && env.dram.beats[i].cycle >= cycle) count++;
    return count;
  endfunction

  // Edges are planned a chunk ahead, so they go on for as long as the drain.
  task toggle(logic [3:0] inputs, int unsigned period);
    longint unsigned next;
    next = bcp_cycle() + 1;
    while (toggling) begin
      for (; next < bcp_cycle() + 64; next += period)
        foreach (level[i])
          if (inputs[i]) begin
            level[i] = !level[i];
            env.gate.set_level(next, i, level[i]);
          end
      sleep(32);
    end
  endtask

  // The words of each toggled input follow its edges from the first, up to
  // an edge no later than RUN = 0 and no earlier than EDGE_MARGIN before it.
  // Merged edges leave fewer words when several inputs toggle every cycle.
  function void check_words(logic [3:0] inputs, longint unsigned start, longint unsigned stop,
                            bit merging, string label);
    foreach (level[index]) begin
      bcp_gate_edge_t edges[$];
      logic [63:0] words[$];
      int unsigned sure;
      int unsigned possible;
      if (!inputs[index]) continue;
      sure = 0;
      possible = 0;
      foreach (env.gate.edges[i])
        if (env.gate.edges[i].index == index && env.gate.edges[i].cycle > start) begin
          edges.push_back(env.gate.edges[i]);
          if (env.gate.edges[i].cycle + EDGE_MARGIN <= stop) sure++;
          if (env.gate.edges[i].cycle <= stop) possible++;
        end
      foreach (sb.unchecked_gates[i])
        if (int'(sb.unchecked_gates[i][41:40]) == index) words.push_back(sb.unchecked_gates[i]);
      if (words.size() > possible || (!merging && words.size() < sure) || words.size() == 0)
        bcp_error(name, $sformatf("%s: %0d gate words on input %0d, %0d to %0d edges up to RUN = 0",
                                  label, words.size(), index, sure, possible));
      foreach (words[k]) begin
        if (k != 0 && words[k][39:0] < words[k-1][39:0])
          bcp_error(name, $sformatf("%s: %s goes back in time", label, bcp_word_text(words[k])));
        if (!merging && k < edges.size() && words[k][42] != edges[k].level)
          bcp_error(name, $sformatf("%s: %s for the edge to %0d at cycle %0d", label,
                                    bcp_word_text(words[k]), edges[k].level, edges[k].cycle));
      end
      if (words.size() != 0 && words.size() <= edges.size())
        bcp_info(name, $sformatf("%s: input %0d, %0d words, last edge recorded %0d cycles before RUN = 0",
                                 label, index, words.size(),
                                 longint'(stop) - longint'(edges[words.size() - 1].cycle)));
    end
  endfunction

  task toggled_drain(logic [3:0] inputs, int unsigned period, int lane);
    longint unsigned start;
    longint unsigned stop;
    longint unsigned done_cycle;
    longint unsigned length;
    string label;

    label = $sformatf("inputs %b every %0d cycles", inputs, period);
    sb.gate_inputs_unchecked = inputs;
    sb.load_settings();
    sb.write(BCP_REG_IRQ_EN, 32'h1);
    sb.write(BCP_REG_IRQ_STATUS, 32'h1);
    sb.start_run();
    start = bcp_cycle();

    // a burst keeps a sorter busy when the drain starts
    env.gen.add_burst(lane, start + 500, start + SPAN, 8.0e6);
    start_traffic(SPAN);
    sleep_until(start + SPAN - 300 - LEAD);
    toggling = 1;
    fork
      toggle(inputs, period);
    join_none
    sleep(LEAD);
    env.stop_run();
    stop = env.apb.last_cycle;

    // DONE is set two cycles before irq is seen high
    do @(env.sys.cb); while (env.sys.cb.irq !== 1'b1);
    done_cycle = bcp_cycle() - 2;
    length = done_cycle - stop;
    sleep(16);
    toggling = 0;
    while (!env.gate.idle()) sleep(16);
    env.wait_links_idle(20_000);
    sleep(16);

    if (length > DRAIN_LIMIT)
      bcp_error(name, $sformatf("%s: DONE %0d cycles after RUN = 0, limit %0d", label, length, DRAIN_LIMIT));
    if (list_beats_since(done_cycle) != 0)
      bcp_error(name, $sformatf("%s: %0d list beats written after DONE", label, list_beats_since(done_cycle)));
    sb.finish_drained();
    sb.check_run(label);
    sb.gate_inputs_unchecked = '0;
    check_words(inputs, start, stop, $countones(inputs) > 1 && period < 4, label);
    bcp_info(name, $sformatf("%s: drain of %0d cycles", label, length));
  endtask

  task body();
    int unsigned periods[5] = '{1, 2, 3, 8, 15};
    foreach (periods[i]) toggled_drain(4'(1 << (i % 4)), periods[i], 3 + 5 * i);
    toggled_drain(4'hF, 1, 20);

    // a run without edges finds no word of the drains before it
    scored_random_run(3_000, "after the drains");
    if (sb.gate_words != 0) bcp_error(name, $sformatf("%0d gate words in a run without edges", sb.gate_words));
  endtask
endclass

// Every interrupt source sets its bit, irq follows IRQ_EN one register
// later, and write-one-to-clear loses no event that comes with it.
class bcp_test_irq_sources extends bcp_release_test;
  localparam int DONE = 0;
  localparam int LIST_LEVEL = 1;
  localparam int LIST_LOSS = 2;
  localparam int LINK = 3;
  localparam int DROP = 4;
  localparam int BUS_ERROR = 5;

  int unsigned link_latency;

  function new(bcp_env env);
    super.new(env, "irq_sources");
    cycle_budget = 220_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 6.0e6;
  endfunction

  function logic [5:0] bit_of(int source);
    return 6'(1 << source);
  endfunction

  task expect_status(logic [5:0] expected, string label, logic [5:0] mask = '1);
    logic [31:0] value;
    bit slverr;
    env.read_reg(BCP_REG_IRQ_STATUS, value, slverr);
    if (slverr || (value[5:0] & mask) != (expected & mask) || value[31:6] != 0)
      bcp_error(name, $sformatf("%s: IRQ_STATUS %h, expected %h under mask %h", label, value,
                                expected, mask));
  endtask

  task wait_source(int source, longint unsigned max_cycles, string label);
    logic [31:0] value;
    bit slverr;
    longint unsigned limit;
    limit = bcp_cycle() + max_cycles;
    forever begin
      env.read_reg(BCP_REG_IRQ_STATUS, value, slverr);
      if (value[source]) return;
      if (bcp_cycle() > limit) begin
        bcp_error(name, $sformatf("%s: IRQ_STATUS bit %0d not set after %0d cycles", label, source,
                                  max_cycles));
        return;
      end
      env.wait_cycles(8);
    end
  endtask

  // The write takes effect at edge C; irq is registered after that, so the
  // sample at C + 1 still holds the old level and the one at C + 2 the new.
  task write_then_irq(logic [11:0] addr, logic [31:0] data, bit before_level, bit after_level,
                      string label);
    longint unsigned effect;
    env.write_expect(addr, data);
    effect = env.apb.last_cycle;
    @(env.sys.cb);
    if (bcp_cycle() != effect + 1) bcp_error(name, $sformatf("%s: sampled at cycle %0d, write at %0d", label, bcp_cycle(), effect));
    if (env.sys.cb.irq !== before_level)
      bcp_error(name, $sformatf("%s: irq %b in the cycle after the write, expected %b", label,
                                env.sys.cb.irq, before_level));
    @(env.sys.cb);
    if (env.sys.cb.irq !== after_level)
      bcp_error(name, $sformatf("%s: irq %b two cycles after the write, expected %b", label,
                                env.sys.cb.irq, after_level));
  endtask

  // enable, disable, enable, then clear with other bits and with its own
  task exercise(int source, string label);
    write_then_irq(BCP_REG_IRQ_EN, ~32'(bit_of(source)) & 32'h3F, 1'b0, 1'b0, {label, ": other bits enabled"});
    write_then_irq(BCP_REG_IRQ_EN, 32'(bit_of(source)), 1'b0, 1'b1, {label, ": its bit enabled"});
    write_then_irq(BCP_REG_IRQ_EN, 32'h0, 1'b1, 1'b0, {label, ": disabled"});
    write_then_irq(BCP_REG_IRQ_EN, 32'h3F, 1'b0, 1'b1, {label, ": all enabled"});
    write_then_irq(BCP_REG_IRQ_STATUS, ~32'(bit_of(source)) & 32'h3F, 1'b1, 1'b1, {label, ": other bits cleared"});
    expect_status(bit_of(source), {label, ": after clearing the other bits"}, bit_of(source));
    write_then_irq(BCP_REG_IRQ_STATUS, 32'(bit_of(source)), 1'b1, 1'b0, {label, ": cleared"});
    expect_status('0, {label, ": after the clear"});
    write_then_irq(BCP_REG_IRQ_EN, 32'h0, 1'b0, 1'b0, {label, ": disabled again"});
  endtask

  task done_source();
    logic [31:0] value;
    bit slverr;
    scored_random_run(1_500, "DONE");
    expect_status(bit_of(DONE), "DONE");
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, "irq high with IRQ_EN clear");
    exercise(DONE, "DONE");

    // sticky through the next RUN = 1, which clears STATUS.DONE
    scored_random_run(1_000, "DONE again");
    sb.load_settings();
    sb.start_run();
    env.read_reg(BCP_REG_STATUS, value, slverr);
    if (value[2]) bcp_error(name, "STATUS.DONE still set after RUN = 1");
    expect_status(bit_of(DONE), "DONE after RUN = 1", bit_of(DONE));
    random_traffic(1_000);
    sb.finish_run();
    sb.check_run("DONE sticky");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    expect_status('0, "all cleared");
  endtask

  // The level condition holds in every cycle while words stay unread, so a
  // clear meets a set and the bit stays.
  task list_level_source();
    logic [31:0] head;
    longint unsigned now;
    bit slverr;
    sb.load_settings();
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 0);
    sb.paused = 1;
    sb.start_run();
    now = bcp_cycle();
    start_traffic(12_000);
    do begin
      env.wait_cycles(100);
      env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    end while (((head - sb.tail) % sb.settings.list_size) < 1024 && bcp_cycle() < now + 10_000);
    expect_status('0, "LIST_LEVEL disabled", bit_of(LIST_LEVEL));
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 1024);
    env.wait_cycles(4);
    expect_status(bit_of(LIST_LEVEL), "LIST_LEVEL", bit_of(LIST_LEVEL));
    env.write_expect(BCP_REG_IRQ_EN, 32'(bit_of(LIST_LEVEL)));
    env.wait_cycles(4);
    write_then_irq(BCP_REG_IRQ_STATUS, 32'(bit_of(LIST_LEVEL)), 1'b1, 1'b1, "LIST_LEVEL cleared while above the level");
    expect_status(bit_of(LIST_LEVEL), "LIST_LEVEL after a clear while above the level", bit_of(LIST_LEVEL));

    // software catches up, then the clear holds
    sb.service_once();
    write_then_irq(BCP_REG_IRQ_STATUS, 32'(bit_of(LIST_LEVEL)), 1'b1, 1'b0, "LIST_LEVEL cleared below the level");
    expect_status('0, "LIST_LEVEL below the level", bit_of(LIST_LEVEL));
    env.write_expect(BCP_REG_IRQ_EN, 0);
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 0);
    sb.paused = 0;
    env.wait_cycle(now + 12_100);
    sb.finish_run();
    sb.check_run("LIST_LEVEL");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
  endtask

  task list_loss_source();
    sb.settings.list_size = 256;
    sb.allow_list_loss = 1;
    sb.load_settings();
    sb.paused = 1;
    sb.start_run();
    start_traffic(8_000);
    wait_source(LIST_LOSS, 8_000, "LIST_LOSS");
    expect_status(bit_of(LIST_LOSS), "LIST_LOSS", bit_of(LIST_LOSS) | bit_of(DONE));
    exercise_while_quiet(LIST_LOSS, "LIST_LOSS");
    sb.paused = 0;
    env.wait_cycles(8_100);
    sb.finish_run();
    sb.check_run("LIST_LOSS");
    if (sb.counter_value[BCP_CNT_LIST_LOST] == 0) bcp_error(name, "LIST_LOSS set with LIST_LOST 0");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    sb.settings.list_size = 4096;
    sb.allow_list_loss = 0;
  endtask

  // a source that may fire again checks only its own bit
  task exercise_while_quiet(int source, string label);
    write_then_irq(BCP_REG_IRQ_EN, 32'(bit_of(source)), 1'b0, 1'b1, {label, ": its bit enabled"});
    write_then_irq(BCP_REG_IRQ_EN, 32'h0, 1'b1, 1'b0, {label, ": disabled"});
  endtask

  // Link error words timed against a clear of LINK. The set latency L comes
  // from the irq pin and the delay from offer to transfer from the same word,
  // then the word is placed so that its set falls one cycle before, in, and
  // one cycle after the clear.
  task link_clear_race(int lane);
    longint unsigned planned;
    longint unsigned taken_after;
    longint unsigned transfer;
    longint unsigned rise;
    longint unsigned clear_edge;
    int hits[int];
    int offset;
    int aim;
    logic [31:0] value;
    bit slverr;

    env.write_expect(BCP_REG_IRQ_STATUS, 32'(bit_of(LINK)));
    env.write_expect(BCP_REG_IRQ_EN, 32'(bit_of(LINK)));
    @(env.sys.cb);
    planned = bcp_cycle() + 10;
    env.links[lane].add_error_word(planned);
    rise = 0;
    repeat (60) begin
      @(env.sys.cb);
      if (env.sys.cb.irq === 1'b1) begin
        rise = bcp_cycle();
        break;
      end
    end
    transfer = error_transfer(lane, planned);
    if (rise == 0 || transfer == 0) begin
      bcp_error(name, "the error word for the latency measurement set no LINK bit");
      return;
    end
    link_latency = int'(rise - 2 - transfer);
    taken_after = transfer - planned;
    bcp_info(name, $sformatf("LINK is set %0d cycles after the error word is taken", link_latency));
    env.write_expect(BCP_REG_IRQ_EN, 0);

    // Traffic on the other links moves a word's transfer by a cycle or two,
    // so after twelve trials the aim follows the last miss until the set has
    // met the clear in its own cycle and one cycle before.
    aim = 0;
    for (int trial = 0; trial < 36; trial++) begin
      int wanted;
      longint unsigned start;
      if (trial >= 12 && hits.exists(0) && hits.exists(-1)) break;
      if (trial < 12) wanted = trial % 3 - 1;
      else wanted = hits.exists(0) ? -1 : 0;
      env.write_expect(BCP_REG_IRQ_STATUS, 32'(bit_of(LINK)));
      expect_status('0, "LINK before the race", bit_of(LINK));
      @(env.sys.cb);
      start = bcp_cycle();
      planned = start + 20;
      env.links[lane].add_error_word(planned);

      // the clear issued at edge e completes at e + 3
      env.wait_cycle(64'(longint'(planned) + longint'(taken_after) + longint'(link_latency) -
                         longint'(wanted + aim) - 3));
      env.write_expect(BCP_REG_IRQ_STATUS, 32'(bit_of(LINK)));
      clear_edge = env.apb.last_cycle;
      env.wait_cycles(8);
      transfer = error_transfer(lane, planned);
      if (transfer == 0) begin
        bcp_error(name, "an error word of the race was not taken");
        continue;
      end
      offset = int'(transfer + link_latency) - int'(clear_edge);
      if (trial >= 11) aim += wanted - offset;
      env.read_reg(BCP_REG_IRQ_STATUS, value, slverr);
      if (offset >= -2 && offset <= 2) hits[offset]++;
      if (offset >= 0 && !value[LINK])
        bcp_error(name, $sformatf("LINK set %0d cycles after its clear was lost", offset));
      if (offset < 0 && value[LINK])
        bcp_error(name, $sformatf("LINK set %0d cycles before its clear survived it", -offset));
    end
    if (!hits.exists(0) || !hits.exists(-1))
      bcp_error(name, "no error word set LINK in the cycle of the clear, or one cycle before");
    foreach (hits[k]) bcp_info(name, $sformatf("%0d race trials with the set %0d cycles from the clear", hits[k], k));
    env.write_expect(BCP_REG_IRQ_STATUS, 32'(bit_of(LINK)));
  endtask

  // the transfer of the first error word on the lane at or after the cycle
  function longint unsigned error_transfer(int lane, longint unsigned cycle);
    for (int i = env.monitor.xfers.size() - 1; i >= 0; i--) begin
      if (env.monitor.xfers[i].cycle <= cycle) break;
      if (env.monitor.xfers[i].lane == lane && env.monitor.xfers[i].word[71]) begin
        longint unsigned found;
        found = env.monitor.xfers[i].cycle;
        for (int j = i - 1; j >= 0 && env.monitor.xfers[j].cycle > cycle; j--)
          if (env.monitor.xfers[j].lane == lane && env.monitor.xfers[j].word[71]) found = env.monitor.xfers[j].cycle;
        return found;
      end
    end
    return 0;
  endfunction

  task link_drop_sources();
    longint unsigned now;
    logic [31:0] value;
    bit slverr;
    sb.settings.link_timeout = 5;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.links[9].add_dead(now + 9_000, now + 12_000);
    start_traffic(12_000);

    // DROP by a late single on lane 7
    late_single(7, now + 800, 33);
    wait_source(DROP, 2_000, "DROP");
    env.read_expect(BCP_REG_DROP_STATUS, 32'h80);
    exercise(DROP, "DROP");

    // LINK by an error word on lane 5
    env.wait_cycle(now + 1_500);
    env.links[5].add_error_word(now + 1_500);
    wait_source(LINK, 2_000, "LINK by an error word");
    env.read_expect(BCP_REG_LINK_ERROR_STATUS, 32'h20);
    env.read_expect(BCP_REG_TIMEOUT_STATUS, 32'h0);
    exercise(LINK, "LINK by an error word");

    link_clear_race(5);

    // LINK by a timeout of lane 9
    env.wait_cycle(now + 9_000);
    expect_status('0, "LINK before the timeout", bit_of(LINK));
    wait_source(LINK, 1_200, "LINK by a timeout");
    env.read_expect(BCP_REG_TIMEOUT_STATUS, 32'h200);
    exercise(LINK, "LINK by a timeout");

    env.wait_cycle(now + 12_050);
    sb.finish_run();
    sb.check_run("LINK and DROP");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    sb.settings.link_timeout = 100;
  endtask

  // software that only moves LIST_TAIL, for runs whose words are not scored
  task blind_ring(ref bit stop);
    logic [31:0] head;
    bit slverr;
    while (!stop) begin
      env.wait_cycles(64);
      env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
      if (head != sb.tail) begin
        sb.tail = head;
        env.write_expect(BCP_REG_LIST_TAIL, head);
      end
    end
  endtask

  task unscored_run(longint unsigned cycles);
    bit stop;
    stop = 0;
    env.start_run();
    fork
      blind_ring(stop);
    join_none
    random_traffic(cycles);
    env.wait_cycles(64);
    env.stop_run();
    env.wait_done(100_000);
    stop = 1;
    env.wait_cycles(70);
  endtask

  task bus_error_sources();
    int unsigned errors_before;
    logic [31:0] value;
    bit slverr;

    // a list write answered with SLVERR
    sb.load_settings();
    env.dram.add_error_range(sb.settings.list_base, sb.settings.list_size);
    errors_before = env.dram.write_errors;
    unscored_run(2_000);
    env.dram.clear_error_ranges();
    if (env.dram.write_errors == errors_before) bcp_error(name, "no list write met the error range");
    expect_status(bit_of(BUS_ERROR) | bit_of(DONE), "BUS_ERROR by a list write");
    env.read_expect(BCP_REG_BUS_ERRORS, env.dram.write_errors - errors_before);
    env.read_expect(BCP_REG_STATUS, 32'h8, 32'h8);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'(bit_of(DONE)));
    exercise(BUS_ERROR, "BUS_ERROR by a list write");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    env.read_expect(BCP_REG_STATUS, 32'h8, 32'h8);

    // a histogram read answered with SLVERR; the next RUN = 1 clears
    // STATUS.BUS_ERROR first
    hist.enabled = 1;
    hist.separate = 1;
    sb.load_settings();
    env.dram.add_error_range(hist.base, hist.region_bytes());
    errors_before = env.dram.read_errors;
    env.start_run();
    env.read_expect(BCP_REG_STATUS, 32'h0, 32'h8);
    env.stop_run();
    env.wait_done(10_000);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    unscored_run(3_000);
    env.dram.clear_error_ranges();
    hist.enabled = 0;
    if (env.dram.read_errors == errors_before) bcp_error(name, "no histogram read met the error range");
    expect_status(bit_of(BUS_ERROR) | bit_of(DONE), "BUS_ERROR by a histogram read");
    env.read_expect(BCP_REG_BUS_ERRORS, env.dram.read_errors - errors_before);
    env.write_expect(BCP_REG_IRQ_STATUS, 32'(bit_of(DONE)));
    exercise(BUS_ERROR, "BUS_ERROR by a histogram read");
    env.write_expect(BCP_REG_IRQ_STATUS, 32'h3F);
    sb.load_settings();
  endtask

  task body();
    env.read_expect(BCP_REG_IRQ_STATUS, 0);
    env.read_expect(BCP_REG_IRQ_EN, 0);
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, "irq high after reset");
    done_source();
    list_level_source();
    list_loss_source();
    link_drop_sources();
    bus_error_sources();
    expect_status('0, "at the end");
  endtask
endclass

// Per-lane status masks from a run with faults on chosen lanes, and their
// clearing at the next RUN = 1.
class bcp_test_status_masks extends bcp_release_test;
  function new(bcp_env env);
    super.new(env, "status_masks");
    cycle_budget = 90_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 8.0e6;
  endfunction

  function logic [23:0] pick_lanes(int count, logic [23:0] avoid);
    logic [23:0] lanes;
    lanes = '0;
    while ($countones(lanes) < count) begin
      int lane;
      lane = $urandom_range(23, 0);
      if (!avoid[lane]) lanes[lane] = 1'b1;
    end
    return lanes;
  endfunction

  task expect_masks(logic [23:0] timeouts, logic [23:0] errors, logic [23:0] drops, string label,
                    bit subset = 0);
    logic [31:0] value[3];
    logic [23:0] wanted[3];
    string names[3];
    bit slverr;
    names = '{"TIMEOUT_STATUS", "LINK_ERROR_STATUS", "DROP_STATUS"};
    wanted = '{timeouts, errors, drops};
    env.read_reg(BCP_REG_TIMEOUT_STATUS, value[0], slverr);
    env.read_reg(BCP_REG_LINK_ERROR_STATUS, value[1], slverr);
    env.read_reg(BCP_REG_DROP_STATUS, value[2], slverr);
    foreach (value[i])
      if (subset ? (value[i] & ~32'(wanted[i])) != 0 : value[i] != 32'(wanted[i]))
        bcp_error(name, $sformatf("%s: %s %h, expected %s%h", label, names[i], value[i],
                                  subset ? "within " : "", wanted[i]));
  endtask

  task body();
    logic [23:0] timeouts;
    logic [23:0] errors;
    logic [23:0] drops;
    longint unsigned now;

    timeouts = pick_lanes(2, '0);
    errors = pick_lanes(3, '0);
    drops = pick_lanes(2, timeouts);
    bcp_info(name, $sformatf("timeouts on %h, error words on %h, late singles on %h", timeouts,
                             errors, drops));
    sb.settings.link_timeout = 5;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    foreach (timeouts[lane]) if (timeouts[lane]) env.links[lane].add_dead(now + 2_000 + 1_000 * lane, now + 30_030);
    foreach (errors[lane]) if (errors[lane]) env.links[lane].add_error_word(now + 1_000 + 200 * lane, lane % 2 ? BCP_KIND_ERROR_B : BCP_KIND_ERROR_A);
    foreach (drops[lane]) if (drops[lane]) late_single(lane, now + 1_200 + 150 * lane, lane);
    start_traffic(30_000);
    env.wait_cycle(now + 1_000);
    expect_masks('0, '0, '0, "before the faults");
    env.wait_cycle(now + 15_000);
    expect_masks(timeouts, errors, drops, "in the run", 1);
    env.wait_cycle(now + 30_064);
    sb.finish_run();
    sb.check_run("faults");
    expect_masks(timeouts, errors, drops, "after the drain");
    if (sb.model.timeout_status != timeouts || sb.model.link_error_status != errors ||
        sb.model.drop_status != drops)
      bcp_error(name, "the model predicts other masks than planned");

    // RUN = 1 clears them, and a clean run leaves them clear
    sb.settings.link_timeout = 100;
    sb.load_settings();
    sb.start_run();
    expect_masks('0, '0, '0, "after RUN = 1");
    random_traffic(4_000);
    env.wait_cycles(64);
    sb.finish_run();
    sb.check_run("clean");
    expect_masks('0, '0, '0, "after a clean run");
  endtask
endclass

// Every counter read while a run goes on and after it. The first run brings
// every counter the model predicts above zero; the second, unscored, brings
// DELAY_OVERFLOWS and BUS_ERRORS.
class bcp_test_counters_all extends bcp_release_test;
  logic [31:0] during[BCP_COUNTERS];
  int unsigned samples;
  bit          sampling;
  bit          sampler_done;

  function new(bcp_env env);
    super.new(env, "counters_all");
    cycle_budget = 120_000;
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 12.0e6;
    env.gen.multiple_percent = 20;
    sb.model.model_sorter = 1;
  endfunction

  // every counter, again and again; none may fall
  task sample_counters();
    while (sampling) begin
      for (int i = 0; i < BCP_COUNTERS; i++) begin
        logic [31:0] value;
        bit slverr;
        env.read_reg(bcp_counter_addr(i), value, slverr);
        if (slverr) bcp_error(name, $sformatf("%s read with PSLVERR in the run", bcp_counter_name(i)));
        if (samples != 0 && value < during[i])
          bcp_error(name, $sformatf("%s fell from %0d to %0d in the run", bcp_counter_name(i),
                                    during[i], value));
        during[i] = value;
      end
      samples++;
      env.wait_cycles(400);
    end
    sampler_done = 1;
  endtask

  task start_sampling();
    samples = 0;
    sampling = 1;
    sampler_done = 0;
    fork
      sample_counters();
    join_none
  endtask

  task stop_sampling();
    sampling = 0;
    wait (sampler_done);
  endtask

  function void compare_final(logic [31:0] final_values[BCP_COUNTERS], string label);
    if (samples < 4) bcp_error(name, $sformatf("%s: only %0d samples in the run", label, samples));
    for (int i = 0; i < BCP_COUNTERS; i++)
      if (during[i] > final_values[i])
        bcp_error(name, $sformatf("%s: %s read %0d in the run and %0d after it", label,
                                  bcp_counter_name(i), during[i], final_values[i]));
  endfunction

  // ten singles on ten lanes inside one window, and a delayed opener D
  // earlier, so both windows are truncated
  function void crowd(longint unsigned cycle);
    longint unsigned stamp;
    stamp = (env.time_base + cycle) * BCP_FINE_PER_TICK - 3_000;
    for (int lane = 0; lane < 10; lane++) begin
      bcp_single_t single;
      single.time50 = 50'(stamp + 20 * lane);
      single.module_id = 5'(lane * 2);
      single.crystal = 8'($urandom_range(255, 0));
      single.energy = 12'(2000 + lane);
      env.links[lane * 2].add_word(cycle, bcp_single_word(single));
    end
    begin
      bcp_single_t opener;
      opener.time50 = 50'(stamp - 64'(sb.settings.delay_ofs) * 1024);
      opener.module_id = 5'd13;
      opener.crystal = 8'd77;
      opener.energy = 12'd2000;
      env.links[13].add_word(cycle - sb.settings.delay_ofs, bcp_single_word(opener));
    end
  endfunction

  // ten singles on one lane within 200 LSB overflow its sorter twice; the
  // lane is kept quiet around them so no later single turns late
  function void pile(int lane, longint unsigned cycle);
    longint unsigned stamp;
    env.links[lane].add_silence(cycle - 40, cycle + 40);
    stamp = (env.time_base + cycle) * BCP_FINE_PER_TICK - 2_000;
    for (int i = 0; i < 10; i++) begin
      bcp_single_t single;
      single.time50 = 50'(stamp + 20 * i);
      single.module_id = 5'(lane);
      single.crystal = 8'(i);
      single.energy = 12'd1900;
      env.links[lane].add_word(cycle, bcp_single_word(single));
    end
  endfunction

  task scored_phase();
    longint unsigned now;
    logic [31:0] final_values[BCP_COUNTERS];
    int lost;

    sb.settings.e_lo = 1400;
    sb.settings.e_hi = 2700;
    sb.settings.list_size = 1024;
    sb.allow_list_loss = 1;
    hist.enabled = 1;
    hist.separate = 1;
    hist.radial_bins = 200;
    hist.tof_bins = 8;
    hist.tof_bin_w = 60;
    hist.plane_per_ring_pair();

    // lanes 0 and 2 of every word one step from saturation, 1 and 3 at it
    env.dram.fill_word = 64'hFFFF_FFFE_FFFF_FFFE;
    lost = 0;
    foreach (env.links[i]) lost += env.links[i].lost_singles;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    start_sampling();
    start_traffic(18_000);
    for (int k = 0; k < 6; k++) crowd(now + 1_500 + 2_500 * k);
    pile(11, now + 2_700);
    late_single(3, now + 3_300, 40);
    late_single(17, now + 6_100, 41);
    env.wait_cycle(now + 8_000);
    sb.paused = 1;
    env.wait_cycle(now + 14_000);
    sb.paused = 0;
    env.wait_cycle(now + 18_064);
    stop_sampling();
    sb.finish_run();
    sb.check_run("every counter");
    env.dram.fill_word = '0;
    foreach (env.links[i]) lost -= env.links[i].lost_singles;
    if (lost != 0) bcp_error(name, $sformatf("%0d singles lost in full link buffers in the scored run", -lost));
    final_values = sb.counter_value;
    compare_final(final_values, "scored run");
    for (int i = 0; i < BCP_COUNTERS; i++)
      if (i != BCP_CNT_DELAY_OVERFLOWS && i != BCP_CNT_BUS_ERRORS && final_values[i] == 0)
        bcp_error(name, $sformatf("%s stayed at zero", bcp_counter_name(i)));
    for (int i = 0; i < BCP_COUNTERS; i++)
      bcp_info(name, $sformatf("%-18s %0d", bcp_counter_name(i), final_values[i]));
    bcp_info(name, $sformatf("scored run: %0d samples of every counter", samples));
    sb.settings.list_size = 4096;
    sb.allow_list_loss = 0;
  endtask

  // a 64 Mcps burst with a 2 us delay overfills the delay buffer, and reads
  // of part of the histogram fail
  task unscored_phase();
    longint unsigned now;
    logic [31:0] final_values[BCP_COUNTERS];
    logic [31:0] head;
    int unsigned read_errors;
    int unsigned write_errors;
    bit slverr;

    env.allow_lost_singles = 1;
    sb.settings.delay_ofs = 128;
    sb.settings.e_lo = 0;
    sb.settings.e_hi = 4095;
    hist.enabled = 1;
    sb.load_settings();
    env.dram.add_error_range(hist.base, hist.set_bytes() / 2);
    read_errors = env.dram.read_errors;
    write_errors = env.dram.write_errors;
    env.start_run();
    now = bcp_cycle();
    start_sampling();
    env.gen.singles_rate = 60.0e6;
    env.gen.random_percent = 100;
    env.gen.build_span(now + 100, now + 2_100);
    env.load_links();
    env.enable_links();
    while (bcp_cycle() < now + 4_000) begin
      env.wait_cycles(64);
      env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
      if (head != sb.tail) begin
        sb.tail = head;
        env.write_expect(BCP_REG_LIST_TAIL, head);
      end
    end
    stop_sampling();
    env.stop_run();
    env.wait_done(100_000);
    env.read_reg(BCP_REG_LIST_HEAD, head, slverr);
    sb.tail = head;
    env.write_expect(BCP_REG_LIST_TAIL, head);
    env.dram.clear_error_ranges();
    sb.read_counters();
    final_values = sb.counter_value;
    compare_final(final_values, "unscored run");
    if (final_values[BCP_CNT_SINGLES_IN] != final_values[BCP_CNT_ACCEPTED] +
        final_values[BCP_CNT_REJECTED] + final_values[BCP_CNT_DROPPED])
      bcp_error(name, $sformatf("SINGLES_IN %0d is not ACCEPTED %0d + REJECTED %0d + DROPPED %0d",
                                final_values[BCP_CNT_SINGLES_IN], final_values[BCP_CNT_ACCEPTED],
                                final_values[BCP_CNT_REJECTED], final_values[BCP_CNT_DROPPED]));
    if (final_values[BCP_CNT_DELAY_OVERFLOWS] == 0)
      bcp_error(name, "DELAY_OVERFLOWS stayed at zero in a 60 Mcps burst with a 2 us delay");
    if (final_values[BCP_CNT_BUS_ERRORS] != (env.dram.read_errors - read_errors) + (env.dram.write_errors - write_errors))
      bcp_error(name, $sformatf("BUS_ERRORS %0d, the DRAM gave %0d error responses",
                                final_values[BCP_CNT_BUS_ERRORS],
                                (env.dram.read_errors - read_errors) + (env.dram.write_errors - write_errors)));
    if (final_values[BCP_CNT_BUS_ERRORS] == 0) bcp_error(name, "no histogram read met the error range");
    bcp_info(name, $sformatf("unscored run: DELAY_OVERFLOWS %0d, BUS_ERRORS %0d, SINGLES_IN %0d",
                             final_values[BCP_CNT_DELAY_OVERFLOWS], final_values[BCP_CNT_BUS_ERRORS],
                             final_values[BCP_CNT_SINGLES_IN]));
    hist.enabled = 0;
    sb.settings.delay_ofs = 64;
  endtask

  // A train of 140 lone singles 600 LSB apart, all within D of the first, so
  // that no delayed window can be decided before the train has passed. The
  // last 12 find the delay buffer full.
  task delay_phase();
    bcp_case train;
    longint unsigned start;
    train = new("lone openers");
    train.settings["POLICY"] = "0";
    train.settings["DELAY_OFS"] = "128";
    train.settings["COINC_WIN"] = "262";
    train.settings["MIN_MOD_SEP"] = "6";
    train.settings["E_LO"] = "0";
    train.settings["E_HI"] = "4095";
    start = 64'd5000 << 10;
    for (int k = 0; k < 140; k++)
      train.add_single(2 + k / 2, k % 24, 50'(start + 600 * k), (13 * k) % 256, 1000 + k);
    for (int beat = 0; beat < 4; beat++)
      for (int lane = 0; lane < BCP_LANES; lane++)
        train.add_heartbeat(500 + 16 * beat, lane, 50'(start + ((400 + 16 * beat) << 10)));
    train.stop_offset = 600;

    hist.enabled = 0;
    sb.model.model_delay_buffer = 1;
    play_case(train, 0);
    sb.model.model_delay_buffer = 0;
    if (sb.model.counter[BCP_CNT_DELAY_OVERFLOWS] != 12)
      bcp_error(name, $sformatf("model has %0d delay overflows, the train makes 12",
                                sb.model.counter[BCP_CNT_DELAY_OVERFLOWS]));
    bcp_info(name, $sformatf("delay phase: DELAY_OVERFLOWS %0d", sb.counter_value[BCP_CNT_DELAY_OVERFLOWS]));
  endtask

  task body();
    scored_phase();
    delay_phase();
    unscored_phase();
  endtask
endclass

// A reset in mid-traffic with every port busy, an access on every port in
// the first cycle after it, then a run scored in full.
class bcp_test_reset_all_ports extends bcp_release_test;
  bcp_axi_counter axi;

  function new(bcp_env env);
    super.new(env, "reset_all_ports");
    cycle_budget = 120_000;
    axi = new(env.dram.vif);
  endfunction

  function void configure();
    random_time_base();
    env.gen.singles_rate = 16.0e6;
    env.allow_lost_singles = 1;
  endfunction

  // what the block drives while rst_n is low
  function void check_quiet(string label);
    if (env.bus.cb.tready !== '0)
      bcp_error(name, $sformatf("%s: s_axis_tready %h in reset", label, env.bus.cb.tready));
    if (env.dram.vif.cb.awvalid !== 1'b0 || env.dram.vif.cb.wvalid !== 1'b0 ||
        env.dram.vif.cb.arvalid !== 1'b0 || env.dram.vif.cb.bready !== 1'b0 ||
        env.dram.vif.cb.rready !== 1'b0)
      bcp_error(name, $sformatf("%s: AXI valid or ready from the block in reset", label));
    if (env.apb.vif.cb.pready !== 1'b0) bcp_error(name, $sformatf("%s: PREADY in reset", label));
  endfunction

  task body();
    longint unsigned now;
    longint unsigned release_cycle;
    longint unsigned completed;
    bit slverr;
    bit write_done;
    logic [BCP_LANES-1:0] offered;
    logic [BCP_LANES-1:0] ready;
    int unsigned waited;

    fork
      axi.run();
    join_none
    hist.enabled = 1;
    hist.separate = 1;
    sb.load_settings();
    sb.start_run();
    now = bcp_cycle();
    env.gate.add_pulses(0, now + 500, 700, 200, 12);
    env.gen.build_span(now + 1, now + 9_000);
    env.load_links();
    env.enable_links();

    // list bursts, histogram reads and writes in flight, W inside a burst
    env.wait_cycle(now + 3_000);
    waited = 0;
    while (!(axi.all_in_flight() && axi.w_open) && waited < 4_000) begin
      @(env.sys.cb);
      waited++;
    end
    if (!axi.all_in_flight())
      bcp_error(name, $sformatf("AXI never had list, histogram write and read in flight (%0d/%0d %0d/%0d %0d/%0d)",
                                axi.aw[0], axi.b[0], axi.aw[1], axi.b[1], axi.ar, axi.r));
    bcp_info(name, $sformatf("before reset: at most %0d reads, %0d histogram writes, %0d list bursts in flight",
                             axi.most_reads, axi.most_hist_writes, axi.most_list_bursts));
    bcp_info(name, $sformatf("reset with %0d list bursts, %0d histogram writes and %0d reads in flight%s",
                             axi.aw[0] - axi.b[0], axi.aw[1] - axi.b[1], axi.ar - axi.r,
                             bcp_note(axi.w_open, "inside a W burst")));
    sb.stop_service();

    // an APB write of LINK_TIMEOUT in its access phase when rst_n falls
    @(env.apb.vif.cb);
    env.apb.vif.cb.psel <= 1'b1;
    env.apb.vif.cb.penable <= 1'b0;
    env.apb.vif.cb.pwrite <= 1'b1;
    env.apb.vif.cb.paddr <= BCP_REG_LINK_TIMEOUT;
    env.apb.vif.cb.pwdata <= 32'd7;
    @(env.apb.vif.cb);
    env.apb.vif.cb.penable <= 1'b1;
    env.sys.cb.rst_n <= 1'b0;
    env.monitor.stop_run(bcp_cycle(), 1);
    env.running = 0;
    env.gate.set_level(bcp_cycle() + 2, 1, 1'b1);
    env.gate.set_level(bcp_cycle() + 5, 1, 1'b0);
    foreach (env.links[i])
      env.links[i].add_word(bcp_cycle() + 6, bcp_heartbeat_word(50'((env.time_base + bcp_cycle()) << 10)));

    for (int cycle = 0; cycle < 7; cycle++) begin
      @(env.sys.cb);
      check_quiet($sformatf("cycle %0d of reset", cycle));
      if (cycle == 2) begin
        env.apb.vif.cb.psel <= 1'b0;
        env.apb.vif.cb.penable <= 1'b0;
      end
      // The DRAM model samples rst_n at edges, so it would raise its readies
      // only after the first edge out of reset. They are raised here for it
      // instead, with stalls off so that the model drives the same levels.
      if (cycle == 5) begin
        env.dram.ready_stall_percent = 0;
        env.dram.vif.cb.awready <= 1'b1;
        env.dram.vif.cb.wready <= 1'b1;
        env.dram.vif.cb.arready <= 1'b1;
      end
    end
    sb.forget_state();

    // the write's setup phase falls in the first cycle after reset
    completed = 0;
    write_done = 0;
    fork
      begin
        env.apb.write(BCP_REG_LIST_IRQ_LEVEL, 32'h180, slverr);
        completed = env.apb.last_cycle;
        write_done = 1;
      end
    join_none
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b1;
    @(env.sys.cb);
    release_cycle = bcp_cycle();
    env.reset_release_cycle = release_cycle;
    offered = env.bus.cb.tvalid;
    ready = env.bus.cb.tready;
    if (offered == 0) bcp_error(name, "no link word offered in the first cycle after reset");
    if ((offered & ~ready) != 0)
      bcp_error(name, $sformatf("lanes %h offered in the first cycle after reset, ready %h", offered, ready));
    if (!env.dram.vif.awready || !env.dram.vif.wready || !env.dram.vif.arready)
      bcp_error(name, "the DRAM model was not ready in the first cycle after reset");
    if (env.dram.vif.bvalid || env.dram.vif.rvalid)
      bcp_error(name, "a response from before the reset reached the block");
    if (env.dram.vif.cb.awvalid || env.dram.vif.cb.wvalid || env.dram.vif.cb.arvalid)
      bcp_error(name, "AXI valid from an idle block in the first cycle after reset");
    wait (write_done);
    env.dram.ready_stall_percent = 30;
    if (completed != release_cycle + 1 || slverr)
      bcp_error(name, $sformatf("the write set up at cycle %0d completed at cycle %0d%s", release_cycle,
                                completed, bcp_note(slverr, "PSLVERR")));

    // register state after reset
    env.read_expect(BCP_REG_LIST_IRQ_LEVEL, 32'h180);
    env.read_expect(BCP_REG_LINK_TIMEOUT, 32'd100);
    env.read_expect(BCP_REG_STATUS, 32'd0);
    env.read_expect(BCP_REG_IRQ_STATUS, 32'd0);
    env.read_expect(BCP_REG_CONFIG, 32'h1);
    env.read_expect(BCP_REG_LIST_HEAD, 32'd0);
    env.read_expect(BCP_REG_LIST_TAIL, 32'd0);
    for (int i = 0; i < BCP_COUNTERS; i++) env.read_expect(bcp_counter_addr(i), 32'd0);
    env.write_expect(BCP_REG_LIST_IRQ_LEVEL, 32'h0);
    if (env.sys.cb.irq !== 1'b0) bcp_error(name, "irq high after reset");

    // a normal run with the histogram and gate edges
    env.wait_cycles(200);
    sb.load_settings();
    sb.start_run();
    env.gate.add_pulses(2, bcp_cycle() + 500, 1_500, 400, 4);
    random_traffic(8_000);
    env.wait_cycles(64);
    sb.finish_run();
    bcp_info(name, $sformatf("after reset: at most %0d reads, %0d histogram writes, %0d list bursts in flight",
                             axi.most_reads, axi.most_hist_writes, axi.most_list_bursts));
    sb.check_run("after reset");
    hist.enabled = 0;
  endtask
endclass

// Two long runs at 48 Mcps served as software would, scored on counters,
// conservation and the histogram built from the list words, then a 64 Mcps
// burst scored in full by the model. The runs go through the APB driver
// alone, since a run record of millions of transfers would cost more than
// the rest of the test.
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
  longint unsigned burst_end[BCP_LANES];
  int              failed_targets;
  bit              correlated_only;
  int              energy_low = 1566;
  int              energy_high = 2544;

  // figures of the correlated run
  real             offered_increments;
  longint unsigned held_cycles;
  int unsigned     correlated_lost;

  protected bit servicing;
  protected bit service_done;

  function new(bcp_env env, string name = "stress48");
    super.new(env, name);
    cycle_budget = 6_000_000;
    void'($value$plusargs("STRESS_SINGLES=%d", target_singles));
    correlated_only = $test$plusargs("STRESS_CORRELATED_ONLY");
  endfunction

  function void configure();
    random_time_base();
    env.monitor.keep_all = 0;
    env.gen.keep_events = 0;
    sb.settings.list_size = 32768;
    sb.model.model_sorter = 1;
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

  function void random_calibration_narrow();
    for (int crystal = 0; crystal < 24 * 256; crystal++)
      sb.settings.calibration[crystal] = {10'($urandom_range(400, 0) - 200),
                                          16'($urandom_range(16'h4400, 16'h3C00))};
  endfunction

  // software on the ring, taking the words straight from the DRAM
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

  task light_start();
    bit slverr;
    events.delete();
    mark_words = 0;
    gate_words = 0;
    loss_words = 0;
    ring_tail = sb.tail;
    env.write_reg(BCP_REG_RUN, 1, slverr);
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
    env.write_reg(BCP_REG_RUN, 0, slverr);
    limit = bcp_cycle() + 400_000;
    do begin
      sleep(256);
      env.read_reg(BCP_REG_STATUS, status, slverr);
      if (bcp_cycle() > limit) bcp_fail("no DONE after a stress run");
    end while (status[2:0] != 3'b100);
    servicing = 0;
    wait (service_done);
    take_ring();
    sb.tail = ring_tail;
    sb.read_counters();
  endtask

  // The lanes alone through the model, for the sorter overflows and drops of
  // a run too long to predict in full. The transfers are freed afterwards.
  function void check_lanes(string label);
    bcp_run_record run;
    run = env.last_run();
    if (run == null || !run.stopped) begin
      bcp_error(name, $sformatf("%s: no finished run to check", label));
      return;
    end
    sb.settings.apply(sb.model);
    sb.model.set_run(run.xfers, run.start_cycle, run.stop_cycle);
    run.xfers.delete();
    sb.model.leave_at.delete();
    sb.model.clear_results();
    sb.model.run_lanes();
    if (sb.model.undetermined_words != 0 || sb.model.ambiguous_timeouts != 0)
      bcp_error(name, $sformatf("%s: %0d words near the range limit and %0d near a timeout; the lanes cannot be predicted",
                                label, sb.model.undetermined_words, sb.model.ambiguous_timeouts));
    foreach (sb.counter_value[i])
      if (i inside {BCP_CNT_SINGLES_IN, BCP_CNT_DROPPED, BCP_CNT_SORTER_OVERFLOWS} &&
          sb.counter_value[i] != sb.model.counter[i])
        bcp_error(name, $sformatf("%s: %s %0d, expected %0d", label, bcp_counter_name(i),
                                  sb.counter_value[i], sb.model.counter[i]));
    $display("STRESS %s lanes: %0d transfers, model SORTER_OVERFLOWS %0d, DROPPED %0d", label,
             sb.model.xfers.size(), sb.model.counter[BCP_CNT_SORTER_OVERFLOWS],
             sb.model.counter[BCP_CNT_DROPPED]);
    sb.model.xfers.delete();
    sb.model.clear_results();
  endfunction

  // A few modules lifted to burst_module_rate for part of a chunk. A burst
  // that would overlap an earlier one of its module starts where that one
  // ends, because two at once would lift the module above burst_module_rate.
  function void plan_bursts(longint unsigned from, real module_rate);
    repeat ($urandom_range(3, 1)) begin
      longint unsigned first;
      longint unsigned last;
      int module_id;
      first = from + $urandom_range(int'(chunk_cycles) - 2_000, 0);
      module_id = $urandom_range(23, 0);
      last = first + $urandom_range(6_000, 1_000);
      if (first < burst_end[module_id]) begin
        last += burst_end[module_id] - first;
        first = burst_end[module_id];
      end
      burst_end[module_id] = last;
      env.gen.add_burst(module_id, first, last, burst_module_rate - module_rate);
      burst_count++;
    end
  endfunction

  // Poisson traffic in chunks, each built while the links play the one
  // before; the energy window is applied here to know each module's rate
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
    env.wait_links_idle(100_000);
  endtask

  function void check_counters(string label, int unsigned lost);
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
    if (sb.counter_value[BCP_CNT_BUS_ERRORS] != 0 || sb.counter_value[BCP_CNT_DELAY_OVERFLOWS] != 0)
      bcp_error(name, $sformatf("%s: BUS_ERRORS %0d, DELAY_OVERFLOWS %0d", label,
                                sb.counter_value[BCP_CNT_BUS_ERRORS],
                                sb.counter_value[BCP_CNT_DELAY_OVERFLOWS]));
    if (sb.counter_value[BCP_CNT_PROMPTS] == 0 || sb.counter_value[BCP_CNT_DELAYS] == 0)
      bcp_error(name, $sformatf("%s: PROMPTS %0d, DELAYS %0d", label,
                                sb.counter_value[BCP_CNT_PROMPTS], sb.counter_value[BCP_CNT_DELAYS]));
  endfunction

  // the list against the counters and the histogram against the list
  function void check_list_and_hist(string label);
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
    hist.apply(events);
    if (sb.counter_value[BCP_CNT_OUT_OF_RANGE] != hist.out_of_range)
      bcp_error(name, $sformatf("%s: OUT_OF_RANGE %0d, the list gives %0d", label,
                                sb.counter_value[BCP_CNT_OUT_OF_RANGE], hist.out_of_range));
    if (sb.counter_value[BCP_CNT_SATURATED] != hist.saturated)
      bcp_error(name, $sformatf("%s: SATURATED %0d, the list gives %0d", label,
                                sb.counter_value[BCP_CNT_SATURATED], hist.saturated));
  endfunction

  // first and last histogram write the DRAM took, from the beat log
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

  function void singles_target(string label, real aggregate);
    target({"singles, ", label}, sum(generated) >= 2_000_000 && aggregate >= 48.0e6,
           $sformatf("%0d at %0.1f Mcps, target 2000000 at 48 Mcps", sum(generated), aggregate * 1.0e-6));
  endfunction

  // Trues, scatters, multiples and lone singles, with modules bursting to
  // 4 Mcps. The window of 1566 to 2544 keeps about four fifths of the singles.
  virtual task correlated_run();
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
    longint unsigned stalls;

    random_calibration_narrow();
    sb.settings.e_lo = energy_low;
    sb.settings.e_hi = energy_high;
    hist.enabled = 1;
    hist.separate = 1;
    hist.plane_per_ring_pair();
    env.gen.singles_rate = 48.0e6;
    env.gen.random_percent = 88;
    env.gen.scatter_percent = 15;
    env.gen.multiple_percent = 5;
    env.gen.compton_percent = 20;
    sb.load_settings();
    lost_before = link_losses();
    first_beat = env.dram.beats.size();
    stalls = bcp_monitor_pkg::coinc_stall_cycles;

    light_start();
    traffic(target_singles, 1);
    light_finish();
    stalls = bcp_monitor_pkg::coinc_stall_cycles - stalls;
    env.read_reg(BCP_REG_DROP_STATUS, drop_status, slverr);
    lost = link_losses() - lost_before;
    check_lanes("correlated");
    check_counters("correlated", lost);
    check_list_and_hist("correlated");
    sb.hist.check();

    span_s = seconds(span_last - span_first);
    aggregate = real'(sum(generated)) / span_s;
    increments = hist.binned_prompts + hist.binned_delays - hist.saturated;
    offered = real'(increments + hist.saturated) / span_s;
    hist_span(first_beat, hist_first, hist_last);
    sustained = hist_last > hist_first ? real'(increments) / seconds(hist_last - hist_first) : 0.0;
    $display("STRESS correlated: %0d singles in %0.3f ms, %0d bursts to %0.1f Mcps a module, ACCEPTED %0d, REJECTED %0d, PROMPTS %0d, DELAYS %0d, OUT_OF_RANGE %0d, %0d list words",
             sum(generated), span_s * 1.0e3, burst_count, burst_module_rate * 1.0e-6,
             sb.counter_value[BCP_CNT_ACCEPTED], sb.counter_value[BCP_CNT_REJECTED],
             sb.counter_value[BCP_CNT_PROMPTS], sb.counter_value[BCP_CNT_DELAYS],
             sb.counter_value[BCP_CNT_OUT_OF_RANGE], events.size() + mark_words);

    singles_target("correlated run", aggregate);
    target("(a) no single lost", lost == 0 && sb.counter_value[BCP_CNT_DROPPED] == 0 &&
           sb.counter_value[BCP_CNT_SORTER_OVERFLOWS] == 0 && drop_status == 0,
           $sformatf("link buffer overflows %0d, DROPPED %0d, SORTER_OVERFLOWS %0d, DROP_STATUS %06h",
                     lost, sb.counter_value[BCP_CNT_DROPPED],
                     sb.counter_value[BCP_CNT_SORTER_OVERFLOWS], drop_status));
    target("(b) histogram increments", offered >= 8.0e6 && sustained >= 8.0e6,
           $sformatf("offered %0.2f M/s, sustained %0.2f M/s, target 8 M/s", offered * 1.0e-6,
                     sustained * 1.0e-6));
    target("(b) coincidence stall cycles", stalls == 0,
           $sformatf("%0d cycles with an event word held by the LOR and histogram path, target 0; largest link buffer fill %0d of %0d",
                     stalls, largest_fill(), env.links[0].depth));
    offered_increments = offered;
    held_cycles = stalls;
    correlated_lost = lost;
  endtask

  // lone singles only, with neither list nor histogram, for the delayed
  // count; the rate sits a little above 48 Mcps so that a Poisson draw does
  // not fall below it
  task uncorrelated_run();
    int unsigned lost_before;
    real span_s;
    real tau;
    real expected;
    real deviation;
    real pair_sum;
    int unsigned lost;

    hist.enabled = 0;
    sb.settings.list_en = 0;
    sb.settings.policy = 0;
    env.gen.singles_rate = 48.4e6;
    env.gen.random_percent = 100;
    sb.load_settings();
    lost_before = link_losses();
    light_start();
    traffic(target_singles, 0);
    light_finish();
    lost = link_losses() - lost_before;
    check_lanes("uncorrelated");
    check_counters("uncorrelated", lost);
    if (events.size() != 0 || mark_words != 0)
      bcp_error(name, $sformatf("%0d list words with LIST_EN = 0", events.size() + mark_words));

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
    $display("STRESS uncorrelated: %0d singles in %0.3f ms, ACCEPTED %0d, PROMPTS %0d, DELAYS %0d, tau %0.3f ns, link buffer overflows %0d",
             sum(generated), span_s * 1.0e3, sb.counter_value[BCP_CNT_ACCEPTED],
             sb.counter_value[BCP_CNT_PROMPTS], sb.counter_value[BCP_CNT_DELAYS], tau * 1.0e9, lost);
    singles_target("uncorrelated run", real'(sum(generated)) / span_s);
    target("(c) delayed count", deviation <= 0.05 && deviation >= -0.05 && lost == 0,
           $sformatf("DELAYS %0d, 2 tau sum(S_i S_j) T = %0.0f, off by %0.2f %%, target 5 %%",
                     sb.counter_value[BCP_CNT_DELAYS], expected, deviation * 100.0));
    sb.settings.list_en = 1;
  endtask

  // ACCEPTED sampled through the burst gives the rate at which singles enter
  // the coincidence unit, where each opens one prompt and one delayed window
  task burst_run();
    longint unsigned now;
    longint unsigned burst_first;
    longint unsigned burst_last;
    longint unsigned sample_cycle[$];
    logic [31:0] sample_value[$];
    int unsigned lost_before;
    int unsigned lost;
    int unsigned offered;
    real offered_rate;
    real decision_rate;
    longint unsigned window_first;
    longint unsigned window_last;

    sb.settings.e_lo = 0;
    sb.settings.e_hi = 4095;
    hist.enabled = 0;
    env.allow_lost_singles = 1;
    env.monitor.keep_all = 0;
    env.gen.random_percent = 20;
    env.gen.singles_rate = 64.0e6;
    sb.load_settings();
    lost_before = link_losses();
    sb.start_run();
    now = bcp_cycle();
    burst_first = now + 300;
    burst_last = burst_first + 8_000;
    env.gen.build_span(burst_first, burst_last);
    window_first = burst_first + 1_500;
    window_last = burst_last - 300;
    offered = 0;
    foreach (env.gen.singles[m])
      foreach (env.gen.singles[m][i])
        if (longint'(env.gen.singles[m][i].time50 >> 10) >= longint'(env.time_base + window_first) &&
            longint'(env.gen.singles[m][i].time50 >> 10) < longint'(env.time_base + window_last))
          offered++;
    env.load_links();
    env.enable_links();
    sleep_until(window_first);
    while (bcp_cycle() < window_last) begin
      logic [31:0] value;
      bit slverr;
      env.read_reg(BCP_REG_ACCEPTED, value, slverr);
      sample_cycle.push_back(env.apb.last_cycle);
      sample_value.push_back(value);
      sleep(400);
    end
    sleep_until(burst_last + 64);
    env.wait_links_idle(100_000);
    sb.finish_run();
    sb.check_run("64 Mcps burst");
    lost = link_losses() - lost_before;

    offered_rate = real'(offered) / seconds(window_last - window_first);
    decision_rate = real'(sample_value[sample_value.size() - 1] - sample_value[0]) /
        seconds(sample_cycle[sample_cycle.size() - 1] - sample_cycle[0]);
    $display("STRESS burst: %0d singles at %0.1f Mcps for %0d cycles, %0d lost at the link buffers, DELAY_OVERFLOWS %0d",
             sb.counter_value[BCP_CNT_SINGLES_IN] + lost, offered_rate * 1.0e-6, burst_last - burst_first,
             lost, sb.counter_value[BCP_CNT_DELAY_OVERFLOWS]);
    // The burst lies above the 48 Mcps that must be sustained, so its rate
    // and losses are printed as a figure and do not count as a target.
    $display("FIGURE (d) decisions at a 64 Mcps burst: %0.1f M prompt and %0.1f M delayed decisions/s for %0.1f Mcps offered, %0d singles lost, DELAY_OVERFLOWS %0d",
             decision_rate * 1.0e-6, decision_rate * 1.0e-6, offered_rate * 1.0e-6, lost,
             sb.counter_value[BCP_CNT_DELAY_OVERFLOWS]);
  endtask

  task body();
    correlated_run();
    if (!correlated_only) begin
      uncorrelated_run();
      burst_run();
    end
    if (failed_targets != 0) bcp_error(name, $sformatf("%0d targets missed", failed_targets));
  endtask
endclass

// The traffic and checks of stress48 with the reset energy window, so that
// every single is accepted. The randoms alone then load the histogram path to
// its capacity, so the coincidence unit is held and the links lose singles.
class bcp_test_stress48_open_window extends bcp_test_stress48;
  function new(bcp_env env);
    super.new(env, "stress48_open_window");
    energy_low = 0;
    energy_high = 4095;
  endfunction

  task correlated_run();
    super.correlated_run();
    $display("FIGURE open energy window %0d to %0d, %0.1f %% of %0d singles inside: %0.2f M increments/s offered, coincidence unit held %0d cycles by the LOR and histogram path, %0d singles lost at the link buffers, DROPPED %0d, SORTER_OVERFLOWS %0d",
             energy_low, energy_high, 100.0 * real'(sum(accepted)) / real'(sum(generated)),
             sum(generated), offered_increments * 1.0e-6, held_cycles, correlated_lost,
             sb.counter_value[BCP_CNT_DROPPED], sb.counter_value[BCP_CNT_SORTER_OVERFLOWS]);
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
    "gate_drain": begin
      bcp_test_gate_drain test = new(env);
      return test;
    end
    "gate_drain_sweep": begin
      bcp_test_gate_drain_sweep test = new(env);
      return test;
    end
    "gate_toggle_drain": begin
      bcp_test_gate_toggle_drain test = new(env);
      return test;
    end
    "irq_sources": begin
      bcp_test_irq_sources test = new(env);
      return test;
    end
    "status_masks": begin
      bcp_test_status_masks test = new(env);
      return test;
    end
    "counters_all": begin
      bcp_test_counters_all test = new(env);
      return test;
    end
    "reset_all_ports": begin
      bcp_test_reset_all_ports test = new(env);
      return test;
    end
    "stress48": begin
      bcp_test_stress48 test = new(env);
      return test;
    end
    "stress48_open_window": begin
      bcp_test_stress48_open_window test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
