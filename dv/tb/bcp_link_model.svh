// One detector module and the deserializer buffer in front of its lane.
class bcp_link_model;
  typedef struct {
    longint unsigned due;
    bcp_single_t     single;
  } pending_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } span_t;

  typedef struct {
    longint unsigned cycle;
    longint          delta;
  } jump_t;

  typedef struct {
    longint unsigned cycle;
    logic [71:0]     word;
  } injection_t;

  int lane;

  // configuration
  int unsigned depth = 16;
  int unsigned disorder_max = `BCP_DISORDER;
  int unsigned disorder_percent = 100;
  int unsigned heartbeat_period = 16;
  bit heartbeat_always = 1;
  bit heartbeats_on = 1;
  longint unsigned heartbeat_margin = 0;
  longint unsigned time_base = 0;
  bit idle_noise = 1;
  bit enabled = 0;

  // statistics
  int unsigned loaded_singles;
  int unsigned injected_singles;
  int unsigned produced_singles;
  int unsigned sent_singles;
  int unsigned lost_singles;
  int unsigned suppressed_singles;
  int unsigned sent_heartbeats;
  int unsigned lost_heartbeats;
  int unsigned sent_other;
  int unsigned lost_other;
  int unsigned max_fill;
  bcp_single_t lost[$];
  bcp_single_t suppressed[$];

  // lane pins, driven by the environment
  bit out_valid;
  logic [71:0] out_word;

  protected pending_t pending[$];
  protected logic [71:0] buffer[$];
  protected bit heartbeat_started;
  protected longint unsigned last_heartbeat_cycle;
  protected longint unsigned last_take_cycle;
  protected logic [49:0] offset = '0;
  protected span_t silences[$];
  protected span_t dead_spans[$];
  protected span_t error_spans[$];
  protected jump_t jumps[$];
  protected injection_t injections[$];

  function new(int lane);
    this.lane = lane;
  endfunction

  // Each single becomes due at its time plus a random delay of at most
  // disorder_max, and due words leave in due order. A single can therefore
  // only follow a later single that is at most disorder_max after it.
  function void load(bcp_single_t singles[$]);
    foreach (singles[i]) begin
      pending_t entry;
      longint unsigned delay;
      delay = 0;
      if (disorder_max > 0 && bcp_chance(disorder_percent)) delay = 64'($urandom_range(disorder_max, 0));
      entry.single = singles[i];
      entry.single.module_id = 5'(lane);
      entry.due = longint'(singles[i].time50) + delay;
      pending.push_back(entry);
    end
    loaded_singles += singles.size();
    pending.sort(entry) with (entry.due);
  endfunction

  // spans are [first, last) in cycles
  function void add_silence(longint unsigned first, longint unsigned last);
    silences.push_back('{first, last});
  endfunction

  function void add_dead(longint unsigned first, longint unsigned last = 64'hFFFF_FFFF_FFFF_FFFF);
    dead_spans.push_back('{first, last});
  endfunction

  // a faulty module keeps its buffer full of link error words, dead or not
  function void add_error_stream(longint unsigned first, longint unsigned last);
    error_spans.push_back('{first, last});
  endfunction

  function void add_clock_jump(longint unsigned cycle, longint delta);
    jumps.push_back('{cycle, delta});
    jumps.sort(jump) with (jump.cycle);
  endfunction

  function void add_word(longint unsigned cycle, logic [71:0] word);
    if (word[71:70] == BCP_KIND_SINGLE) injected_singles++;
    injections.push_back('{cycle, word});
    injections.sort(injection) with (injection.cycle);
  endfunction

  function void add_error_word(longint unsigned cycle, logic [1:0] kind = BCP_KIND_ERROR_A);
    logic [71:0] word;
    word = {8'($urandom), bcp_urandom64()};
    word[71:70] = kind[1] ? kind : BCP_KIND_ERROR_A;
    add_word(cycle, word);
  endfunction

  function bit idle();
    return pending.size() == 0 && buffer.size() == 0 && injections.size() == 0;
  endfunction

  function int unsigned fill();
    return buffer.size();
  endfunction

  function string summary();
    return $sformatf(
        "lane %0d: loaded %0d sent %0d lost %0d suppressed %0d, heartbeats %0d lost %0d, other %0d lost %0d, max fill %0d, %0d due later, %0d words buffered",
        lane, loaded_singles, sent_singles, lost_singles, suppressed_singles, sent_heartbeats,
        lost_heartbeats, sent_other, lost_other, max_fill, pending.size(), buffer.size());
  endfunction

  protected function string buffer_note(longint unsigned cycle);
    int unsigned singles;
    int unsigned heartbeats;
    singles = 0;
    heartbeats = 0;
    foreach (buffer[i]) begin
      if (buffer[i][71:70] == BCP_KIND_SINGLE) singles++;
      else if (buffer[i][71:70] == BCP_KIND_HEARTBEAT) heartbeats++;
    end
    return $sformatf("%0d singles and %0d heartbeats buffered, last word taken at cycle %0d (%0d cycles before), oldest word at time %0d",
                     singles, heartbeats, last_take_cycle, cycle - last_take_cycle,
                     buffer.size() != 0 ? buffer[0][49:0] : 0);
  endfunction

  protected function bit in_span(const ref span_t spans[$], input longint unsigned cycle);
    foreach (spans[i]) if (cycle >= spans[i].first && cycle < spans[i].last) return 1;
    return 0;
  endfunction

  protected function bit produce(logic [71:0] word);
    if (buffer.size() >= depth) return 0;
    buffer.push_back(word);
    if (buffer.size() > max_fill) max_fill = buffer.size();
    return 1;
  endfunction

  // A heartbeat promises the earliest time a later single can have. Singles
  // produced later are due at or after the horizon and were delayed by at
  // most disorder_max, so horizon - disorder_max is safe. It is rounded down
  // to a coarse tick as a module would send it.
  protected function logic [49:0] promise(longint unsigned horizon);
    longint unsigned lowest;
    lowest = 64'(disorder_max) + heartbeat_margin;
    if (horizon <= lowest) return '0;
    return 50'((horizon - lowest) & ~longint'(BCP_FINE_PER_TICK - 1));
  endfunction

  function void step(longint unsigned cycle, bit ready);
    longint unsigned horizon;
    bit dead;
    bit silent;
    bit busy;

    // transfer at this edge
    if (out_valid && ready) begin
      logic [71:0] word;
      word = buffer.pop_front();
      last_take_cycle = cycle;
      case (word[71:70])
        BCP_KIND_SINGLE: sent_singles++;
        BCP_KIND_HEARTBEAT: sent_heartbeats++;
        default: sent_other++;
      endcase
    end

    // production at detector time
    if (enabled) begin
      horizon = (cycle + time_base + 1) * BCP_FINE_PER_TICK;
      while (jumps.size() != 0 && jumps[0].cycle <= cycle) offset += 50'(jumps.pop_front().delta);
      dead = in_span(dead_spans, cycle);
      silent = in_span(silences, cycle);
      busy = 0;

      while (injections.size() != 0 && injections[0].cycle <= cycle) begin
        logic [71:0] word;
        word = injections.pop_front().word;
        if (!dead) begin
          busy = 1;
          if (!produce(word)) begin
            lost_other++;
            bcp_info("link", $sformatf("lane %0d lost injected word %h", lane, word));
          end
        end
      end

      if (in_span(error_spans, cycle))
        while (produce({BCP_KIND_ERROR_A, 6'($urandom), bcp_urandom64()})) busy = 1;

      while (pending.size() != 0 && pending[0].due < horizon) begin
        pending_t entry;
        entry = pending.pop_front();
        if (dead || silent) begin
          suppressed_singles++;
          suppressed.push_back(entry.single);
        end else begin
          bcp_single_t single;
          single = entry.single;
          single.time50 = single.time50 + offset;
          produced_singles++;
          busy = 1;
          if (!produce(bcp_single_word(single))) begin
            lost_singles++;
            lost.push_back(entry.single);
            bcp_info("link", $sformatf("lane %0d buffer full, lost single at time %0d, %s", lane,
                                       entry.single.time50, buffer_note(cycle)));
          end
        end
      end

      if (busy && !heartbeat_always) last_heartbeat_cycle = cycle;
      if (heartbeats_on && !dead && (!heartbeat_started || cycle - last_heartbeat_cycle >= 64'(heartbeat_period))) begin
        heartbeat_started = 1;
        last_heartbeat_cycle = cycle;
        if (!produce(bcp_heartbeat_word(promise(horizon) + offset))) lost_heartbeats++;
      end
    end

    // lane pins after this edge
    if (buffer.size() != 0) begin
      out_word = buffer[0];
      out_valid = 1;
    end else begin
      if (out_valid && idle_noise) out_word = {8'($urandom), bcp_urandom64()};
      out_valid = 0;
    end
  endfunction
endclass
