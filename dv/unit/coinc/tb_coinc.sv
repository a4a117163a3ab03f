`include "bcp_defs.vh"

interface coinc_if (
    input logic clk
);
  logic                        rst_n;
  logic [`BCP_RUN_STATE_W-1:0] run_state;
  logic [      `BCP_WIN_W-1:0] coinc_win;
  logic [`BCP_DELAY_OFS_W-1:0] delay_ofs;
  logic [   `BCP_POLICY_W-1:0] policy;
  logic [      `BCP_SEP_W-1:0] min_mod_sep;
  logic                        s_valid;
  logic [   `BCP_SINGLE_W-1:0] s_single;
  logic                        s_ready;
  logic [     `BCP_TIME_W-1:0] s_bound;
  logic                        s_bound_valid;
  logic                        s_closed;
  logic                        seed_valid;
  logic [   `BCP_COARSE_W-1:0] seed_coarse;
  logic [                 3:0] gate_in;
  logic                        m_valid;
  logic [     `BCP_WORD_W-1:0] m_token;
  logic                        m_ready;
  logic                        prompt_pair;
  logic                        delayed_pair;
  logic                        prompt_multiple;
  logic                        delayed_multiple;
  logic                        prompt_truncated;
  logic                        delayed_truncated;
  logic                        delay_overflow;
  logic                        idle;
endinterface

