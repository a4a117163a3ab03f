// Runs in which the coincidence unit has long been idle when RUN = 0 takes
// effect, with a gate word waiting in the list FIFO and a change of a second
// input sampled near the edge E of RUN = 0. Lane 0 seeds the run with one
// heartbeat and then sends only stale ones, and every other lane sends
// heartbeats 2^25 LSB ahead of the run clock, which are range errors, so all
// lanes time out well before E. The final burst must wait for the gate word of
// a change sampled at E, so the run has exactly one short burst, its last.
class bcp_flush_test extends bcp_release_test;
  localparam longint unsigned START_LEAD = 48;
  localparam longint unsigned RUN_CYCLES = 2_000;
  localparam longint unsigned SEED_LAG = 20;
  localparam longint unsigned STALE_PERIOD = 16;
  localparam longint unsigned QUIET_AFTER_START = 8;
  localparam longint unsigned STATUS_BEFORE_STOP = 60;
  localparam longint AHEAD = 64'd1 << 25;
  localparam int PAIR_LANE = 12;
  localparam int PAIRS = 3;

  // an APB write called just after edge n completes at edge n + 3
  localparam longint unsigned WRITE_EDGES = 3;

  bit level[4];

  function new(bcp_env env, string name);
    super.new(env, name);
  endfunction

  function void configure();
    random_time_base();
    env.links[0].heartbeats_on = 0;
    for (int lane = 1; lane < BCP_LANES; lane++) env.links[lane].add_clock_jump(0, AHEAD);
    sb.settings.link_timeout = 20;
    sb.settings.list_en = 1;
    hist.enabled = 1;
  endfunction

  function string edge_name(int offset);
    if (offset == 0) return "E";
    return $sformatf("E %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  function int unsigned beats_to_boundary(logic [31:0] addr);
    return (128 - int'(addr[6:0])) / 8;
  endfunction

  function bit is_gate(logic [63:0] word, int index, bit value);
    return word[63:61] == 3'b101 && int'(word[41:40]) == index && word[42] == value;
  endfunction

  // lanes 0 and 12 give prompt pairs that close with their lanes' timeouts
  function void add_pairs(longint unsigned start, logic [49:0] seed);
    for (int k = 0; k < PAIRS; k++) begin
      bcp_single_t single;
      longint unsigned stamp;
      stamp = longint'(seed) + 4_096 + 20_000 * k;
      single.module_id = 5'd0;
      single.crystal = 8'(16 * k + 5);
      single.energy = 12'(450 + 40 * k);
      single.time50 = 50'(stamp);
      env.links[0].add_word(start + 40 + 20 * k, bcp_single_word(single));
      single.module_id = 5'(PAIR_LANE);
      single.crystal = 8'(16 * k + 9);
      single.energy = 12'(520 + 30 * k);
      single.time50 = 50'(stamp + 150);
      env.links[PAIR_LANE].add_word(start + 40 + 20 * k, bcp_single_word(single));
    end
  endfunction

  // One run. Input 1 changes so that it is sampled at S + 1, input 2 so that
  // it is sampled at E + offset. The ring starts on a 128-byte boundary.
  task flush_run(int offset, bit with_pairs, string label);
    longint unsigned planned_start;
    longint unsigned planned_stop;
    longint unsigned start;
    longint unsigned stop;
    longint unsigned edge_cycle;
    logic [49:0] seed;
    longint unsigned latest;
    logic [31:0] value;
    bcp_dram_request_t bursts[$];
    int short_count;
    int short_at;
    int input1_words;
    int input2_words;
    int input1_final;
    int input2_final;
    int expected2;

    sb.tail = 32'((((sb.tail + 127) / 128) * 128) % sb.settings.list_size);
    sb.write(BCP_REG_LIST_TAIL, sb.tail);
    sb.load_settings();

    // plan the run
    env.links[0].enabled = 1;
    for (int lane = 1; lane < BCP_LANES; lane++) env.links[lane].enabled = 0;
    planned_start = bcp_cycle() + START_LEAD;
    planned_stop = planned_start + RUN_CYCLES;
    level[1] = !level[1];
    level[2] = !level[2];
    env.gate.set_level(planned_start, 1, level[1]);
    env.gate.set_level(64'(longint'(planned_stop) + offset - 1), 2, level[2]);
    seed = 50'((env.time_base + planned_start - SEED_LAG) << 10);
    env.links[0].add_word(planned_start, bcp_heartbeat_word(seed));
    for (longint unsigned cycle = planned_start + STALE_PERIOD; cycle < planned_stop + 64;
         cycle += STALE_PERIOD)
      env.links[0].add_word(cycle, bcp_heartbeat_word(seed - 50'd1024));
    if (with_pairs) add_pairs(planned_start, seed);

    // RUN = 1 with only lane 0 offering
    sleep_until(planned_start - WRITE_EDGES);
    sb.start_run();
    start = env.apb.last_cycle;
    if (start != planned_start)
      bcp_error(name, $sformatf("%s: RUN = 1 took effect at %0d, planned for %0d", label, start,
                                planned_start));
    sleep_until(planned_start + QUIET_AFTER_START);
    for (int lane = 1; lane < BCP_LANES; lane++) env.links[lane].enabled = 1;

    // every lane has timed out, so the coincidence unit is idle
    sleep_until(planned_stop - STATUS_BEFORE_STOP);
    sb.read(BCP_REG_TIMEOUT_STATUS, value);
    if (value != 32'h00FF_FFFF)
      bcp_error(name, $sformatf("%s: TIMEOUT_STATUS %h %0d cycles before RUN = 0, every lane should have timed out",
                                label, value, STATUS_BEFORE_STOP));

    sleep_until(planned_stop - WRITE_EDGES);
    env.stop_run();
    stop = env.apb.last_cycle;
    if (stop != planned_stop)
      bcp_error(name, $sformatf("%s: RUN = 0 took effect at %0d, planned for %0d", label, stop,
                                planned_stop));
    env.wait_done(20_000, 4);
    sb.finish_drained();

    // The scoreboard limits a gate word's time by the times sent up to its
    // edge, but the change at S + 1 comes before the stream has a bound and
    // is stamped with the first bound, so input 1 is checked here.
    sb.gate_inputs_unchecked = 4'b0010;
    sb.check_run(label);
    sb.gate_inputs_unchecked = '0;
    latest = with_pairs ? longint'(seed) + 4_096 + 20_000 * (PAIRS - 1) + 150 : longint'(seed);
    if (sb.unchecked_gates.size() != 1 || !is_gate(sb.unchecked_gates[0], 1, level[1]))
      bcp_error(name, $sformatf("%s: %0d gate words of input 1, expected one to %0d", label,
                                sb.unchecked_gates.size(), level[1]));
    else if (sb.unchecked_gates[0][39:0] + 40'd1 < 40'(seed >> 10) ||
             sb.unchecked_gates[0][39:0] > 40'(latest >> 10))
      bcp_error(name, $sformatf("%s: %s lies outside the first stream bound's range, coarse %0d to %0d",
                                label, bcp_word_text(sb.unchecked_gates[0]), (seed >> 10) - 1,
                                latest >> 10));

    edge_cycle = env.gate.edges[env.gate.edges.size() - 1].cycle;
    if (env.gate.edges[env.gate.edges.size() - 1].index != 2 ||
        longint'(edge_cycle) + 1 - longint'(stop) != offset)
      bcp_error(name, $sformatf("%s: input 2 was sampled at %s", label,
                                edge_name(int'(longint'(edge_cycle) + 1 - longint'(stop)))));
    expected2 = bcp_gate_edge_recorded(edge_cycle, start, stop) ? 1 : 0;
    if (!with_pairs && sb.event_words != 0)
      bcp_error(name, $sformatf("%s: %0d event words in a run without pairs", label, sb.event_words));
    if (with_pairs && sb.event_words != PAIRS)
      bcp_error(name, $sformatf("%s: %0d event words, expected %0d", label, sb.event_words, PAIRS));

    // the bursts of the run
    foreach (env.dram.list_requests[i])
      if (env.dram.list_requests[i].first_cycle > start) bursts.push_back(env.dram.list_requests[i]);
    if (bursts.size() == 0) begin
      bcp_error(name, $sformatf("%s: no list burst", label));
      return;
    end
    short_count = 0;
    short_at = -1;
    input1_words = 0;
    input2_words = 0;
    input1_final = 0;
    input2_final = 0;
    foreach (bursts[b]) begin
      if (bursts[b].len + 1 < beats_to_boundary(bursts[b].addr)) begin
        short_count++;
        short_at = b;
      end
      for (int unsigned beat = 0; beat <= bursts[b].len; beat++) begin
        logic [63:0] word;
        word = env.dram.peek(64'(bursts[b].addr) + 8 * beat);
        if (is_gate(word, 1, level[1])) begin
          input1_words++;
          if (b == bursts.size() - 1) input1_final++;
        end
        if (word[63:61] == 3'b101 && word[41:40] == 2'd2) begin
          input2_words++;
          if (b == bursts.size() - 1 && word[42] == level[2]) input2_final++;
        end
      end
      bcp_info(name, $sformatf("%s: burst of %0d beats at %h, first seen %0d cycles after E", label,
                               bursts[b].len + 1, bursts[b].addr,
                               longint'(bursts[b].first_cycle) - longint'(stop)), 2);
    end
    if (short_count != 1)
      bcp_error(name, $sformatf("%s: %0d short list bursts, expected exactly one", label, short_count));
    else if (short_at != bursts.size() - 1)
      bcp_error(name, $sformatf("%s: the short burst is burst %0d of %0d, not the last", label,
                                short_at + 1, bursts.size()));
    if (input1_words != 1 || input1_final != 1)
      bcp_error(name, $sformatf("%s: %0d gate words of input 1 in the run, %0d in the final burst, expected one there",
                                label, input1_words, input1_final));
    if (input2_words != expected2 || input2_final != expected2)
      bcp_error(name, $sformatf("%s: %0d gate words of input 2 in the run, %0d in the final burst, expected %0d",
                                label, input2_words, input2_final, expected2));
    bcp_info(name, $sformatf("%s: %0d list bursts, the last of %0d beats first seen %0d cycles after E, %0d words, seed at coarse %0d",
                             label, bursts.size(), bursts[bursts.size()-1].len + 1,
                             longint'(bursts[bursts.size()-1].first_cycle) - longint'(stop),
                             sb.observed.size(), seed >> 10));
    foreach (sb.unchecked_gates[i]) bcp_info(name, $sformatf("%s: %s", label, bcp_word_text(sb.unchecked_gates[i])));
  endtask
endclass

class bcp_test_gate_flush_final_burst extends bcp_flush_test;
  function new(bcp_env env);
    super.new(env, "gate_flush_final_burst");
    cycle_budget = 60_000;
  endfunction

  task body();
    flush_run(0, 0, "change sampled at E");
  endtask
endclass

// The change of input 2 over every sample edge from E - 6 to E + 6, with
// prompt pairs in the list at two of them. A last run finds any word that a
// change in the drain before it left behind.
class bcp_test_gate_flush_sweep extends bcp_flush_test;
  localparam int SWEEP = 6;

  function new(bcp_env env);
    super.new(env, "gate_flush_sweep");
    cycle_budget = 150_000;
  endfunction

  task body();
    for (int offset = -SWEEP; offset <= SWEEP; offset++)
      flush_run(offset, offset == 0 || offset == 1, {"change sampled at ", edge_name(offset)});
    flush_run(-SWEEP, 0, "run after the sweep");
  endtask
endclass

function automatic bcp_base_test bcp_create_flush_test(string name, bcp_env env);
  case (name)
    "gate_flush_final_burst": begin
      bcp_test_gate_flush_final_burst test = new(env);
      return test;
    end
    "gate_flush_sweep": begin
      bcp_test_gate_flush_sweep test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
