// what happened to one link transfer of a run
typedef enum int {
  BCP_FATE_STORED,
  BCP_FATE_HEARTBEAT,
  BCP_FATE_STALE,
  BCP_FATE_LATE,
  BCP_FATE_RANGE,
  BCP_FATE_LINK_ERROR,
  BCP_FATE_TIMED_OUT,
  BCP_FATE_DISABLED
} bcp_fate_e;

typedef struct {
  longint      time_u;
  int          module_id;
  int          crystal;
  int          energy;
  int          xfer;
  int          merged;
  logic [49:0] time50;
} bcp_model_single_t;

typedef enum int {
  BCP_TOKEN_MARK = 0,
  BCP_TOKEN_DELAYED = 1,
  BCP_TOKEN_PROMPT = 2
} bcp_token_kind_e;

typedef struct {
  longint          key;
  bcp_token_kind_e kind;
  int              opener;
  int              follower;
  logic [63:0]     word;
  bit              optional;
} bcp_token_t;

typedef struct {
  int  opener;
  bit  delayed;
  int  followers[$];
  bit  truncated;
  bit  multiple;
  int  pairs;
} bcp_window_t;

// counters in register order from SINGLES_IN
typedef enum int {
  BCP_CNT_SINGLES_IN,
  BCP_CNT_ACCEPTED,
  BCP_CNT_REJECTED,
  BCP_CNT_DROPPED,
  BCP_CNT_SORTER_OVERFLOWS,
  BCP_CNT_PROMPTS,
  BCP_CNT_DELAYS,
  BCP_CNT_PROMPT_MULTIPLES,
  BCP_CNT_DELAYED_MULTIPLES,
  BCP_CNT_PROMPT_TRUNCATED,
  BCP_CNT_DELAYED_TRUNCATED,
  BCP_CNT_DELAY_OVERFLOWS,
  BCP_CNT_OUT_OF_RANGE,
  BCP_CNT_SATURATED,
  BCP_CNT_LIST_LOST,
  BCP_CNT_BUS_ERRORS
} bcp_counter_e;

localparam int BCP_COUNTERS = 16;

typedef int bcp_index_q_t[$];

function automatic string bcp_counter_name(int index);
  bcp_counter_e counter;
  counter = bcp_counter_e'(index);
  return counter.name().substr(8, counter.name().len() - 1);
endfunction

function automatic logic [11:0] bcp_counter_addr(int index);
  return BCP_REG_SINGLES_IN + 12'(4 * index);
endfunction

// list words
function automatic logic [63:0] bcp_mark_word(logic [39:0] coarse);
  return {3'b100, 21'd0, coarse};
endfunction

