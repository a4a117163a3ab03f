// register settings of one run
class bcp_run_settings;
  logic [23:0] module_en = 24'hFF_FFFF;
  int unsigned link_timeout = 100;
  int unsigned coinc_win = 262;
  int unsigned delay_ofs = 64;
  int unsigned policy = 0;
  int unsigned min_mod_sep = 6;
  bit          list_en = 1;
  logic [31:0] list_base = 32'h0001_0000;
  logic [31:0] list_size = 32'd4096;
  int unsigned e_lo = 0;
  int unsigned e_hi = 4095;
  logic [25:0] calibration[int];

  function void apply(bcp_model model);
    model.module_en = module_en;
    model.link_timeout = link_timeout;
    model.coinc_win = coinc_win;
    model.delay_ofs = delay_ofs;
    model.policy = policy;
    model.min_mod_sep = min_mod_sep;
    model.list_en = list_en;
    model.e_lo = e_lo;
    model.e_hi = e_hi;
    model.calibration = calibration;
  endfunction

  function void take(const ref string settings[string]);
    if (settings.exists("MODULE_EN")) module_en = 24'(settings["MODULE_EN"].atohex());
    if (settings.exists("LINK_TIMEOUT")) link_timeout = settings["LINK_TIMEOUT"].atoi();
    if (settings.exists("COINC_WIN")) coinc_win = settings["COINC_WIN"].atoi();
    if (settings.exists("DELAY_OFS")) delay_ofs = settings["DELAY_OFS"].atoi();
    if (settings.exists("POLICY")) policy = settings["POLICY"].atoi();
    if (settings.exists("MIN_MOD_SEP")) min_mod_sep = settings["MIN_MOD_SEP"].atoi();
    if (settings.exists("E_LO")) e_lo = settings["E_LO"].atoi();
    if (settings.exists("E_HI")) e_hi = settings["E_HI"].atoi();
  endfunction
endclass