module tb_coinc;

  localparam longint TICK = 1024;
  localparam longint MARK_TICKS = 64000;
  localparam longint MAX_BOUND_STEP = 64'd1 << 22;
  localparam int TAKE_ALL_GOODS = 0;
  localparam int KILL_MULTIPLES = 1;
  localparam int MAX_ENERGY = 2;
  localparam int KIND_MARK = 0;
  localparam int KIND_DELAYED = 1;
  localparam int KIND_PROMPT = 2;

  typedef virtual coinc_if coinc_vif;

  typedef struct {
    longint t;
    int     module_number;
    int     crystal;
    int     energy;
  } single_t;

  typedef struct {
    longint      key;
    int          kind;
    int          opener;
    int          order;
    logic [63:0] word;
  } token_t;

  typedef struct {
    int     input_number;
    bit     level;
    longint cycle;
  } gate_edge_t;

  function automatic string describe(logic [63:0] word);
    case (word[63:61])
      3'b000, 3'b001, 3'b010, 3'b011:
      return $sformatf(
          "%s a=%0d b=%0d dt=%0d ea=%0d eb=%0d",
          word[62] ? "delayed" : "prompt",
          word[61:49],
          word[48:36],
          $signed(
              word[35:24]
          ),
          word[23:12],
          word[11:0]
      );
      3'b100: return $sformatf("mark %0d", word[39:0]);
      3'b101: return $sformatf("gate in%0d=%0d at %0d", word[41:40], word[42], word[39:0]);
      default: return $sformatf("word %016x", word);
    endcase
  endfunction

  // configuration of one run
  class run_config;
    int     window           = 262;
    int     delay_ticks      = 64;
    int     policy           = TAKE_ALL_GOODS;
    int     separation       = 6;
    longint seed_coarse      = 40'd1000;
    int     ready_percent    = 100;
    int     present_percent  = 100;
    int     hold_percent     = 0;
    int     bound_lag_cycles = 3;
    int     tail_cycles      = 20;
    longint tail_bound       = -1;
    bit     gates            = 0;
    int     gate_start       = 300;
  endclass

  // Reference model written from the rules of the specification, on
  // unwrapped 64-bit times.
  class coinc_model;
    run_config config_;
    single_t   stream              [$];
    bit        repeat_hit          [$];
    token_t    prompts             [$];
    token_t    delays              [$];
    token_t    marks               [$];
    token_t    tokens              [$];
    longint    last_bound;
    int        prompt_pairs;
    int        delayed_pairs;
    int        prompt_multiples;
    int        delayed_multiples;
    int        prompt_truncations;
    int        delayed_truncations;
    int        prompt_openers;
    int        delayed_openers;
    int        delay_overflows;
    longint    pending_keys        [$];

    function new(run_config config_);
      this.config_ = config_;
    endfunction

    function int global_crystal(int index);
      return stream[index].module_number * 256 + stream[index].crystal;
    endfunction

    function bit good_pair(int first_module, int second_module);
      int separation;
      int ring;
      if (first_module == second_module) return 0;
      separation = first_module > second_module ? first_module - second_module : second_module - first_module;
      ring = separation > 12 ? 24 - separation : separation;
      return ring >= config_.separation;
    endfunction

    function logic [63:0] pair_word(bit delayed, int opener, longint opener_time, int follower);
      int            crystal_a;
      int            crystal_b;
      int            energy_a;
      int            energy_b;
      longint        dt;
      logic   [11:0] dt_field;
      if (global_crystal(opener) < global_crystal(follower)) begin
        crystal_a = global_crystal(opener);
        crystal_b = global_crystal(follower);
        energy_a = stream[opener].energy;
        energy_b = stream[follower].energy;
        dt = stream[follower].t - opener_time;
      end else begin
        crystal_a = global_crystal(follower);
        crystal_b = global_crystal(opener);
        energy_a = stream[follower].energy;
        energy_b = stream[opener].energy;
        dt = opener_time - stream[follower].t;
      end
      if (dt > 2047 || dt < -2048) $fatal(1, "model: dt %0d out of range", dt);
      dt_field = 12'(dt);
      return {
        1'b0, delayed, 13'(crystal_a), 13'(crystal_b), dt_field, 12'(energy_a), 12'(energy_b)
      };
    endfunction

    function void window(int opener, bit delayed, int first);
      longint low;
      int     followers [$];
      int     goods     [$];
      int     chosen    [$];
      bit     truncated;
      bit     multiple;
      low = stream[opener].t + (delayed ? longint'(config_.delay_ticks) * TICK : 0);
      for (int j = first; j < first + 8 && j < stream.size(); j++) begin
        if (stream[j].t < low) $fatal(1, "model: examined single before the window");
        if (stream[j].t <= low + config_.window && !repeat_hit[j]) followers.push_back(j);
      end
      truncated = (first + 8 < stream.size()) && (stream[first+8].t <= low + config_.window);
      multiple  = truncated || followers.size() >= 2;
      foreach (followers[f])
      if (good_pair(stream[opener].module_number, stream[followers[f]].module_number))
        goods.push_back(followers[f]);
      if (!multiple || config_.policy == TAKE_ALL_GOODS) begin
        chosen = goods;
      end else if (config_.policy == MAX_ENERGY && goods.size() > 0) begin
        int best;
        best = goods[0];
        foreach (goods[g]) if (stream[goods[g]].energy > stream[best].energy) best = goods[g];
        chosen.push_back(best);
      end
      if (delayed) begin
        delayed_multiples += multiple;
        delayed_truncations += truncated;
        delayed_pairs += chosen.size();
      end else begin
        prompt_multiples += multiple;
        prompt_truncations += truncated;
        prompt_pairs += chosen.size();
      end
      foreach (chosen[c]) begin
        token_t token;
        token.key = low;
        token.kind = delayed ? KIND_DELAYED : KIND_PROMPT;
        token.opener = opener;
        token.order = chosen[c];
        token.word = pair_word(delayed, opener, low, chosen[c]);
        if (delayed) delays.push_back(token);
        else prompts.push_back(token);
      end
    endfunction

    function bit token_before(token_t a, token_t b);
      if (a.key != b.key) return a.key < b.key;
      if (a.kind != b.kind) return a.kind < b.kind;
      if (a.opener != b.opener) return a.opener < b.opener;
      return a.order < b.order;
    endfunction

    // A window is certainly undecided while its key + W is not before the
    // current single, because the bound has not passed that single yet. The
    // buffer of 16 recent singles frees a single only after every window
    // keyed at or before it is decided, so a key before the single 20
    // places back has certainly left. In between, the occupancy depends on
    // timing, and a test must not reach 128 there. After a gap of 16 ms the
    // bound has needed more than 250 cycles to cross it, time enough for
    // every window before the gap to be decided.
    function bit delay_buffer_full(int index);
      int certain;
      certain = 0;
      foreach (pending_keys[k]) if (pending_keys[k] + config_.window >= stream[index].t) certain++;
      if (certain >= 128) return 1;
      while (pending_keys.size() > 0 &&
             ((index >= 20 && pending_keys[0] < stream[index-20].t) ||
              pending_keys[0] + config_.window < stream[index].t - 16 * 64000 * TICK))
      void'(pending_keys.pop_front());
      if (pending_keys.size() >= 128)
        $fatal(1, "model: delay buffer occupancy is timing dependent");
      return 0;
    endfunction

    function void predict();
      bit     have_prompt;
      bit     have_delayed;
      longint last_prompt;
      longint last_delayed;
      int     search;
      int     next         [3];

      repeat_hit.delete();
      foreach (stream[i]) begin
        bit hit;
        hit = 0;
        for (int j = (i >= 8 ? i - 8 : 0); j < i; j++)
        if (global_crystal(j) == global_crystal(i) && stream[i].t - stream[j].t <= config_.window)
          hit = 1;
        repeat_hit.push_back(hit);
      end

      have_prompt = 0;
      have_delayed = 0;
      search = 0;
      foreach (stream[i]) begin
        if (repeat_hit[i]) continue;
        if (config_.policy == TAKE_ALL_GOODS || !have_prompt ||
            stream[i].t > last_prompt + config_.window) begin
          have_prompt = 1;
          last_prompt = stream[i].t;
          prompt_openers++;
          window(i, 0, i + 1);
        end
        if ((config_.policy == TAKE_ALL_GOODS || !have_delayed ||
             stream[i].t > last_delayed + config_.window) && delay_buffer_full(
                i
            )) begin
          delay_overflows++;
        end else if (config_.policy == TAKE_ALL_GOODS || !have_delayed ||
                     stream[i].t > last_delayed + config_.window) begin
          longint key;
          have_delayed = 1;
          last_delayed = stream[i].t;
          delayed_openers++;
          key = stream[i].t + longint'(config_.delay_ticks) * TICK;
          pending_keys.push_back(key);
          if (search < i) search = i;
          while (search < stream.size() && stream[search].t < key) search++;
          window(i, 1, search);
        end
      end

      // marks whose key plus W lies before the last finite bound
      for (longint k = 0;; k++) begin
        token_t token;
        longint coarse;
        coarse = config_.seed_coarse + k * MARK_TICKS;
        token.key = coarse * TICK;
        if (!(token.key + config_.window < last_bound)) break;
        token.kind   = KIND_MARK;
        token.opener = -1;
        token.order  = int'(k);
        token.word   = {3'b100, 21'b0, 40'(coarse)};
        marks.push_back(token);
      end

      next = '{0, 0, 0};
      forever begin
        int pick;
        pick = -1;
        if (next[0] < marks.size()) pick = 0;
        if (next[1] < delays.size() && (pick < 0 || token_before(delays[next[1]], marks[next[0]])))
          pick = 1;
        if (next[2] < prompts.size()) begin
          if (pick < 0) pick = 2;
          else if (pick == 0 && token_before(prompts[next[2]], marks[next[0]])) pick = 2;
          else if (pick == 1 && token_before(prompts[next[2]], delays[next[1]])) pick = 2;
        end
        if (pick < 0) break;
        case (pick)
          0: tokens.push_back(marks[next[0]++]);
          1: tokens.push_back(delays[next[1]++]);
          default: tokens.push_back(prompts[next[2]++]);
        endcase
      end
    endfunction
  endclass

  // Drives one run: reset or idle, seed, the stream with its bound, and the
  // drain, and compares every token on the way.
  class coinc_run;
    coinc_vif          vif;
    run_config         config_;
    coinc_model        model;
    string             name;
    longint            cycle;
    longint            bound_history[$];
    gate_edge_t        gate_edges   [$];
    logic       [63:0] gate_words   [$];
    int                checked;
    int                counted      [7];
    longint            busy_cycles;
    longint            stall_cycles;
    longint            first_offer_cycle;
    longint            last_take_cycle;
    static int         runs_done         = 0;

    function new(coinc_vif vif, run_config config_, single_t stream[$], string name);
      this.vif = vif;
      this.config_ = config_;
      this.name = name;
      model = new(config_);
      model.stream = stream;
    endfunction

    virtual function void check_token(logic [63:0] word);
      if (word[63:61] == 3'b101) begin
        gate_words.push_back(word);
        return;
      end
      if (checked >= model.tokens.size())
        $fatal(1, "%s: unexpected token %s", name, describe(word));
      if (word !== model.tokens[checked].word)
        $fatal(
            1,
            "%s: token %0d is %s, expected %s (key %0d, opener %0d)",
            name,
            checked,
            describe(
                word
            ),
            describe(
                model.tokens[checked].word
            ),
            model.tokens[checked].key,
            model.tokens[checked].opener
        );
      checked++;
    endfunction

    function void count_pulses();
      counted[0] += vif.prompt_pair;
      counted[1] += vif.delayed_pair;
      counted[2] += vif.prompt_multiple;
      counted[3] += vif.delayed_multiple;
      counted[4] += vif.prompt_truncated;
      counted[5] += vif.delayed_truncated;
      counted[6] += vif.delay_overflow;
    endfunction

    task idle_inputs();
      vif.s_valid = 0;
      vif.s_single = '0;
      vif.s_bound = '0;
      vif.s_bound_valid = 0;
      vif.s_closed = 0;
      vif.seed_valid = 0;
      vif.seed_coarse = '0;
      vif.m_ready = 0;
    endtask

    task start(bit with_reset);
      idle_inputs();
      vif.run_state = `BCP_STATE_IDLE;
      vif.coinc_win = 11'(config_.window);
      vif.delay_ofs = 8'(config_.delay_ticks);
      vif.policy = 2'(config_.policy);
      vif.min_mod_sep = 4'(config_.separation);
      if (with_reset) begin
        vif.rst_n = 0;
        repeat (4) @(negedge vif.clk);
        vif.rst_n = 1;
      end
      repeat (3) @(negedge vif.clk);
      vif.run_state = `BCP_STATE_RUNNING;
      @(negedge vif.clk);
      vif.seed_valid  = 1;
      vif.seed_coarse = config_.seed_coarse;
      @(negedge vif.clk);
      vif.seed_valid = 0;
    endtask

    // The bound rises by at most MAX_BOUND_STEP a cycle, as heartbeats make it
    // do in the block, and never passes the next single.
    task run();
      int     next_index;
      bit     presenting;
      bit     bound_valid;
      bit     closed;
      longint bound;
      longint effective;
      longint idle_wait;
      int     tail_left;
      bit     took_in;
      bit     took_out;
      longint last_progress;
      int     gate_next     [4];

      model.last_bound = 0;
      // later runs of a test start from IDLE without a reset
      start(runs_done == 0);
      runs_done++;
      next_index = 0;
      presenting = 0;
      bound_valid = 0;
      closed = 0;
      tail_left = config_.tail_cycles;
      bound = model.stream.size() > 0 ? model.stream[0].t : config_.seed_coarse * TICK;
      bound = bound - $urandom_range(0, 16000);
      took_in = 0;
      took_out = 0;
      cycle = 0;
      first_offer_cycle = -1;
      last_take_cycle = -1;
      last_progress = 0;
      foreach (gate_next[i]) gate_next[i] = config_.gate_start + $urandom_range(0, 400);
      vif.gate_in = '0;

      forever begin
        @(negedge vif.clk);
        cycle++;
        count_pulses();
        if (took_in) begin
          next_index++;
          presenting = 0;
          last_progress = cycle;
        end
        if (took_out) last_progress = cycle;
        if (cycle - last_progress > 200000) $fatal(1, "%s: no progress for 200000 cycles", name);

        // stream and bound
        if (closed) begin
          vif.s_valid = 0;
          vif.s_bound_valid = 0;
          vif.s_closed = 1;
        end else if (cycle < config_.bound_lag_cycles) begin
          vif.s_valid = 0;
          vif.s_bound_valid = 0;
        end else if (next_index < model.stream.size()) begin
          longint next_time;
          next_time = model.stream[next_index].t;
          if (!presenting && $urandom_range(0, 99) >= config_.hold_percent) begin
            if (next_time - bound <= MAX_BOUND_STEP && $urandom_range(
                    0, 99
                ) < config_.present_percent) begin
              presenting = 1;
            end else begin
              longint room;
              room = next_time - bound;
              if (room > MAX_BOUND_STEP) room = MAX_BOUND_STEP;
              bound = bound + (room > 0 ? longint'($urandom_range(0, int'(room))) : 0);
              bound_valid = 1;
            end
          end
          vif.s_valid = presenting;
          if (presenting) begin
            single_t head;
            head = model.stream[next_index];
            vif.s_single = {
              32'(head.t), 5'(head.module_number), 8'(head.crystal), 12'(head.energy)
            };
            bound = head.t;
            bound_valid = 1;
          end
          vif.s_bound_valid = bound_valid;
          vif.s_bound = 32'(bound);
        end else begin
          // tail of the run: the bound goes on rising, then the stream closes
          vif.s_valid = 0;
          if (config_.tail_bound >= 0 && bound < config_.tail_bound) begin
            longint room;
            room = config_.tail_bound - bound;
            if (room > MAX_BOUND_STEP) room = MAX_BOUND_STEP;
            bound = bound + room;
          end else if (config_.tail_bound < 0 && $urandom_range(0, 1)) begin
            bound = bound + $urandom_range(0, 2000);
          end
          bound_valid = 1;
          vif.s_bound_valid = 1;
          vif.s_bound = 32'(bound);
          if (config_.tail_bound < 0 || bound >= config_.tail_bound) begin
            if (tail_left == 0) closed = 1;
            else tail_left--;
          end
        end
        effective = bound_valid ? bound : -1;
        if (bound_valid && bound > model.last_bound) model.last_bound = bound;
        bound_history.push_back(effective);

        // gate inputs, well apart so that no edge merges into a held one
        if (config_.gates && (bound_valid || cycle >= config_.gate_start) && !closed) begin
          foreach (gate_next[i]) begin
            if (cycle >= gate_next[i]) begin
              gate_edge_t gate_edge;
              vif.gate_in[i] = !vif.gate_in[i];
              gate_edge.input_number = i;
              gate_edge.level = vif.gate_in[i];
              gate_edge.cycle = cycle;
              gate_edges.push_back(gate_edge);
              gate_next[i] = int'(cycle) + 300 + $urandom_range(0, 600);
            end
          end
        end

        vif.m_ready = ($urandom_range(0, 99) < config_.ready_percent);
        took_in = vif.s_valid && vif.s_ready;
        if (vif.s_valid && first_offer_cycle < 0) first_offer_cycle = cycle;
        if (took_in) last_take_cycle = cycle;
        took_out = vif.m_valid && vif.m_ready;
        if (vif.s_valid && !vif.s_ready) stall_cycles++;
        if (took_out) check_token(vif.m_token);
        if (closed && vif.idle) break;
      end

      // stays idle
      vif.m_ready = 1;
      repeat (20) begin
        @(negedge vif.clk);
        count_pulses();
        if (!vif.idle || vif.m_valid) $fatal(1, "%s: left idle after the drain", name);
      end
      busy_cycles   = cycle;
      vif.run_state = `BCP_STATE_IDLE;
    endtask

    function void finish_checks();
      if (checked != model.tokens.size())
        $fatal(
            1,
            "%s: %0d tokens emitted, %0d expected; next expected %s",
            name,
            checked,
            model.tokens.size(),
            describe(
                model.tokens[checked].word
            )
        );
      if (counted[0] != model.prompt_pairs || counted[1] != model.delayed_pairs)
        $fatal(
            1,
            "%s: pair pulses %0d/%0d, expected %0d/%0d",
            name,
            counted[0],
            counted[1],
            model.prompt_pairs,
            model.delayed_pairs
        );
      if (counted[2] != model.prompt_multiples || counted[3] != model.delayed_multiples)
        $fatal(
            1,
            "%s: multiple pulses %0d/%0d, expected %0d/%0d",
            name,
            counted[2],
            counted[3],
            model.prompt_multiples,
            model.delayed_multiples
        );
      if (counted[4] != model.prompt_truncations || counted[5] != model.delayed_truncations)
        $fatal(
            1,
            "%s: truncation pulses %0d/%0d, expected %0d/%0d",
            name,
            counted[4],
            counted[5],
            model.prompt_truncations,
            model.delayed_truncations
        );
      if (counted[6] != model.delay_overflows)
        $fatal(
            1,
            "%s: %0d delay overflow pulses, expected %0d",
            name,
            counted[6],
            model.delay_overflows
        );
      check_gates();
      $display(
          "%s: %0d singles, %0d tokens (%0d prompt, %0d delayed, %0d marks), %0d multiples, %0d truncated, %0d gate words, %0d cycles, %0d input stall cycles",
          name, model.stream.size(), model.tokens.size(), model.prompt_pairs, model.delayed_pairs,
          model.marks.size(), model.prompt_multiples + model.delayed_multiples,
          model.prompt_truncations + model.delayed_truncations, gate_words.size(), busy_cycles,
          stall_cycles);
    endfunction

    // Each edge gives one word with its level, in edge order per input, at the
    // coarse stream time of a cycle close to the edge.
    function void check_gates();
      int used[$];
      foreach (gate_edges[e]) used.push_back(0);
      if (gate_words.size() != gate_edges.size())
        $fatal(1, "%s: %0d gate words for %0d edges", name, gate_words.size(), gate_edges.size());
      for (int input_number = 0; input_number < 4; input_number++) begin
        int edge_list[$];
        int word_list[$];
        foreach (gate_edges[e])
        if (gate_edges[e].input_number == input_number) edge_list.push_back(e);
        foreach (gate_words[w]) if (gate_words[w][41:40] == input_number) word_list.push_back(w);
        if (edge_list.size() != word_list.size())
          $fatal(
              1,
              "%s: input %0d has %0d edges and %0d words",
              name,
              input_number,
              edge_list.size(),
              word_list.size()
          );
        foreach (edge_list[k]) begin
          gate_edge_t        gate_edge;
          logic       [63:0] word;
          longint            earliest;
          longint            latest;
          longint            coarse;
          gate_edge = gate_edges[edge_list[k]];
          word = gate_words[word_list[k]];
          if (word[42] != gate_edge.level)
            $fatal(
                1, "%s: gate word %s for a level %0d edge", name, describe(word), gate_edge.level
            );
          if (word[60:43] != '0) $fatal(1, "%s: gate word %h has unused bits set", name, word);
          earliest = bound_history[gate_edge.cycle>3?gate_edge.cycle-3 : 0] >>> 10;
          latest = bound_history[gate_edge.cycle + 5 < bound_history.size() ?
                                 gate_edge.cycle + 5 : bound_history.size() - 1] >>> 10;
          // an edge before the first bound carries the first bound
          if (bound_history[gate_edge.cycle] < 0) begin
            int first;
            first = gate_edge.cycle;
            while (first < bound_history.size() - 1 && bound_history[first] < 0) first++;
            earliest = bound_history[first] >>> 10;
            latest = bound_history[first + 5 < bound_history.size() ?
                                   first + 5 : bound_history.size() - 1] >>> 10;
          end
          coarse = longint'(word[39:0]);
          if (coarse < earliest || coarse > latest)
            $fatal(
                1, "%s: gate word %s, stream time %0d..%0d", name, describe(word), earliest, latest
            );
        end
      end
    endfunction
  endclass

  // stream construction
  class stream_builder;
    single_t singles[$];
    longint  now;

    function void add(longint t, int module_number, int crystal, int energy);
      single_t single;
      single.t = t;
      single.module_number = module_number;
      single.crystal = crystal;
      single.energy = energy;
      singles.push_back(single);
    endfunction

    function void sort_by_time();
      singles.sort() with (item.t);
    endfunction

    // Clusters of singles on random modules; rate sets the mean gap between
    // clusters in LSB.
    function void random_traffic(int count, longint start, int mean_gap, int spread,
                                 int burst_percent, int repeat_percent, bit energy_ties,
                                 longint avoid_period, longint avoid_phase);
      longint t;
      t = start;
      while (singles.size() < count) begin
        int size;
        int roll;
        t += $urandom_range(0, 2 * mean_gap);
        roll = $urandom_range(0, 99);
        size = roll < 55 ? 1 : roll < 80 ? 2 : roll < 95 ? 3 : $urandom_range(4, 7);
        if ($urandom_range(0, 99) < burst_percent) begin
          longint phase;
          phase = (t - avoid_phase) % avoid_period;
          if (phase > 20000 && phase < avoid_period - 20000) size = $urandom_range(8, 24);
        end
        for (int i = 0; i < size; i++) begin
          int module_number;
          int crystal;
          int energy;
          module_number = $urandom_range(0, 23);
          crystal = $urandom_range(0, 255);
          if (singles.size() > 0 && $urandom_range(0, 99) < repeat_percent) begin
            single_t recent;
            recent =
                singles[singles.size()-1-$urandom_range(0, singles.size()>8?8 : singles.size()-1)];
            module_number = recent.module_number;
            crystal = recent.crystal;
          end
          energy = energy_ties ? 400 + 50 * $urandom_range(0, 4) : $urandom_range(0, 4095);
          add(t + $urandom_range(0, spread), module_number, crystal, energy);
        end
      end
      sort_by_time();
    endfunction
  endclass

  // largest D in ticks that keeps the delayed openers well below 128
  function automatic int fitting_delay(single_t singles[$], int wanted, int window);
    int delay;
    delay = wanted;
    forever begin
      int     most;
      int     low;
      longint span;
      span = longint'(delay) * TICK + window + 4096;
      most = 0;
      low  = 0;
      foreach (singles[i]) begin
        while (singles[i].t - singles[low].t > span) low++;
        if (i - low + 1 > most) most = i - low + 1;
      end
      if (most <= 96 || delay <= 2) return delay;
      delay = delay / 2 < 2 ? 2 : delay / 2;
    end
  endfunction

  logic clk;
  coinc_if bus (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bcp_coinc dut (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .run_state        (bus.run_state),
      .coinc_win        (bus.coinc_win),
      .delay_ofs        (bus.delay_ofs),
      .policy           (bus.policy),
      .min_mod_sep      (bus.min_mod_sep),
      .s_valid          (bus.s_valid),
      .s_single         (bus.s_single),
      .s_ready          (bus.s_ready),
      .s_bound          (bus.s_bound),
      .s_bound_valid    (bus.s_bound_valid),
      .s_closed         (bus.s_closed),
      .seed_valid       (bus.seed_valid),
      .seed_coarse      (bus.seed_coarse),
      .gate_in          (bus.gate_in),
      .m_valid          (bus.m_valid),
      .m_token          (bus.m_token),
      .m_ready          (bus.m_ready),
      .prompt_pair      (bus.prompt_pair),
      .delayed_pair     (bus.delayed_pair),
      .prompt_multiple  (bus.prompt_multiple),
      .delayed_multiple (bus.delayed_multiple),
      .prompt_truncated (bus.prompt_truncated),
      .delayed_truncated(bus.delayed_truncated),
      .delay_overflow   (bus.delay_overflow),
      .idle             (bus.idle)
  );

  // The model needs the final bound, so tokens are collected during the run
  // and checked after it.
  class deferred_run extends coinc_run;
    logic [63:0] words[$];

    function new(coinc_vif vif, run_config config_, single_t stream[$], string name);
      super.new(vif, config_, stream, name);
    endfunction

    virtual function void check_token(logic [63:0] word);
      words.push_back(word);
    endfunction

    function void replay();
      checked = 0;
      foreach (words[w]) super.check_token(words[w]);
      finish_checks();
    endfunction
  endclass

  task automatic run_and_check(run_config config_, single_t singles[$], string name,
                               output deferred_run result);
    deferred_run run;
    run = new(bus, config_, singles, name);
    run.run();
    run.model.predict();
    run.replay();
    result = run;
  endtask

  function automatic longint base_time(longint seed_coarse);
    return seed_coarse * TICK;
  endfunction

  function automatic run_config random_config(int policy);
    run_config config_;
    config_ = new();
    config_.policy = policy;
    config_.window = $urandom_range(0, 3) == 0 ? $urandom_range(1, 1048) : $urandom_range(100, 400);
    config_.separation = $urandom_range(0, 3) == 0 ? $urandom_range(0, 12) : $urandom_range(0, 8);
    config_.delay_ticks = $urandom_range(2, 128);
    config_.seed_coarse = {$urandom(), $urandom()} & 40'hff_ffff_ffff;
    // half of the runs start just before a wrap of the 32-bit time
    if ($urandom_range(0, 1))
      config_.seed_coarse = (config_.seed_coarse | 40'h3f_ffff) - $urandom_range(0, 3000);
    config_.ready_percent = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(20, 95);
    config_.present_percent = $urandom_range(50, 100);
    config_.hold_percent = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(0, 30);
    return config_;
  endfunction

  // tests
  task automatic test_random(string name, int policy, int count, int rate_mode);
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    int            mean_gap;
    int            burst;
    config_ = random_config(policy);
    builder = new();
    case (rate_mode)
      0: mean_gap = $urandom_range(2000, 20000);
      1: mean_gap = $urandom_range(300, 2000);
      default: mean_gap = $urandom_range(200, 400);
    endcase
    burst = rate_mode == 2 ? 3 : 0;
    builder.random_traffic(count, base_time(config_.seed_coarse) - 5000, mean_gap,
                           config_.window + 100, burst, 10, policy == MAX_ENERGY, MARK_TICKS * TICK,
                           base_time(config_.seed_coarse));
    config_.delay_ticks = fitting_delay(builder.singles, config_.delay_ticks, config_.window);
    $display("%s: W %0d, D %0d, policy %0d, separation %0d, gap %0d, ready %0d%%", name,
             config_.window, config_.delay_ticks, policy, config_.separation, mean_gap,
             config_.ready_percent);
    run_and_check(config_, builder.singles, name, run);
  endtask

  task automatic test_window_edges();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    longint        delay;
    config_ = new();
    config_.window = 262;
    config_.delay_ticks = 64;
    config_.separation = 6;
    builder = new();
    delay = 64 * TICK;
    t = base_time(config_.seed_coarse) + 100000;
    // prompt: W in, W + 1 out, W in with the opener on the higher crystal
    builder.add(t, 0, 1, 400);
    builder.add(t + 262, 12, 1, 410);
    t += 200000;
    builder.add(t, 0, 2, 420);
    builder.add(t + 263, 12, 2, 430);
    t += 200000;
    builder.add(t, 12, 3, 440);
    builder.add(t + 262, 0, 3, 450);
    // delayed: 0 and W in, W + 1 and -1 out, an opener on the higher crystal
    t += 200000;
    builder.add(t, 0, 4, 500);
    builder.add(t + delay, 12, 4, 510);
    t += 200000;
    builder.add(t, 0, 5, 520);
    builder.add(t + delay + 262, 12, 5, 530);
    t += 200000;
    builder.add(t, 0, 6, 540);
    builder.add(t + delay + 263, 12, 6, 550);
    t += 200000;
    builder.add(t, 0, 7, 560);
    builder.add(t + delay - 1, 12, 7, 570);
    t += 200000;
    builder.add(t, 12, 8, 580);
    builder.add(t + delay + 100, 0, 8, 590);
    builder.sort_by_time();
    config_.ready_percent = 60;
    run_and_check(config_, builder.singles, "window_edges", run);
    if (run.model.prompt_pairs != 2 || run.model.delayed_pairs != 3)
      $fatal(
          1,
          "window_edges: model found %0d prompt and %0d delayed pairs",
          run.model.prompt_pairs,
          run.model.delayed_pairs
      );
  endtask

  task automatic test_same_crystal();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    config_ = new();
    config_.window = 300;
    config_.delay_ticks = 8;
    builder = new();
    t = base_time(config_.seed_coarse) + 50000;
    // a repeat inside the window neither pairs nor makes a multiple
    builder.add(t, 2, 17, 500);
    builder.add(t + 100, 2, 17, 510);
    builder.add(t + 150, 14, 40, 520);
    // repeat at exactly W; one W + 1 later opens a window of its own
    t += 100000;
    builder.add(t, 3, 9, 600);
    builder.add(t + 300, 3, 9, 610);
    builder.add(t + 601, 3, 9, 620);
    builder.add(t + 650, 15, 9, 630);
    // the repeat rule sees the previous 8 singles only
    t += 100000;
    builder.add(t, 4, 1, 700);
    for (int i = 0; i < 8; i++) builder.add(t + 10 + i, 5 + i, 2, 700 + i);
    builder.add(t + 20, 4, 1, 710);
    builder.sort_by_time();
    for (int policy = 0; policy < 3; policy++) begin
      config_.policy = policy;
      config_.ready_percent = 50 + 20 * policy;
      run_and_check(config_, builder.singles, $sformatf("same_crystal policy %0d", policy), run);
      if (run.model.repeat_hit[1] != 1 || run.model.repeat_hit[4] != 1 || run.model.repeat_hit[5] != 0 ||
          run.model.repeat_hit[16] != 0)
        $fatal(1, "same_crystal: model repeat hits are wrong");
    end
  endtask

  task automatic test_followers();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    config_ = new();
    config_.window = 400;
    config_.delay_ticks = 4;
    config_.separation = 2;
    builder = new();
    t = base_time(config_.seed_coarse) + 50000;
    // opener and 8 followers, the last at W
    builder.add(t, 0, 0, 1000);
    for (int i = 1; i <= 8; i++) builder.add(t + 50 * i, 2 + i, i, 1000 + 37 * i % 300);
    // opener, 8 followers and a ninth inside: truncated
    t += 100000;
    builder.add(t, 0, 20, 900);
    for (int i = 1; i <= 9; i++) builder.add(t + 40 * i, 2 + i, 20 + i, 800 + 13 * i);
    // 8 followers and a ninth at W + 1: not truncated
    t += 100000;
    builder.add(t, 0, 40, 900);
    for (int i = 1; i <= 8; i++) builder.add(t + 40 * i, 2 + i, 40 + i, 800 + 13 * i);
    builder.add(t + 401, 12, 60, 999);
    // 20 singles inside one window
    t += 100000;
    for (int i = 0; i < 20; i++) builder.add(t + 15 * i, i % 24, 100 + i, 500 + i);
    // the same shapes for delayed windows
    t += 100000;
    builder.add(t, 0, 70, 1000);
    t += 4 * TICK;
    for (int i = 0; i < 9; i++) builder.add(t + 40 * i, 2 + i, 71 + i, 700 + 17 * i);
    builder.sort_by_time();
    for (int policy = 0; policy < 3; policy++) begin
      config_.policy = policy;
      config_.ready_percent = 40 + 30 * policy;
      run_and_check(config_, builder.singles, $sformatf("followers policy %0d", policy), run);
      if (run.model.prompt_truncations < 2 || run.model.delayed_truncations < 1)
        $fatal(
            1,
            "followers: model found %0d prompt and %0d delayed truncations",
            run.model.prompt_truncations,
            run.model.delayed_truncations
        );
    end
  endtask

  task automatic test_max_energy_ties();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    config_ = new();
    config_.policy = MAX_ENERGY;
    config_.window = 300;
    config_.delay_ticks = 16;
    config_.separation = 6;
    builder = new();
    t = base_time(config_.seed_coarse) + 50000;
    // two followers of equal top energy: the earlier one
    builder.add(t, 0, 1, 500);
    builder.add(t + 10, 8, 1, 700);
    builder.add(t + 20, 10, 1, 900);
    builder.add(t + 30, 12, 1, 900);
    // the highest follower is too close to the opener: the best good one
    t += 100000;
    builder.add(t, 0, 2, 500);
    builder.add(t + 10, 2, 2, 4000);
    builder.add(t + 20, 9, 2, 800);
    builder.add(t + 30, 15, 2, 810);
    // no good follower at all
    t += 100000;
    builder.add(t, 0, 3, 500);
    builder.add(t + 10, 1, 3, 4000);
    builder.add(t + 20, 23, 3, 800);
    // ties of all followers
    t += 100000;
    builder.add(t, 5, 4, 500);
    for (int i = 0; i < 6; i++) builder.add(t + 10 + i, 11 + i, 4, 1234);
    builder.sort_by_time();
    run_and_check(config_, builder.singles, "max_energy_ties", run);
    if (run.model.prompt_pairs != 3 || run.model.prompts[0].word[11:0] != 900 ||
        run.model.prompts[0].word[48:36] != 10 * 256 + 1)
      $fatal(
          1,
          "max_energy_ties: model chose %0d pairs, first %s",
          run.model.prompt_pairs,
          describe(
              run.model.prompts[0].word
          )
      );
  endtask

  // Pairs 40 ms apart under KILL_MULTIPLES. The second pair comes when the
  // 32-bit difference to the last opener reads as negative.
  task automatic test_gap_40ms();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    longint        gap;
    config_ = new();
    config_.policy = KILL_MULTIPLES;
    config_.window = 262;
    config_.delay_ticks = 64;
    config_.ready_percent = 70;
    builder = new();
    gap = 40 * 64000 * TICK;
    t = base_time(config_.seed_coarse) + 50000;
    builder.add(t, 0, 1, 500);
    builder.add(t + 100, 12, 1, 510);
    builder.add(t + 64 * TICK + 50, 13, 1, 515);
    t += gap;
    builder.add(t, 0, 1, 520);
    builder.add(t + 100, 12, 1, 530);
    builder.add(t + 64 * TICK + 50, 13, 1, 535);
    // one more 2^32 + 100 LSB after the first on the same crystal, which the
    // 32-bit difference would call a repeat hit
    t = builder.singles[0].t + (64'd1 << 32) + 100;
    builder.add(t, 0, 1, 540);
    builder.add(t + 100, 12, 1, 550);
    builder.add(t + 64 * TICK + 50, 13, 1, 555);
    builder.sort_by_time();
    run_and_check(config_, builder.singles, "gap_40ms", run);
    if (run.model.prompt_pairs != 3 || run.model.delayed_pairs != 3)
      $fatal(
          1,
          "gap_40ms: model found %0d prompt and %0d delayed pairs",
          run.model.prompt_pairs,
          run.model.delayed_pairs
      );
  endtask

  // Marks over several milliseconds, with pairs keyed exactly at a mark.
  task automatic test_marks();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        mark;
    longint        delay;
    config_ = new();
    config_.window = 262;
    config_.delay_ticks = 32;
    config_.seed_coarse = 40'h00_3fff_0123;
    config_.ready_percent = 50;
    builder = new();
    delay = 32 * TICK;
    mark = (config_.seed_coarse + 2 * MARK_TICKS) * TICK;
    // prompt opener and delayed key on the mark key
    builder.add(mark - delay, 0, 1, 500);
    builder.add(mark, 0, 2, 510);
    builder.add(mark + 100, 12, 2, 520);
    builder.add(mark + 200, 13, 3, 530);
    // a pair just before the next mark
    mark += MARK_TICKS * TICK;
    builder.add(mark - 10, 3, 5, 600);
    builder.add(mark + 5, 15, 5, 610);
    builder.random_traffic(builder.singles.size() + 300, base_time(config_.seed_coarse) - 3000,
                           1500000, 300, 0, 5, 0, MARK_TICKS * TICK, base_time(config_.seed_coarse
                           ));
    config_.tail_bound = (config_.seed_coarse + 6 * MARK_TICKS) * TICK + 262 + 1;
    run_and_check(config_, builder.singles, "marks", run);
    if (run.model.marks.size() != 7)
      $fatal(1, "marks: model expects %0d marks", run.model.marks.size());
  endtask

  // The drain emits a mark only when the last bound lies beyond its key + W.
  task automatic test_drain();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        mark;
    for (int variant = 0; variant < 4; variant++) begin
      config_ = new();
      config_.window = 500;
      config_.delay_ticks = 2;
      config_.seed_coarse = 40'h12_3456_789a + variant;
      config_.ready_percent = 30 + 20 * variant;
      builder = new();
      mark = (config_.seed_coarse + MARK_TICKS) * TICK;
      builder.add(mark - 400, 0, 1, 500);
      builder.add(mark - 300, 12, 1, 510);
      builder.add(mark + 100, 6, 2, 520);
      builder.add(mark + 200, 18, 2, 530);
      builder.add(mark + 400, 1, 4, 540);
      case (variant)
        0: config_.tail_bound = mark + 500;
        1: config_.tail_bound = mark + 501;
        2: config_.tail_bound = mark + 400;
        default: config_.tail_bound = mark + 50000;
      endcase
      config_.tail_cycles = $urandom_range(0, 30);
      run_and_check(config_, builder.singles, $sformatf("drain variant %0d", variant), run);
      if (run.model.marks.size() != (variant == 1 || variant == 3 ? 2 : 1))
        $fatal(1, "drain: model expects %0d marks", run.model.marks.size());
    end
  endtask

  // Singles offered every cycle without back-pressure. The unit must sustain
  // 48 Mcps (0.75 singles a cycle), here with some margin.
  task automatic test_throughput();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    config_ = new();
    config_.window = 262;
    config_.delay_ticks = 64;
    config_.policy = TAKE_ALL_GOODS;
    builder = new();
    builder.random_traffic(20000, base_time(config_.seed_coarse), 2400, 300, 0, 0, 0,
                           MARK_TICKS * TICK, base_time(config_.seed_coarse));
    run_and_check(config_, builder.singles, "throughput", run);
    if (run.busy_cycles * 4 > builder.singles.size() * 5)
      $fatal(1, "throughput: %0d singles took %0d cycles", builder.singles.size(), run.busy_cycles);
  endtask

  // Singles offered every cycle at about 64 Mcps of stream time. Under
  // TAKE_ALL_GOODS the unit must take at least 0.95 singles a cycle while the
  // output is not backpressured. MIN_MOD_SEP 1 gives about 0.4 pairs a single
  // and MIN_MOD_SEP 6, the scanner's fan, about 0.2.
  task automatic test_rate_take_all(string name, int separation);
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    longint        input_cycles;
    config_ = new();
    config_.window = 262;
    config_.delay_ticks = 64;
    config_.policy = TAKE_ALL_GOODS;
    config_.separation = separation;
    builder = new();
    t = base_time(config_.seed_coarse);
    for (int i = 0; i < 20000; i++) begin
      t += $urandom_range(0, 2048);
      builder.add(t, $urandom_range(0, 23), $urandom_range(0, 255), $urandom_range(0, 4095));
    end
    run_and_check(config_, builder.singles, name, run);
    input_cycles = run.last_take_cycle - run.first_offer_cycle + 1;
    $display("%s: %0d singles in %0d input cycles, %0.4f singles a cycle, %0d prompt and %0d delayed pairs",
             name, builder.singles.size(), input_cycles,
             real'(builder.singles.size()) / input_cycles, run.model.prompt_pairs,
             run.model.delayed_pairs);
    if (real'(builder.singles.size()) < 0.95 * input_cycles)
      $fatal(1, "%s: %0d singles took %0d input cycles", name, builder.singles.size(),
             input_cycles);
  endtask

  // A slot must stay allocated while a decided window still names it. Clusters
  // of nine singles within W give TAKE_ALL_GOODS windows with eight followers,
  // prompt and delayed, while the input is offered every cycle and the output
  // is held back at random.
  task automatic test_eight_followers_backpressure();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    config_ = new();
    config_.window = 262;
    config_.delay_ticks = 32;
    config_.policy = TAKE_ALL_GOODS;
    config_.separation = 1;
    config_.ready_percent = 40 + $urandom_range(0, 20);
    builder = new();
    t = base_time(config_.seed_coarse) + 2000;
    for (int cluster = 0; cluster < 300; cluster++) begin
      int first_module;
      first_module = $urandom_range(0, 23);
      for (int i = 0; i < 9; i++)
        builder.add(t + 20 * i, (first_module + 2 * i) % 24, $urandom_range(0, 255),
                    $urandom_range(0, 4095));
      t += 4 * TICK;
    end
    run_and_check(config_, builder.singles, "eight_followers_backpressure", run);
    if (run.model.prompt_multiples < 300 * 7)
      $fatal(1, "eight_followers_backpressure: only %0d prompt multiples",
             run.model.prompt_multiples);
    if (run.stall_cycles == 0) $fatal(1, "eight_followers_backpressure: the input never stalled");
  endtask

  // Edges before the stream has a bound wait for it and carry its time.
  task automatic test_gates_before_bound();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    int            early_edges;
    config_ = random_config(KILL_MULTIPLES);
    config_.gates = 1;
    config_.gate_start = 5;
    config_.bound_lag_cycles = 250;
    config_.ready_percent = 80;
    builder = new();
    builder.random_traffic(3000, base_time(config_.seed_coarse) + 100 * TICK, 1500, 300, 0, 5, 0,
                           MARK_TICKS * TICK, base_time(config_.seed_coarse));
    config_.delay_ticks = fitting_delay(builder.singles, config_.delay_ticks, config_.window);
    run_and_check(config_, builder.singles, "gates_before_bound", run);
    early_edges = 0;
    foreach (run.gate_edges[e]) if (run.gate_edges[e].cycle < config_.bound_lag_cycles) early_edges++;
    if (early_edges == 0) $fatal(1, "gates_before_bound: no edge came before the bound");
  endtask

  // 200 openers well within D, so the first 128 fill the delay buffer
  task automatic test_delay_overflow();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    longint        t;
    for (int policy = 0; policy < 2; policy++) begin
      config_ = new();
      config_.policy = policy;
      config_.window = 100;
      config_.delay_ticks = 128;
      config_.ready_percent = 70;
      builder = new();
      t = base_time(config_.seed_coarse) + 10000;
      for (int i = 0; i < 200; i++) builder.add(t + 150 * i, i % 24, i % 200, 1000 + i);
      t += 30 * 64000 * TICK;
      for (int i = 0; i < 200; i++) builder.add(t + 150 * i, (i + 12) % 24, i % 200, 2000 + i);
      run_and_check(config_, builder.singles, $sformatf("delay_overflow policy %0d", policy), run);
      if (run.model.delay_overflows != 144)
        $fatal(1, "delay_overflow: model found %0d", run.model.delay_overflows);
    end
  endtask

  task automatic test_gates();
    run_config     config_;
    stream_builder builder;
    deferred_run   run;
    config_ = random_config(KILL_MULTIPLES);
    config_.gates = 1;
    config_.ready_percent = 80;
    builder = new();
    builder.random_traffic(6000, base_time(config_.seed_coarse), 1500, 300, 0, 5, 0,
                           MARK_TICKS * TICK, base_time(config_.seed_coarse));
    config_.delay_ticks = fitting_delay(builder.singles, config_.delay_ticks, config_.window);
    run_and_check(config_, builder.singles, "gates", run);
    if (run.gate_words.size() < 20) $fatal(1, "gates: only %0d gate words", run.gate_words.size());
  endtask

  initial begin
    string name;
    int    seed;
    if (!$value$plusargs("TEST=%s", name)) name = "random_take_all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    bus.rst_n   = 0;
    bus.gate_in = '0;
    case (name)
      "random_take_all":
      for (int mode = 0; mode < 3; mode++)
      test_random($sformatf("%s rate %0d", name, mode), TAKE_ALL_GOODS, 4000, mode);
      "random_kill_multiples":
      for (int mode = 0; mode < 3; mode++)
      test_random($sformatf("%s rate %0d", name, mode), KILL_MULTIPLES, 4000, mode);
      "random_max_energy":
      for (int mode = 0; mode < 3; mode++)
      test_random($sformatf("%s rate %0d", name, mode), MAX_ENERGY, 4000, mode);
      "window_edges": test_window_edges();
      "same_crystal": test_same_crystal();
      "followers": test_followers();
      "max_energy_ties": test_max_energy_ties();
      "gap_40ms": test_gap_40ms();
      "marks": test_marks();
      "drain": test_drain();
      "throughput": test_throughput();
      "rate_take_all": test_rate_take_all(name, 1);
      "rate_take_all_fan": test_rate_take_all(name, 6);
      "eight_followers_backpressure": test_eight_followers_backpressure();
      "gates": test_gates();
      "gates_before_bound": test_gates_before_bound();
      "delay_overflow": test_delay_overflow();
      default: $fatal(1, "unknown test %s", name);
    endcase
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