function automatic logic [63:0] bcp_gate_word(int input_index, bit level, logic [39:0] coarse);
  return {3'b101, 18'd0, level, 2'(input_index), coarse};
endfunction

function automatic logic [63:0] bcp_pair_word(bit delayed, int crystal_a, int crystal_b, int dt,
                                              int energy_a, int energy_b);
  logic [63:0] word;
  word = '0;
  word[62] = delayed;
  word[`BCP_WORD_XTAL_A] = 13'(crystal_a);
  word[`BCP_WORD_XTAL_B] = 13'(crystal_b);
  word[`BCP_WORD_DT] = 12'(dt);
  word[`BCP_WORD_ENERGY_A] = 12'(energy_a);
  word[`BCP_WORD_ENERGY_B] = 12'(energy_b);
  return word;
endfunction

// A ternary of two string literals pads the shorter one, so notes go through here.
function automatic string bcp_note(bit show, string text);
  if (!show) return "";
  return {" (", text, ")"};
endfunction

function automatic string bcp_word_text(logic [63:0] word);
  logic signed [11:0] dt;
  string kind;
  dt = word[`BCP_WORD_DT];
  kind = word[62] ? "delayed" : "prompt";
  case (word[63:61])
    3'b100: return $sformatf("mark %0d", word[39:0]);
    3'b101: return $sformatf("gate in%0d=%0d at %0d", word[41:40], word[42], word[39:0]);
    3'b110: return $sformatf("loss %0d", word[31:0]);
    3'b111: return $sformatf("bad type %016h", word);
    default:
      return $sformatf("%s %0d-%0d dt %0d e %0d/%0d", kind, word[61:49], word[48:36], dt,
                       word[23:12], word[11:0]);
  endcase
endfunction

class bcp_model;

  // settings
  logic [23:0] module_en = 24'hFF_FFFF;
  int          link_timeout = 100;
  int          coinc_win = 262;
  int          delay_ofs = 64;
  int          policy = 0;
  int          min_mod_sep = 6;
  bit          list_en = 1'b1;
  int          e_lo = 0;
  int          e_hi = 4095;

  // calibration entries {offset, gain} by global crystal; absent ones are unit gain
  logic [25:0] calibration[int];

  // the run
  longint unsigned start_cycle;
  longint unsigned stop_cycle;
  bcp_link_xfer_t  xfers[$];

  // the cycle in which each transfer (key cycle * 32 + lane) left its input
  // register, where the testbench saw it
  longint unsigned leave_at[longint unsigned];

  // the first cycle in which the word of each transfer was offered, where the
  // testbench saw it
  longint unsigned offer_at[longint unsigned];

  // results per transfer
  bcp_fate_e fate[$];
  longint    xfer_time_u[$];
  longint    lane_bound_u[$];

  // lanes
  bit          seeded;
  int          seed_xfer;
  logic [39:0] seed_coarse;
  longint      seed_key_u;
  logic [31:0] reference32;
  longint      max_kept_u;
  bit          any_kept;
  int          undetermined_words;

  // +MODEL_TRACE lists the fate of every transfer
  bit          trace;

  // Forced sorter releases are modelled only where a test asks for it. They
  // depend on the words alone, because an entry above B cannot leave, so a
  // full sorter of such entries is an overflow whatever the merge does.
  bit          model_sorter = 0;
  int          sorter_depth = 8;

  // words this close to the range limit, in LSB beyond the span in which they
  // can be checked, are left undetermined
  longint      range_margin = 256 * 1024;
  logic [23:0] timeout_status;
  logic [23:0] link_error_status;
  logic [23:0] drop_status;
  logic [23:0] drop_status_free;
  logic [23:0] link_error_status_free;
  logic [23:0] timeout_status_free;
  int          ambiguous_timeouts;

  // stream and coincidences
  bcp_model_single_t stream[$];
  bit                repeat_hit[$];
  bcp_window_t       prompt_windows[$];
  bcp_window_t       delayed_windows[$];
  bcp_token_t        tokens[$];
  bcp_token_t        pair_tokens[$];
  int                certain_tokens;

  // The delay buffer is modelled only where a test asks for it. An opener is
  // certainly awaiting its decision while t_y + D + W is at or after the
  // entering single, since the stream bound cannot pass that single before it
  // enters. Any other admitted opener may or may not have left, and a single
  // that meets a full buffer only under that doubt is counted as unsure.
  bit                model_delay_buffer = 0;
  int                delay_buffer_depth = 128;
  int                unsure_delay_overflows;

  int unsigned counter[BCP_COUNTERS];
  bit          counter_known[BCP_COUNTERS];

  function void set_run(const ref bcp_link_xfer_t all[$], input longint unsigned start,
                        input longint unsigned stop);
    start_cycle = start;
    stop_cycle = stop;
    xfers.delete();
    foreach (all[i]) if (all[i].cycle > start && all[i].cycle <= stop) xfers.push_back(all[i]);
    sort_xfers();
  endfunction

  // cycle order, lane order within a cycle, arrival order within a lane
  function void sort_xfers();
    bcp_link_xfer_t sorted[$];
    int index[$];
    foreach (xfers[i]) index.push_back(i);
    index = merge_sort(index, 1);
    foreach (index[i]) sorted.push_back(xfers[index[i]]);
    xfers = sorted;
  endfunction

  function longint time_delay();
    return longint'(delay_ofs) * 1024;
  endfunction

  // ordering used by the sorts: 1 xfers by cycle and lane, 2 singles by time
  // and module, 3 calibrated singles by time and merge order
  function bit comes_first(int mode, int a, int b);
    if (mode == 1) begin
      if (xfers[a].cycle != xfers[b].cycle) return xfers[a].cycle < xfers[b].cycle;
      if (xfers[a].lane != xfers[b].lane) return xfers[a].lane < xfers[b].lane;
      return a < b;
    end
    if (stream[a].time_u != stream[b].time_u) return stream[a].time_u < stream[b].time_u;
    if (mode == 3) return stream[a].merged < stream[b].merged;
    if (stream[a].module_id != stream[b].module_id) return stream[a].module_id < stream[b].module_id;
    return stream[a].xfer < stream[b].xfer;
  endfunction

  function automatic void merge_halves(ref int index[$], input int mode, input int low,
                                       input int middle, input int high);
    int left[$];
    int right[$];
    int l;
    int r;
    for (int i = low; i < middle; i++) left.push_back(index[i]);
    for (int i = middle; i < high; i++) right.push_back(index[i]);
    l = 0;
    r = 0;
    for (int i = low; i < high; i++) begin
      if (r >= right.size() || (l < left.size() && !comes_first(mode, right[r], left[l])))
        index[i] = left[l++];
      else index[i] = right[r++];
    end
  endfunction

  function automatic bcp_index_q_t merge_sort(int index[$], int mode);
    for (int width = 1; width < index.size(); width *= 2)
      for (int low = 0; low < index.size(); low += 2 * width) begin
        int middle;
        int high;
        middle = (low + width < index.size()) ? low + width : index.size();
        high = (low + 2 * width < index.size()) ? low + 2 * width : index.size();
        if (middle < high) merge_halves(index, mode, low, middle, high);
      end
    return index;
  endfunction

  function void clear_results();
    fate.delete();
    xfer_time_u.delete();
    lane_bound_u.delete();
    stream.delete();
    repeat_hit.delete();
    prompt_windows.delete();
    delayed_windows.delete();
    tokens.delete();
    pair_tokens.delete();
    certain_tokens = 0;
    seeded = 0;
    seed_xfer = -1;
    seed_coarse = '0;
    seed_key_u = 0;
    max_kept_u = 0;
    any_kept = 0;
    undetermined_words = 0;
    timeout_status = '0;
    link_error_status = '0;
    drop_status = '0;
    drop_status_free = '0;
    link_error_status_free = '0;
    timeout_status_free = '0;
    ambiguous_timeouts = 0;
    unsure_delay_overflows = 0;
    foreach (counter[i]) begin
      counter[i] = 0;
      counter_known[i] = 1'b1;
    end
    counter_known[BCP_CNT_LIST_LOST] = 1'b0;
  endfunction

  function void predict();
    clear_results();
    run_lanes();
    build_stream();
    calibrate();
    find_repeat_hits();
    open_windows();
    build_tokens();
  endfunction

  // the coarse time of a position in unwrapped time, for marks and gate words
  function logic [39:0] coarse_at(longint time_u);
    longint ticks;
    ticks = (time_u - seed_key_u) >>> 10;
    return seed_coarse + 40'(ticks);
  endfunction

  // Where the testbench did not see it, a word is taken to leave at once.
  function longint unsigned leave_cycle(int index);
    longint unsigned key;
    key = xfers[index].cycle * 32 + longint'(xfers[index].lane);
    return leave_at.exists(key) ? leave_at[key] : xfers[index].cycle + 1;
  endfunction

  // The first cycle a word was offered. Where the testbench did not see the
  // offer, it is the transfer.
  function longint unsigned offer_cycle(int index);
    longint unsigned key;
    key = xfers[index].cycle * 32 + longint'(xfers[index].lane);
    return offer_at.exists(key) ? offer_at[key] : xfers[index].cycle;
  endfunction

  // The timer counts microsecond ticks of unknown phase. With between low and
  // high cycles counted, a lane has certainly timed out once low passes
  // LINK_TIMEOUT us, and certainly not while high stays below LINK_TIMEOUT - 1.
  function int timer_verdict(longint unsigned low, longint unsigned high);
    longint unsigned first;
    longint unsigned last;
    if (link_timeout == 0) return 0;
    first = longint'(link_timeout - 1) * 64;
    last = longint'(link_timeout) * 64 + 4;
    first = first > 4 ? first - 4 : 0;
    if (low > last) return 1;
    if (high >= first) return -1;
    return 0;
  endfunction

  // The transfer that seeds the run clock: the first one of an enabled lane
  // that carries a single or a heartbeat, the lowest lane on a tie.
  function int find_seed();
    foreach (xfers[i])
      if (module_en[xfers[i].lane] && !xfers[i].word[71]) return i;
    return -1;
  endfunction

  // R in unwrapped time, zero at the seed's own check
  function longint run_clock_u(longint unsigned cycle);
    longint unsigned seed_cycle;
    seed_cycle = xfers[seed_xfer].cycle;
    if (cycle <= seed_cycle + 1) return 0;
    return longint'(cycle - seed_cycle - 1) * 1024;
  endfunction

  // A word is checked in the cycle it leaves its input register. A word
  // whose verdict changes within the margin either side is undetermined.
  function int range_verdict(int index, output longint time_u);
    localparam longint Limit = 64'sd1 << 24;
    longint low_u;
    longint most_ahead;
    longint least_ahead;
    logic [31:0] difference;
    low_u = run_clock_u(leave_cycle(index)) - range_margin;
    difference = xfers[index].word[31:0] - (reference32 + 32'(low_u));
    most_ahead = longint'($signed(difference));
    least_ahead = most_ahead - 2 * range_margin;
    time_u = low_u + most_ahead;
    if (least_ahead >= -Limit && most_ahead < Limit) return 1;
    if (least_ahead >= Limit || most_ahead < -Limit) return 0;
    return -1;
  endfunction

  function void run_lanes();
    bit          lane_seeded[24];
    longint      bound_u[24];
    bit          lane_timed_out[24];
    longint unsigned idle_low[24];
    longint unsigned idle_high[24];
    longint unsigned empty_from[24];
    longint      held[24][$];

    for (int lane = 0; lane < 24; lane++) begin
      lane_seeded[lane] = 0;
      bound_u[lane] = 0;
      lane_timed_out[lane] = 0;
      idle_low[lane] = 0;
      idle_high[lane] = 0;
      empty_from[lane] = start_cycle;
    end

    // run clock
    seed_xfer = find_seed();
    if (seed_xfer >= 0) begin
      seeded = 1;
      reference32 = xfers[seed_xfer].word[31:0];
      seed_coarse = xfers[seed_xfer].word[49:10];
      seed_key_u = -longint'(xfers[seed_xfer].word[9:0]);
    end

    foreach (xfers[i]) begin
      int          lane;
      logic [71:0] word;
      logic [1:0]  kind;
      logic [31:0] time32;
      logic [31:0] distance;
      longint      time_u;
      bcp_fate_e   outcome;
      int          verdict;
      int          in_range;
      longint unsigned stay;
      bit          direct;
      longint unsigned ahead_low;
      longint unsigned ahead_high;

      lane = xfers[i].lane;
      word = xfers[i].word;
      kind = word[71:70];
      time32 = word[31:0];
      time_u = 0;

      if (!module_en[lane]) begin
        fate.push_back(BCP_FATE_DISABLED);
        xfer_time_u.push_back(0);
        lane_bound_u.push_back(bound_u[lane]);
        continue;
      end

      // The timer counts every cycle after the last kept word except those
      // in which a checked word waits. A word is checked within four cycles
      // of its offer and taken in the next unless it waits, and a word that
      // waits is checked at least twice, so it stays four cycles or more and
      // a stay of more than five means that it waited. A link error word
      // never waits, and neither does a range error once R is known. A word
      // inside the uncertain band is judged as if the lane were still open,
      // which is exact unless the word is kept.
      stay = leave_cycle(i) - offer_cycle(i);
      direct = kind[1] || stay <= 3 ||
          (offer_cycle(i) > xfers[seed_xfer].cycle + 1 && range_verdict(i, time_u) == 0);
      ahead_low = direct && stay > 2 ? stay - 2 : 0;
      ahead_high = direct ? ahead_low : stay <= 5 ? stay - 2 : 3;
      if (offer_cycle(i) > empty_from[lane]) begin
        idle_low[lane] += offer_cycle(i) - empty_from[lane];
        idle_high[lane] += offer_cycle(i) - empty_from[lane];
      end
      empty_from[lane] = leave_cycle(i);
      verdict = 0;
      if (!lane_timed_out[lane]) begin
        verdict = timer_verdict(idle_low[lane] + ahead_low, idle_high[lane] + ahead_high);
        if (verdict > 0) begin
          lane_timed_out[lane] = 1;
          timeout_status[lane] = 1'b1;
        end
        if (verdict < 0) begin
          timeout_status_free[lane] = 1'b1;
          drop_status_free[lane] = 1'b1;
          link_error_status_free[lane] = 1'b1;
        end
      end

      // a word that waited counts the cycles before its first check and its transfer
      idle_low[lane] += direct ? stay : 1;
      idle_high[lane] += direct || stay <= 5 ? stay : 4;

      if (kind == BCP_KIND_SINGLE) counter[BCP_CNT_SINGLES_IN]++;

      if (lane_timed_out[lane]) begin
        if (kind == BCP_KIND_SINGLE) begin
          counter[BCP_CNT_DROPPED]++;
          drop_status_free[lane] = 1'b1;
        end
        if (kind[1]) link_error_status_free[lane] = 1'b1;
        fate.push_back(BCP_FATE_TIMED_OUT);
        xfer_time_u.push_back(0);
        lane_bound_u.push_back(bound_u[lane]);
        continue;
      end

      if (kind[1]) begin
        link_error_status[lane] = 1'b1;
        fate.push_back(BCP_FATE_LINK_ERROR);
        xfer_time_u.push_back(0);
        lane_bound_u.push_back(bound_u[lane]);
        continue;
      end

      // range check against R, then the lane bound
      in_range = range_verdict(i, time_u);
      if (in_range < 0) undetermined_words++;
      if (in_range == 0) outcome = kind == BCP_KIND_SINGLE ? BCP_FATE_RANGE : BCP_FATE_STALE;
      else if (!lane_seeded[lane]) begin
        lane_seeded[lane] = 1;
        bound_u[lane] = (kind == BCP_KIND_SINGLE) ? time_u - 16777 : time_u;
        outcome = (kind == BCP_KIND_SINGLE) ? BCP_FATE_STORED : BCP_FATE_HEARTBEAT;
        if (kind == BCP_KIND_SINGLE) held[lane].push_back(time_u);
      end else begin
        distance = time32 - 32'(bound_u[lane] + longint'(reference32));
        if (kind == BCP_KIND_HEARTBEAT) begin
          if (distance == 0 || distance[31]) outcome = BCP_FATE_STALE;
          else begin
            outcome = BCP_FATE_HEARTBEAT;
            bound_u[lane] = time_u;
          end
        end else if (distance[31]) outcome = BCP_FATE_LATE;
        else begin
          outcome = BCP_FATE_STORED;
          if (model_sorter && held[lane].size() >= sorter_depth) begin
            counter[BCP_CNT_SORTER_OVERFLOWS]++;
            bound_u[lane] = held[lane][0];
            foreach (held[lane][k]) if (held[lane][k] < bound_u[lane]) bound_u[lane] = held[lane][k];
            if (time_u < bound_u[lane]) outcome = BCP_FATE_LATE;
          end
          if (outcome == BCP_FATE_STORED) begin
            held[lane].push_back(time_u);
            if (time_u - 16777 > bound_u[lane]) bound_u[lane] = time_u - 16777;
          end
        end
      end

      // entries at or below B leave without an overflow
      begin
        longint above[$];
        foreach (held[lane][k]) if (held[lane][k] > bound_u[lane]) above.push_back(held[lane][k]);
        held[lane] = above;
      end

      case (outcome)
        BCP_FATE_STORED, BCP_FATE_HEARTBEAT: begin
          if (verdict < 0) ambiguous_timeouts++;
          idle_low[lane] = 0;
          idle_high[lane] = 0;
          if (!any_kept || time_u > max_kept_u) max_kept_u = time_u;
          any_kept = 1;
        end
        BCP_FATE_LATE, BCP_FATE_RANGE: begin
          counter[BCP_CNT_DROPPED]++;
          drop_status[lane] = 1'b1;
        end
        default: ;
      endcase
      fate.push_back(outcome);
      xfer_time_u.push_back(time_u);
      lane_bound_u.push_back(bound_u[lane]);
      if (trace)
        $display("model: cycle %0d lane %0d left %0d idle %0d to %0d time %0d bound %0d %s",
                 xfers[i].cycle, lane, leave_cycle(i), idle_low[lane], idle_high[lane], time_u,
                 bound_u[lane], outcome.name());
    end

    // quiet lanes up to the drain
    for (int lane = 0; lane < 24; lane++) begin
      int verdict;
      longint unsigned quiet;
      if (!module_en[lane] || lane_timed_out[lane]) continue;
      quiet = stop_cycle > empty_from[lane] ? stop_cycle - empty_from[lane] : 0;
      verdict = timer_verdict(idle_low[lane] + quiet, idle_high[lane] + quiet);
      if (verdict < 0) timeout_status_free[lane] = 1'b1;
      if (verdict > 0) timeout_status[lane] = 1'b1;
    end
  endfunction

  function void build_stream();
    bcp_model_single_t kept[$];
    int index[$];
    foreach (xfers[i]) begin
      bcp_model_single_t single;
      if (fate[i] != BCP_FATE_STORED) continue;
      single.time_u = xfer_time_u[i];
      single.module_id = xfers[i].lane;
      single.crystal = int'(xfers[i].word[57:50]);
      single.energy = int'(xfers[i].word[69:58]);
      single.xfer = i;
      single.time50 = xfers[i].word[49:0];
      kept.push_back(single);
    end
    stream = kept;
    foreach (stream[i]) index.push_back(i);
    index = merge_sort(index, 2);
    foreach (index[i]) begin
      stream[i] = kept[index[i]];
      stream[i].merged = i;
    end
  endfunction

  // Gain and energy window, then the offset. With no forced re-sort release
  // the calibrated stream is the merged one re-sorted by time.
  function void calibrate();
    bcp_model_single_t accepted[$];
    int index[$];
    foreach (stream[i]) begin
      bcp_model_single_t single;
      logic [25:0] entry;
      longint unsigned energy;
      single = stream[i];
      entry = calibration.exists(global_crystal(i)) ? calibration[global_crystal(i)] : 26'h4000;
      energy = (longint'(single.energy) * entry[15:0]) >> 14;
      if (energy > 4095) energy = 4095;
      if (energy < e_lo || energy > e_hi) begin
        counter[BCP_CNT_REJECTED]++;
        continue;
      end
      single.energy = int'(energy);
      single.time_u += longint'($signed(entry[25:16]));
      accepted.push_back(single);
    end
    stream = accepted;
    foreach (stream[i]) index.push_back(i);
    index = merge_sort(index, 3);
    foreach (index[i]) stream[i] = accepted[index[i]];
    counter[BCP_CNT_ACCEPTED] = stream.size();
  endfunction

  function int global_crystal(int position);
    return stream[position].module_id * 256 + stream[position].crystal;
  endfunction

  function void find_repeat_hits();
    foreach (stream[i]) begin
      bit hit;
      hit = 0;
      for (int j = i - 1; j >= 0 && j >= i - 8; j--)
        if (global_crystal(j) == global_crystal(i) && stream[i].time_u - stream[j].time_u <= coinc_win)
          hit = 1;
      repeat_hit.push_back(hit);
    end
  endfunction

  function bit good_pair(int a, int b);
    int separation;
    if (stream[a].module_id == stream[b].module_id) return 0;
    separation = stream[a].module_id - stream[b].module_id;
    if (separation < 0) separation = -separation;
    if (24 - separation < separation) separation = 24 - separation;
    return separation >= min_mod_sep;
  endfunction

  // examine 8 singles from first, in the time range [low, low + W]
  function bcp_window_t examine(int opener, bit delayed, int first, longint low);
    bcp_window_t window;
    window.opener = opener;
    window.delayed = delayed;
    window.truncated = 0;
    window.pairs = 0;
    for (int j = first; j < first + 8 && j < stream.size(); j++)
      if (stream[j].time_u >= low && stream[j].time_u <= low + coinc_win && !repeat_hit[j])
        window.followers.push_back(j);
    if (first + 8 < stream.size() && stream[first+8].time_u >= low &&
        stream[first+8].time_u <= low + coinc_win)
      window.truncated = 1;
    window.multiple = window.truncated || window.followers.size() >= 2;
    return window;
  endfunction

  function bit delay_buffer_full(int position, const ref longint waiting[$]);
    int certain;
    if (!model_delay_buffer) return 0;
    certain = 0;
    foreach (waiting[k]) if (waiting[k] >= stream[position].time_u) certain++;
    if (certain >= delay_buffer_depth) return 1;
    if (waiting.size() >= delay_buffer_depth) unsure_delay_overflows++;
    return 0;
  endfunction

  function void open_windows();
    bit     single_window;
    bit     prompt_open;
    bit     delayed_open;
    longint last_prompt;
    longint last_delayed;
    int     first_delayed;
    longint waiting[$];

    single_window = policy != 0;
    prompt_open = 0;
    delayed_open = 0;
    last_prompt = 0;
    last_delayed = 0;
    first_delayed = 0;

    foreach (stream[i]) begin
      longint start;
      if (repeat_hit[i]) continue;

      if (!single_window || !prompt_open || stream[i].time_u > last_prompt + coinc_win) begin
        prompt_windows.push_back(examine(i, 0, i + 1, stream[i].time_u));
        prompt_open = 1;
        last_prompt = stream[i].time_u;
      end

      if ((!single_window || !delayed_open || stream[i].time_u > last_delayed + coinc_win) &&
          delay_buffer_full(i, waiting)) begin
        counter[BCP_CNT_DELAY_OVERFLOWS]++;
      end else if (!single_window || !delayed_open || stream[i].time_u > last_delayed + coinc_win) begin
        if (model_delay_buffer) waiting.push_back(stream[i].time_u + time_delay() + coinc_win);
        start = stream[i].time_u + time_delay();
        while (first_delayed < stream.size() && stream[first_delayed].time_u < start)
          first_delayed++;
        delayed_windows.push_back(examine(i, 1, first_delayed, start));
        delayed_open = 1;
        last_delayed = stream[i].time_u;
      end
    end
  endfunction

  function void window_tokens(bit is_delayed, int index, ref bcp_token_t list[$]);
    bcp_window_t window;
    int chosen[$];
    int best;
    longint opener_time;

    window = is_delayed ? delayed_windows[index] : prompt_windows[index];

    if (window.delayed) begin
      if (window.multiple) counter[BCP_CNT_DELAYED_MULTIPLES]++;
      if (window.truncated) counter[BCP_CNT_DELAYED_TRUNCATED]++;
    end else begin
      if (window.multiple) counter[BCP_CNT_PROMPT_MULTIPLES]++;
      if (window.truncated) counter[BCP_CNT_PROMPT_TRUNCATED]++;
    end

    if (!window.multiple) begin
      foreach (window.followers[f])
        if (good_pair(window.opener, window.followers[f])) chosen.push_back(window.followers[f]);
    end else if (policy == 0) begin
      foreach (window.followers[f])
        if (good_pair(window.opener, window.followers[f])) chosen.push_back(window.followers[f]);
    end else if (policy == 2) begin
      best = -1;
      foreach (window.followers[f])
        if (good_pair(window.opener, window.followers[f]))
          if (best < 0 || stream[window.followers[f]].energy > stream[best].energy)
            best = window.followers[f];
      if (best >= 0) chosen.push_back(best);
    end

    opener_time = stream[window.opener].time_u + (window.delayed ? time_delay() : 0);
    foreach (chosen[f]) begin
      bcp_token_t token;
      int a;
      int b;
      longint time_a;
      longint time_b;
      if (global_crystal(window.opener) < global_crystal(chosen[f])) begin
        a = window.opener;
        b = chosen[f];
        time_a = opener_time;
        time_b = stream[b].time_u;
      end else begin
        a = chosen[f];
        b = window.opener;
        time_a = stream[a].time_u;
        time_b = opener_time;
      end
      token.key = opener_time;
      token.kind = window.delayed ? BCP_TOKEN_DELAYED : BCP_TOKEN_PROMPT;
      token.opener = window.opener;
      token.follower = chosen[f];
      token.optional = 0;
      token.word = bcp_pair_word(window.delayed, global_crystal(a), global_crystal(b),
                                 int'(time_b - time_a), stream[a].energy, stream[b].energy);
      list.push_back(token);
    end
    if (window.delayed) begin
      delayed_windows[index].pairs = chosen.size();
      counter[BCP_CNT_DELAYS] += chosen.size();
    end else begin
      prompt_windows[index].pairs = chosen.size();
      counter[BCP_CNT_PROMPTS] += chosen.size();
    end
  endfunction

  function bit token_before(bcp_token_t a, bcp_token_t b);
    if (a.key != b.key) return a.key < b.key;
    if (a.kind != b.kind) return a.kind < b.kind;
    if (a.opener != b.opener) return a.opener < b.opener;
    return a.follower < b.follower;
  endfunction

  // Marks up to the last single's time less W are certain. Later ones up to
  // the highest kept time may come or not, but only as a run in key order.
  function void build_tokens();
    bcp_token_t marks[$];
    bcp_token_t delayed[$];
    bcp_token_t prompts[$];
    int         next[3];
    longint     last_single;

    foreach (prompt_windows[w]) window_tokens(0, w, prompts);
    foreach (delayed_windows[w]) window_tokens(1, w, delayed);

    if (seeded) begin
      last_single = stream.size() > 0 ? stream[stream.size()-1].time_u : 0;
      for (longint k = 0; ; k++) begin
        bcp_token_t token;
        token.key = seed_key_u + k * 64000 * 1024;
        if (token.key + coinc_win >= max_kept_u + 512) break;
        token.kind = BCP_TOKEN_MARK;
        token.opener = -1;
        token.follower = int'(k);
        token.word = bcp_mark_word(seed_coarse + 40'(k * 64000));
        token.optional = stream.size() == 0 || token.key + coinc_win >= last_single;
        marks.push_back(token);
      end
    end

    next = '{0, 0, 0};
    forever begin
      int pick;
      pick = -1;
      if (next[0] < marks.size()) pick = 0;
      if (next[1] < delayed.size() && (pick < 0 || token_before(delayed[next[1]], marks[next[0]])))
        pick = 1;
      if (next[2] < prompts.size()) begin
        if (pick < 0) pick = 2;
        else if (pick == 0 && token_before(prompts[next[2]], marks[next[0]])) pick = 2;
        else if (pick == 1 && token_before(prompts[next[2]], delayed[next[1]])) pick = 2;
      end
      if (pick < 0) break;
      case (pick)
        0: tokens.push_back(marks[next[0]++]);
        1: tokens.push_back(delayed[next[1]++]);
        default: tokens.push_back(prompts[next[2]++]);
      endcase
    end

    foreach (tokens[i]) if (!tokens[i].optional) certain_tokens = i + 1;
    // the histogram takes the pairs whether or not the list is on
    foreach (tokens[i]) if (tokens[i].kind != BCP_TOKEN_MARK) pair_tokens.push_back(tokens[i]);
    if (!list_en) tokens.delete();
  endfunction

  // Where the stream bound can lie at a cycle: no later than any time sent a
  // little after it, and no earlier than every lane bound some cycles before.
  // Lanes still unseeded leave no lower limit.
  function void bound_limits(longint unsigned cycle, int unsigned lag, int unsigned lead,
                             output bit has_lower, output longint lower, output longint upper);
    bit     lane_seen[24];
    longint lane_bound[24];
    bit     has_upper;
    foreach (lane_seen[lane]) lane_seen[lane] = 0;
    has_upper = 0;
    upper = 0;
    foreach (xfers[i]) begin
      if (xfers[i].cycle > cycle + lead) break;
      if (fate[i] != BCP_FATE_STORED && fate[i] != BCP_FATE_HEARTBEAT) continue;
      if (!has_upper || xfer_time_u[i] > upper) upper = xfer_time_u[i];
      has_upper = 1;
      if (xfers[i].cycle + lag <= cycle) begin
        lane_seen[xfers[i].lane] = 1;
        lane_bound[xfers[i].lane] = lane_bound_u[i];
      end
    end
    has_lower = 1;
    lower = 0;
    for (int lane = 0; lane < 24; lane++) begin
      if (!module_en[lane] || timeout_status[lane]) continue;
      if (!lane_seen[lane]) begin
        has_lower = 0;
        break;
      end
      if (lower == 0 || lane_bound[lane] < lower) lower = lane_bound[lane];
    end
  endfunction

  // lanes whose sorter still held a single above their bound when the drain began
  function int lanes_holding_at_stop();
    bit     holding[24];
    longint final_bound[24];
    int     count;
    foreach (holding[lane]) holding[lane] = 0;
    foreach (xfers[i])
      if (fate[i] == BCP_FATE_STORED || fate[i] == BCP_FATE_HEARTBEAT)
        final_bound[xfers[i].lane] = lane_bound_u[i];
    foreach (xfers[i])
      if (fate[i] == BCP_FATE_STORED && xfer_time_u[i] > final_bound[xfers[i].lane])
        holding[xfers[i].lane] = 1;
    count = 0;
    foreach (holding[lane]) count += holding[lane];
    return count;
  endfunction

  function longint coarse_to_u(logic [39:0] coarse);
    logic [39:0] ticks;
    ticks = coarse - seed_coarse;
    return seed_key_u + longint'($signed(ticks)) * 1024;
  endfunction

  function void report(int limit = 40);
    $display("model: %0d transfers, %0d singles, %0d tokens (%0d certain), %0d undetermined words",
             xfers.size(), stream.size(), tokens.size(), certain_tokens, undetermined_words);
    for (int i = 0; i < BCP_COUNTERS; i++)
      $display("model:   %-18s %0d%s", bcp_counter_name(i), counter[i], bcp_note(!counter_known[i], "free"));
    foreach (tokens[i]) begin
      if (i >= limit) break;
      $display("model:   token %0d key %0d %s%s", i, tokens[i].key, bcp_word_text(tokens[i].word),
               bcp_note(tokens[i].optional, "optional"));
    end
  endfunction

endclass

// a histogram bin worked out by hand
typedef struct {
  int set;
  int plane;
  int view;
  int radial;
  int tof;
  int value;
} bcp_case_bin_t;

// A hand-worked case: settings, link words at cycle offsets from RUN = 1, and
// the list words and counters worked out by hand.
class bcp_case;
  string          name;
  string          settings[string];
  longint unsigned stop_offset;
  bcp_link_xfer_t stimulus[$];
  logic [63:0]    expected_words[$];
  bit             expected_optional[$];
  int unsigned    expected_counter[string];
  logic [31:0]    expected_status[string];
  logic [25:0]    calibration[int];
  logic [8:0]     plane_lut[int];
  bcp_case_bin_t  hand_bins[$];
  int             errors;

  function new(string name);
    this.name = name;
    stop_offset = 0;
    errors = 0;
  endfunction

  static function logic [49:0] parse_time(string text);
    longint unsigned coarse;
    int unsigned fine;
    fine = 0;
    if ($sscanf(text, "%d.%d", coarse, fine) < 1) return '0;
    return {coarse[39:0], fine[9:0]};
  endfunction

  // $sscanf gives -1 when the line is shorter than the format, so split by hand
  static function int split(string line, ref string field[8]);
    int count;
    int start;
    count = 0;
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      bit blank;
      blank = i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n" ||
              line[i] == "\r";
      if (!blank && start < 0) start = i;
      if (blank && start >= 0) begin
        if (count < 8) field[count] = line.substr(start, i - 1);
        count++;
        start = -1;
      end
    end
    return count;
  endfunction

  function void add_single(longint unsigned offset, int lane, logic [49:0] time50, int crystal,
                          int energy);
    bcp_single_t single;
    single.time50 = time50;
    single.module_id = 5'(lane);
    single.crystal = 8'(crystal);
    single.energy = 12'(energy);
    stimulus.push_back('{offset, lane, bcp_single_word(single)});
  endfunction

  function void add_heartbeat(longint unsigned offset, int lane, logic [49:0] time50);
    stimulus.push_back('{offset, lane, bcp_heartbeat_word(time50)});
  endfunction

  function void add_expected_event(logic [63:0] word);
    expected_words.push_back(word);
    expected_optional.push_back(0);
  endfunction

  // the earliest heartbeat among the words of the first offset, for the link time base
  function logic [49:0] first_time();
    longint unsigned first_offset;
    logic [49:0] earliest;
    bit found;
    first_offset = stimulus[0].cycle;
    foreach (stimulus[i]) if (stimulus[i].cycle < first_offset) first_offset = stimulus[i].cycle;
    found = 0;
    earliest = stimulus[0].word[49:0];
    foreach (stimulus[i])
      if (stimulus[i].cycle == first_offset &&
          (!found || bcp_time_before(stimulus[i].word[31:0], earliest[31:0]))) begin
        earliest = stimulus[i].word[49:0];
        found = 1;
      end
    return earliest;
  endfunction

  function bit load(string path);
    int    file;
    int    line_number;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("case %s: cannot open %s", name, path);
      return 0;
    end
    line_number = 0;
    while ($fgets(line, file) > 0) begin
      string keyword;
      string field[8];
      int    count;
      line_number++;
      for (int i = 0; i < line.len(); i++)
        if (line[i] == "#") begin
          line = line.substr(0, i - 1);
          break;
        end
      count = split(line, field);
      if (count == 0) continue;
      keyword = field[0];
      for (int i = 0; i < 7; i++) field[i] = field[i+1];
      if (!parse_line(keyword, field, count - 1)) begin
        $display("case %s: %s line %0d not understood: %s", name, path, line_number, line);
        errors++;
      end
    end
    $fclose(file);
    return errors == 0;
  endfunction

  function bit parse_line(string keyword, string field[8], int count);
    bcp_link_xfer_t xfer;
    bcp_single_t    single;
    case (keyword)
      "set": begin
        if (count != 2) return 0;
        settings[field[0]] = field[1];
      end
      "cal": begin
        logic [15:0] gain;
        int offset;
        if (count != 4) return 0;
        gain = 16'(field[2].atohex());
        offset = field[3].atoi();
        calibration[field[0].atoi() * 256 + field[1].atoi()] = {10'(offset), gain};
      end
      "lut": begin
        if (count != 3) return 0;
        plane_lut[field[0].atoi()] = {field[2].atoi() != 0, 8'(field[1].atoi())};
      end
      "bin": begin
        if (count != 6) return 0;
        hand_bins.push_back('{field[0].atoi(), field[1].atoi(), field[2].atoi(), field[3].atoi(),
                         field[4].atoi(), field[5].atoi()});
      end
      "stop": begin
        if (count != 1) return 0;
        stop_offset = field[0].atoi();
      end
      "single": begin
        if (count != 5) return 0;
        xfer.cycle = field[0].atoi();
        xfer.lane = field[1].atoi();
        single.time50 = parse_time(field[2]);
        single.module_id = 5'(xfer.lane);
        single.crystal = 8'(field[3].atoi());
        single.energy = 12'(field[4].atoi());
        xfer.word = bcp_single_word(single);
        stimulus.push_back(xfer);
      end
      "heartbeat": begin
        if (count != 3) return 0;
        xfer.cycle = field[0].atoi();
        xfer.lane = field[1].atoi();
        xfer.word = bcp_heartbeat_word(parse_time(field[2]));
        stimulus.push_back(xfer);
      end
      "error": begin
        if (count != 2) return 0;
        xfer.cycle = field[0].atoi();
        xfer.lane = field[1].atoi();
        xfer.word = {2'b10, 70'd0};
        stimulus.push_back(xfer);
      end
      "prompt", "delayed": begin
        if (count != 5) return 0;
        expected_words.push_back(bcp_pair_word(keyword == "delayed", field[0].atoi(),
                                               field[1].atoi(), field[2].atoi(),
                                               field[3].atoi(), field[4].atoi()));
        expected_optional.push_back(0);
      end
      "mark", "tail_mark": begin
        logic [49:0] mark_time;
        if (count != 1) return 0;
        mark_time = parse_time({field[0], ".0"});
        expected_words.push_back(bcp_mark_word(mark_time[49:10]));
        expected_optional.push_back(keyword == "tail_mark");
      end
      "count": begin
        if (count != 2) return 0;
        expected_counter[field[0]] = field[1].atoi();
      end
      "status": begin
        if (count != 2) return 0;
        expected_status[field[0]] = field[1].atohex();
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  function void apply(bcp_model model);
    if (settings.exists("MODULE_EN")) model.module_en = 24'(settings["MODULE_EN"].atohex());
    if (settings.exists("LINK_TIMEOUT")) model.link_timeout = settings["LINK_TIMEOUT"].atoi();
    if (settings.exists("COINC_WIN")) model.coinc_win = settings["COINC_WIN"].atoi();
    if (settings.exists("DELAY_OFS")) model.delay_ofs = settings["DELAY_OFS"].atoi();
    if (settings.exists("POLICY")) model.policy = settings["POLICY"].atoi();
    if (settings.exists("MIN_MOD_SEP")) model.min_mod_sep = settings["MIN_MOD_SEP"].atoi();
    if (settings.exists("E_LO")) model.e_lo = settings["E_LO"].atoi();
    if (settings.exists("E_HI")) model.e_hi = settings["E_HI"].atoi();
    model.calibration = calibration;
  endfunction

  // the model against the hand-worked expectations, with transfers at their offsets
  function int check_model(bcp_model model);
    bcp_link_xfer_t offered[$];
    int mismatches;
    mismatches = 0;
    apply(model);
    foreach (stimulus[i]) begin
      bcp_link_xfer_t xfer;
      xfer = stimulus[i];
      xfer.cycle = xfer.cycle + 101;
      offered.push_back(xfer);
    end
    model.set_run(offered, 100, 101 + stop_offset);
    model.predict();
    if (model.undetermined_words != 0) begin
      $display("case %s: %0d words near the range limit", name, model.undetermined_words);
      mismatches++;
    end

    if (model.tokens.size() != expected_words.size()) begin
      $display("case %s: %0d tokens, expected %0d", name, model.tokens.size(), expected_words.size());
      mismatches++;
    end
    foreach (expected_words[i]) begin
      if (i >= model.tokens.size()) break;
      if (model.tokens[i].word !== expected_words[i] || model.tokens[i].optional != expected_optional[i]) begin
        $display("case %s: token %0d is %s%s, expected %s%s", name, i,
                 bcp_word_text(model.tokens[i].word), bcp_note(model.tokens[i].optional, "optional"),
                 bcp_word_text(expected_words[i]), bcp_note(expected_optional[i], "optional"));
        mismatches++;
      end
    end
    for (int i = 0; i < BCP_COUNTERS; i++) begin
      string counter_name;
      counter_name = bcp_counter_name(i);
      if (expected_counter.exists(counter_name) && expected_counter[counter_name] != model.counter[i]) begin
        $display("case %s: %s is %0d, expected %0d", name, counter_name, model.counter[i],
                 expected_counter[counter_name]);
        mismatches++;
      end
    end
    foreach (expected_status[status_name]) begin
      logic [31:0] value;
      case (status_name)
        "TIMEOUT_STATUS": value = 32'(model.timeout_status);
        "LINK_ERROR_STATUS": value = 32'(model.link_error_status);
        "DROP_STATUS": value = 32'(model.drop_status);
        default: value = 'x;
      endcase
      if (value !== expected_status[status_name]) begin
        $display("case %s: %s is %0h, expected %0h", name, status_name, value,
                 expected_status[status_name]);
        mismatches++;
      end
    end
    if (mismatches != 0) model.report();
    return mismatches;
  endfunction
endclass