// Software side of the list ring, and the end-of-run comparison against the
// model.
class bcp_scoreboard;
  bcp_env          env;
  bcp_model        model;
  bcp_run_settings settings;
  bcp_hist_scoreboard hist;
  string           name = "scoreboard";

  // software knobs
  int unsigned tail_interval = 64;
  bit          paused = 0;
  int unsigned read_limit = 0;

  // ring state as software sees it
  logic [31:0] tail = 0;
  logic [31:0] head = 0;
  logic [63:0] observed[$];
  bit          observed_failed[$];
  int unsigned reads;
  int unsigned max_unread;
  bit          full_seen;

  // the calibration SRAM as written, undefined after reset
  bit          calibration_loaded = 0;
  logic [25:0] sram[24 * 256];

  // expectations a test can relax
  bit expect_no_overflow = 1;
  bit check_status_bits = 1;
  bit allow_list_loss = 0;

  // Ring offsets whose bursts get an error response. Their words never
  // reach memory, so each stands for one expected word without a value.
  longint unsigned failed_offset = 0;
  longint unsigned failed_bytes = 0;
  int unsigned failed_words;

  // words of the unchecked inputs are kept aside for the test
  logic [3:0]      gate_inputs_unchecked = '0;
  logic [63:0]     unchecked_gates[$];

  // results of the last comparison
  int unsigned markers;
  int unsigned marker_total;
  int unsigned gate_words;
  int unsigned event_words;
  int unsigned mark_words;
  logic [31:0] counter_value[BCP_COUNTERS];

  protected longint unsigned leave_at[longint unsigned];
  protected longint unsigned offer_at[longint unsigned];
  protected longint unsigned held_key[24];
  protected longint unsigned offered_from[24];
  protected bit   holding[24];
  protected bit   offering[24];
  protected bit   watching;
  protected bit   servicing;
  protected bit   service_stopped;
  protected int   beats_seen;
  protected bit   unread[longint unsigned];
  protected logic [63:0] gates[$];
  protected int   mismatches;
  protected int unsigned errors_at_start;

  function new(bcp_env env);
    this.env = env;
    model = new();
    model.trace = $test$plusargs("MODEL_TRACE");
    settings = new();
    hist = new(env);
  endfunction

  function void error(string message);
    mismatches++;
    bcp_error(name, message);
  endfunction

  // after a reset every register is back at its reset value
  function void forget_state();
    calibration_loaded = 0;
    tail = 0;
    head = 0;
    unread.delete();
    beats_seen = env.dram.beats.size();
  endfunction

  task write(logic [11:0] addr, logic [31:0] data);
    env.write_expect(addr, data);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    env.read_reg(addr, data, slverr);
    if (slverr) error($sformatf("read of %h got PSLVERR", addr));
  endtask

  // The whole table after a reset, since its contents are then undefined,
  // and later only the entries that change.
  task load_calibration();
    logic [25:0] wanted;
    if (!calibration_loaded) begin
      write(BCP_REG_CAL_ADDR, 0);
      for (int crystal = 0; crystal < 24 * 256; crystal++) begin
        wanted = settings.calibration.exists(crystal) ? settings.calibration[crystal] : 26'h4000;
        write(BCP_REG_CAL_DATA, 32'(wanted));
        sram[crystal] = wanted;
      end
      calibration_loaded = 1;
      return;
    end
    for (int crystal = 0; crystal < 24 * 256; crystal++) begin
      wanted = settings.calibration.exists(crystal) ? settings.calibration[crystal] : 26'h4000;
      if (sram[crystal] == wanted) continue;
      write(BCP_REG_CAL_ADDR, crystal);
      write(BCP_REG_CAL_DATA, 32'(wanted));
      sram[crystal] = wanted;
    end
  endtask

  task load_settings();
    load_calibration();
    write(BCP_REG_E_LO, settings.e_lo);
    write(BCP_REG_E_HI, settings.e_hi);
    write(BCP_REG_CONFIG, {29'd0, hist.model.separate, hist.model.enabled, settings.list_en});
    write(BCP_REG_MODULE_EN, 32'(settings.module_en));
    write(BCP_REG_LINK_TIMEOUT, settings.link_timeout);
    write(BCP_REG_COINC_WIN, settings.coinc_win);
    write(BCP_REG_DELAY_OFS, settings.delay_ofs);
    write(BCP_REG_POLICY, settings.policy);
    write(BCP_REG_MIN_MOD_SEP, settings.min_mod_sep);

    // LIST_TAIL must stay below LIST_SIZE at every write
    if (tail >= settings.list_size) begin
      tail = 0;
      write(BCP_REG_LIST_TAIL, 0);
    end
    write(BCP_REG_LIST_BASE, settings.list_base);
    write(BCP_REG_LIST_SIZE, settings.list_size);
    env.dram.clear_regions();
    env.dram.add_region("list", settings.list_base, settings.list_size);
    hist.load();
  endtask

  // RUN = 1 with software reading the ring alongside
  task start_run(logic [31:0] run_word = 32'd1);
    observed.delete();
    observed_failed.delete();
    gates.delete();
    unread.delete();
    beats_seen = env.dram.beats.size();
    head = tail;
    max_unread = 0;
    full_seen = 0;
    errors_at_start = env.dram.read_errors + env.dram.write_errors;
    env.start_run(run_word);
    foreach (holding[lane]) holding[lane] = 0;
    foreach (offering[lane]) offering[lane] = 0;
    leave_at.delete();
    offer_at.delete();
    if (!watching) begin
      watching = 1;
      fork
        watch_lanes();
      join_none
    end
    servicing = 1;
    service_stopped = 0;
    fork
      service_loop();
    join_none
  endtask

  task stop_service();
    if (!servicing) return;
    servicing = 0;
    wait (service_stopped);
  endtask

  // A word is checked in the cycle before its transfer and applied at the
  // transfer, so it leaves the lane in the next cycle whatever tready does
  // then. A word that had to wait waited on its link, before its transfer,
  // so the first cycle it was offered is recorded too.
  protected task watch_lanes();
    forever begin
      logic [BCP_LANES-1:0] valid;
      logic [BCP_LANES-1:0] ready;
      longint unsigned cycle;
      @(env.bus.cb);
      valid = env.bus.cb.tvalid;
      ready = env.bus.cb.tready;
      cycle = bcp_cycle();
      for (int lane = 0; lane < BCP_LANES; lane++) begin
        if (holding[lane]) begin
          leave_at[held_key[lane]] = cycle;
          holding[lane] = 0;
        end
        if (valid[lane] && !offering[lane]) begin
          offered_from[lane] = cycle;
          offering[lane] = 1;
        end
        if (valid[lane] && ready[lane]) begin
          held_key[lane] = cycle * 32 + lane;
          holding[lane] = 1;
          offer_at[held_key[lane]] = offered_from[lane];
          offering[lane] = 0;
        end
      end
    end
  endtask

  // RUN = 0, then DONE, then the last words
  task finish_run(longint unsigned max_cycles = 400_000);
    env.stop_run();
    env.wait_done(max_cycles);
    finish_drained();
  endtask

  // for tests that wrote RUN = 0 and saw DONE themselves
  task finish_drained();
    stop_service();
    service_once();
  endtask

  protected task service_loop();
    while (servicing) begin
      if (!paused) service_once();
      env.wait_cycles(tail_interval);
    end
    service_stopped = 1;
  endtask

  protected function void take_beats();
    while (beats_seen < env.dram.beats.size()) begin
      bcp_dram_beat_t beat;
      longint unsigned offset;
      beat = env.dram.beats[beats_seen++];
      if (beat.id != `BCP_ID_LIST) continue;
      if (beat.addr < settings.list_base || beat.addr >= settings.list_base + settings.list_size)
        continue;
      offset = beat.addr - settings.list_base;
      if (unread.exists(offset))
        error($sformatf("list write at ring offset %0h overwrote an unread word", offset));
      unread[offset] = 1;
    end
  endfunction

  task service_once();
    logic [31:0] new_head;
    int unsigned count;
    read(BCP_REG_LIST_HEAD, new_head);
    take_beats();
    if (new_head >= settings.list_size || new_head[2:0] != 0) begin
      error($sformatf("LIST_HEAD %h outside the ring", new_head));
      return;
    end
    head = new_head;
    count = ((head - tail + settings.list_size) % settings.list_size) / 8;
    if (count > max_unread) max_unread = count;
    if (count == settings.list_size / 8 - 1) full_seen = 1;
    if (read_limit != 0 && count > read_limit) count = read_limit;
    for (int unsigned i = 0; i < count; i++) begin
      longint unsigned offset;
      bit failed;
      offset = (tail + 8 * i) % settings.list_size;
      failed = offset - failed_offset < failed_bytes;
      if (failed && unread.exists(offset))
        error($sformatf("ring offset %0h was written by a burst that got an error response",
                        offset));
      else if (!failed && !unread.exists(offset))
        error($sformatf("ring offset %0h lies below LIST_HEAD but was never written", offset));
      unread.delete(offset);
      observed.push_back(env.dram.peek(settings.list_base + offset));
      observed_failed.push_back(failed);
    end
    reads++;
    if (count != 0) begin
      tail = (tail + 8 * count) % settings.list_size;
      write(BCP_REG_LIST_TAIL, tail);
    end
  endtask

  // model, list, gates, counters and status of the run just finished
  task check_run(string label = "run");
    bcp_run_record run;
    run = env.last_run();
    if (run == null || !run.stopped) begin
      error("no finished run to check");
      return;
    end
    settings.apply(model);
    model.set_run(run.xfers, run.start_cycle, run.stop_cycle);
    model.leave_at = leave_at;
    model.offer_at = offer_at;
    model.predict();
    hist.predict(model);
    model.counter[BCP_CNT_BUS_ERRORS] = env.dram.read_errors + env.dram.write_errors -
                                        errors_at_start;
    if (model.ambiguous_timeouts != 0)
      error($sformatf("%0d kept words came where a timeout may or may not have happened; the stimulus is ambiguous",
                      model.ambiguous_timeouts));
    if (model.undetermined_words != 0)
      error($sformatf("%0d words lay so near the range limit that either verdict is allowed; the stimulus is ambiguous",
                      model.undetermined_words));
    if (model.unsure_delay_overflows != 0)
      error($sformatf("%0d singles met a delay buffer that may or may not be full; the stimulus is ambiguous",
                      model.unsure_delay_overflows));
    take_beats();
    if (unread.size() != 0) error($sformatf("%0d list words written after LIST_HEAD", unread.size()));
    compare_list();
    check_gates();
    check_registers();
    hist.check();
    bcp_info(name, $sformatf(
             "%s: %0d transfers, %0d singles, %0d words (%0d events, %0d marks, %0d gates, %0d markers for %0d lost), most unread %0d",
             label, model.xfers.size(), model.stream.size(), observed.size(), event_words,
             mark_words, gate_words, markers, marker_total, max_unread));
  endtask

  function void show_context(int position, int expected_at);
    for (int i = position - 3; i <= position + 3; i++)
      if (i >= 0 && i < observed.size()) $display("  observed %0d: %s", i, bcp_word_text(observed[i]));
    for (int i = expected_at - 3; i <= expected_at + 3; i++)
      if (i >= 0 && i < model.tokens.size())
        $display("  expected %0d: %s%s key %0d", i, bcp_word_text(model.tokens[i].word),
                 bcp_note(model.tokens[i].optional, "optional"), model.tokens[i].key);
  endfunction

  // Gaps from a full FIFO are followed by a marker with their size. Marks
  // that may or may not come are skipped when absent, but once one is absent
  // no later one may appear.
  function void compare_list();
    int  next;
    bit  mark_missing;
    int  failures;
    markers = 0;
    marker_total = 0;
    gate_words = 0;
    event_words = 0;
    mark_words = 0;
    next = 0;
    mark_missing = 0;
    failures = 0;
    failed_words = 0;
    foreach (observed[i]) begin
      logic [63:0] word;
      word = observed[i];
      if (observed_failed[i]) begin
        failed_words++;
        next++;
        continue;
      end
      case (word[63:61])
        3'b101: begin
          gates.push_back(word);
          gate_words++;
          continue;
        end
        3'b110: begin
          markers++;
          marker_total += word[31:0];
          if (word[60:32] != 0) error($sformatf("loss marker %h has bits set above the count", word));
          if (word[31:0] == 0) error("loss marker with a count of zero");
          next += word[31:0];
          if (next > model.tokens.size()) begin
            error($sformatf("loss marker %0d at word %0d runs past the %0d expected tokens",
                            word[31:0], i, model.tokens.size()));
            return;
          end
          continue;
        end
        3'b111: begin
          error($sformatf("word %0d has the unused type 111: %h", i, word));
          continue;
        end
        default: ;
      endcase
      if (word[63:61] == 3'b100) mark_words++;
      else event_words++;
      while (next < model.tokens.size() && model.tokens[next].optional &&
             model.tokens[next].word !== word) begin
        mark_missing = 1;
        next++;
      end
      if (next >= model.tokens.size() || model.tokens[next].word !== word) begin
        error($sformatf("word %0d is %s, expected %s", i, bcp_word_text(word),
                        next < model.tokens.size() ? bcp_word_text(model.tokens[next].word) :
                                                     "nothing more"));
        show_context(i, next);
        if (++failures >= 3) return;
        continue;
      end
      if (model.tokens[next].optional && mark_missing)
        error($sformatf("word %0d, %s, comes after an earlier optional mark was left out", i,
                        bcp_word_text(word)));
      next++;
    end
    while (next < model.tokens.size() && model.tokens[next].optional) next++;
    if (next < model.tokens.size()) begin
      error($sformatf("list ended after %0d of %0d expected tokens, next %s", next,
                      model.tokens.size(), bcp_word_text(model.tokens[next].word)));
      show_context(observed.size() - 1, next);
    end
    if (markers != 0 && !allow_list_loss)
      error($sformatf("%0d words lost to a full FIFO in a test that expects none", marker_total));
  endfunction

  // one word per edge, in edge order per input, at a plausible stream time
  function void check_gates();
    bcp_gate_edge_t edges[4][$];
    int             seen[4];
    longint         last_time[4];
    foreach (env.gate.edges[i]) begin
      bcp_gate_edge_t edge_record;
      edge_record = env.gate.edges[i];
      if (gate_inputs_unchecked[edge_record.index]) continue;
      if (bcp_gate_edge_recorded(edge_record.cycle, model.start_cycle, model.stop_cycle))
        edges[edge_record.index].push_back(edge_record);
    end
    foreach (seen[i]) seen[i] = 0;
    unchecked_gates.delete();
    foreach (gates[g]) begin
      int     index;
      bit     has_lower;
      longint lower;
      longint upper;
      longint gate_time;
      logic [39:0] lead;
      bcp_gate_edge_t edge_record;
      index = int'(gates[g][41:40]);
      if (gate_inputs_unchecked[index]) begin
        unchecked_gates.push_back(gates[g]);
        continue;
      end
      if (gates[g][60:43] != 0) error($sformatf("gate word %h has unused bits set", gates[g]));
      if (seen[index] >= edges[index].size()) begin
        error($sformatf("gate word %s has no edge left on input %0d", bcp_word_text(gates[g]), index));
        continue;
      end
      edge_record = edges[index][seen[index]];
      if (gates[g][42] != edge_record.level)
        error($sformatf("gate word %s for the edge to %0d at cycle %0d", bcp_word_text(gates[g]),
                        edge_record.level, edge_record.cycle));
      gate_time = model.coarse_to_u(gates[g][39:0]);
      model.bound_limits(edge_record.cycle, 200, 16, has_lower, lower, upper);
      if (has_lower && gate_time + 2048 < lower)
        error($sformatf("gate word %s for the edge at cycle %0d lies before every lane bound 200 cycles earlier",
                        bcp_word_text(gates[g]), edge_record.cycle));
      if (gate_time > upper)
        error($sformatf("gate word %s for the edge at cycle %0d lies after every time sent by then",
                        bcp_word_text(gates[g]), edge_record.cycle));
      lead = gates[g][39:0] - 40'(env.time_base + edge_record.cycle + 4);
      if (!lead[39] && lead != 0)
        error($sformatf("gate word %s for the edge at cycle %0d leads the detectors' clock",
                        bcp_word_text(gates[g]), edge_record.cycle));
      if (seen[index] != 0 && gate_time < last_time[index])
        error($sformatf("gate word %s goes back in time on its input", bcp_word_text(gates[g])));
      last_time[index] = gate_time;
      seen[index]++;
    end
    foreach (edges[i])
      if (seen[i] != edges[i].size())
        error($sformatf("input %0d had %0d edges in the run, %0d gate words", i, edges[i].size(), seen[i]));
  endfunction

  task read_counters();
    for (int i = 0; i < BCP_COUNTERS; i++) read(bcp_counter_addr(i), counter_value[i]);
  endtask

  task check_registers();
    logic [31:0] value;
    read(BCP_REG_STATUS, value);
    if (value[2:0] != 3'b100) error($sformatf("STATUS %h after the drain, expected IDLE with DONE", value));

    read_counters();
    if (model.model_sorter) begin
      if (counter_value[BCP_CNT_SORTER_OVERFLOWS] != model.counter[BCP_CNT_SORTER_OVERFLOWS])
        error($sformatf("SORTER_OVERFLOWS %0d, expected %0d", counter_value[BCP_CNT_SORTER_OVERFLOWS],
                        model.counter[BCP_CNT_SORTER_OVERFLOWS]));
    end else if (counter_value[BCP_CNT_SORTER_OVERFLOWS] != 0) begin
      if (expect_no_overflow || mismatches != 0)
        error($sformatf("SORTER_OVERFLOWS %0d, so the prediction is not exact",
                        counter_value[BCP_CNT_SORTER_OVERFLOWS]));
      else
        bcp_info(name, $sformatf("SORTER_OVERFLOWS %0d without effect on the list",
                                 counter_value[BCP_CNT_SORTER_OVERFLOWS]));
    end
    for (int i = 0; i < BCP_COUNTERS; i++) begin
      if (i == BCP_CNT_SORTER_OVERFLOWS) continue;
      if (i == BCP_CNT_LIST_LOST) begin
        if (counter_value[i] != marker_total)
          error($sformatf("LIST_LOST %0d, the markers add up to %0d", counter_value[i], marker_total));
      end else if (model.counter_known[i] && counter_value[i] != model.counter[i])
        error($sformatf("%s %0d, expected %0d", bcp_counter_name(i), counter_value[i], model.counter[i]));
    end
    if (counter_value[BCP_CNT_SINGLES_IN] != counter_value[BCP_CNT_ACCEPTED] +
        counter_value[BCP_CNT_REJECTED] + counter_value[BCP_CNT_DROPPED])
      error($sformatf("SINGLES_IN %0d is not ACCEPTED %0d + REJECTED %0d + DROPPED %0d",
                      counter_value[BCP_CNT_SINGLES_IN], counter_value[BCP_CNT_ACCEPTED],
                      counter_value[BCP_CNT_REJECTED], counter_value[BCP_CNT_DROPPED]));

    if (!check_status_bits) return;
    read(BCP_REG_TIMEOUT_STATUS, value);
    if ((value & ~32'(model.timeout_status_free)) != 32'(model.timeout_status & ~model.timeout_status_free))
      error($sformatf("TIMEOUT_STATUS %h, expected %h", value, model.timeout_status));
    read(BCP_REG_LINK_ERROR_STATUS, value);
    if ((value & ~32'(model.link_error_status_free)) !=
        32'(model.link_error_status & ~model.link_error_status_free))
      error($sformatf("LINK_ERROR_STATUS %h, expected %h", value, model.link_error_status));
    read(BCP_REG_DROP_STATUS, value);
    if ((value & ~32'(model.drop_status_free)) != 32'(model.drop_status & ~model.drop_status_free))
      error($sformatf("DROP_STATUS %h, expected %h", value, model.drop_status));
  endtask

  function int unsigned error_count();
    return mismatches;
  endfunction

  // link statistics from which account_links counts
  protected longint unsigned marked_cycle;
  protected int unsigned marked_given[BCP_LANES];
  protected int unsigned marked_sent[BCP_LANES];
  protected int unsigned marked_lost[BCP_LANES];
  protected int unsigned marked_held_back[BCP_LANES];

  function void mark_links();
    marked_cycle = bcp_cycle();
    foreach (env.links[i]) begin
      marked_given[i] = env.links[i].loaded_singles + env.links[i].injected_singles;
      marked_sent[i] = env.links[i].sent_singles;
      marked_lost[i] = env.links[i].lost_singles;
      marked_held_back[i] = env.links[i].suppressed_singles;
    end
  endfunction

  // Every single given to a link since mark_links was sent, lost in the
  // link's full buffer or held back by a silence or a dead span, and
  // SINGLES_IN counts those sent in the run just checked on enabled lanes.
  // Singles sent outside the run, which the block discards, are allowed only
  // with idle_words. Returns the singles lost at the link buffers.
  function int unsigned account_links(bit idle_words = 0);
    bcp_run_record run;
    int unsigned in_run[BCP_LANES];
    int unsigned outside[BCP_LANES];
    int unsigned counted;
    int unsigned lost;
    run = env.last_run();
    foreach (in_run[i]) begin
      in_run[i] = 0;
      outside[i] = 0;
    end
    foreach (run.xfers[i])
      if (run.xfers[i].word[71:70] == BCP_KIND_SINGLE) in_run[run.xfers[i].lane]++;
    if (idle_words)
      foreach (env.monitor.xfers[i])
        if (env.monitor.xfers[i].cycle > marked_cycle && !run.owns(env.monitor.xfers[i].cycle) &&
            env.monitor.xfers[i].word[71:70] == BCP_KIND_SINGLE)
          outside[env.monitor.xfers[i].lane]++;
    counted = 0;
    lost = 0;
    foreach (env.links[i]) begin
      int unsigned given;
      int unsigned sent;
      int unsigned lost_here;
      int unsigned held_back;
      given = env.links[i].loaded_singles + env.links[i].injected_singles - marked_given[i];
      sent = env.links[i].sent_singles - marked_sent[i];
      lost_here = env.links[i].lost_singles - marked_lost[i];
      held_back = env.links[i].suppressed_singles - marked_held_back[i];
      if (given != sent + lost_here + held_back)
        error($sformatf("lane %0d was given %0d singles, sent %0d, lost %0d in its buffer and held back %0d",
                        i, given, sent, lost_here, held_back));
      if (in_run[i] + outside[i] != sent)
        error($sformatf("lane %0d sent %0d singles, %0d of them in the run and %0d outside it", i,
                        sent, in_run[i], outside[i]));
      if (settings.module_en[i]) counted += in_run[i];
      lost += lost_here;
    end
    if (counter_value[BCP_CNT_SINGLES_IN] != counted)
      error($sformatf("SINGLES_IN %0d, the enabled links sent %0d singles in the run",
                      counter_value[BCP_CNT_SINGLES_IN], counted));
    bcp_info(name, $sformatf("%0d singles sent on enabled links in the run, %0d lost at the link buffers",
                             counted, lost));
    return lost;
  endfunction
endclass
