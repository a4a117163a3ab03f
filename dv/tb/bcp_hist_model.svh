// sinogram position of one event word, with index and ring a from crystal A
typedef struct {
  bit          delayed;
  int          index_a;
  int          index_b;
  int          ring_a;
  int          ring_b;
  int          dt;
  int          sum;
  int          folded;
  int          view;
  bit          a_first;
  int          first;
  int          u;
  int          radial;
  int          dt_s;
  int          ring_pair;
  int          plane;
  int          tof;
  bit          radial_ok;
  bit          tof_ok;
  bit          plane_ok;
  int          set;
  bit          negative;
  logic [31:0] address;
  int          lane;
} bcp_lor_t;

// LOR binning and bin arithmetic of the histogram path
class bcp_hist_model;

  // settings
  bit          enabled = 0;
  bit          separate = 0;
  logic [31:0] base = 32'h1000_0000;
  int          radial_bins = 256;
  int          tof_bins = 8;
  int          tof_bin_w = 100;
  int          num_planes = 256;
  logic [8:0]  plane_lut[256];

  // memory before the run by byte address, fill_word where absent
  logic [63:0] start_words[longint unsigned];
  logic [63:0] fill_word = '0;

  // Every read in this byte range gets an error response, so each increment
  // to it is dropped and counted in SATURATED, and its words keep their data.
  longint unsigned read_error_base = 0;
  longint unsigned read_error_bytes = 0;

  // results
  logic [63:0] final_words[longint unsigned];
  int unsigned word_increments[longint unsigned];
  int unsigned binned_prompts;
  int unsigned binned_delays;
  int unsigned out_of_range;
  int unsigned saturated;
  int unsigned saturated_prompts;
  int unsigned saturated_delays;

  function new();
    plane_per_ring_pair();
  endfunction

  function void plane_per_ring_pair();
    num_planes = 256;
    foreach (plane_lut[i]) plane_lut[i] = {1'b1, 8'(i)};
  endfunction

  function int words_per_lor();
    return (tof_bins + 3) / 4;
  endfunction

  function longint unsigned set_bytes();
    return longint'(num_planes) * 192 * radial_bins * words_per_lor() * 8;
  endfunction

  function longint unsigned region_bytes();
    return set_bytes() * (separate ? 2 : 1);
  endfunction

  // offset from HIST_BASE modulo 2^32, so a region may wrap
  function bit in_region(longint unsigned addr);
    logic [31:0] offset;
    offset = 32'(addr) - base;
    return 64'(offset) < region_bytes();
  endfunction

  function logic [31:0] word_address(int set, int plane, int view, int radial, int tof);
    longint index;
    index = (((longint'(set) * num_planes + plane) * 192 + view) * radial_bins + radial) *
        words_per_lor() + tof / 4;
    return base + 32'(index * 8);
  endfunction

  // bins counted from the edge ladder, not by division
  function int tof_bin(int dt_s, output bit in_span);
    int span;
    int low;
    int count;
    span = tof_bins * tof_bin_w;
    low = -(span / 2);
    in_span = dt_s >= low && dt_s < low + span;
    count = 0;
    for (int k = 1; k < tof_bins; k++) if (low + k * tof_bin_w <= dt_s) count++;
    return count;
  endfunction

  function bcp_lor_t bin_pair(int index_a, int ring_a, int index_b, int ring_b, int dt,
                              bit delayed);
    bcp_lor_t lor;
    int u_a;
    logic [8:0] entry;
    lor.delayed = delayed;
    lor.index_a = index_a;
    lor.index_b = index_b;
    lor.ring_a = ring_a;
    lor.ring_b = ring_b;
    lor.dt = dt;

    lor.sum = index_a + index_b;
    lor.folded = lor.sum >= 384 ? lor.sum - 384 : lor.sum;
    lor.view = lor.folded >> 1;
    u_a = ((2 * index_a - lor.folded) % 768 + 768) % 768;
    lor.a_first = u_a > 0 && u_a < 384;
    lor.u = lor.a_first ? u_a : 768 - u_a;
    lor.first = lor.a_first ? index_a : index_b;
    lor.radial = lor.u - 192 + radial_bins / 2;
    lor.radial_ok = lor.radial >= 0 && lor.radial < radial_bins;

    lor.dt_s = lor.a_first ? dt : -dt;
    lor.tof = tof_bin(lor.dt_s, lor.tof_ok);

    lor.ring_pair = lor.a_first ? ring_a * 16 + ring_b : ring_b * 16 + ring_a;
    entry = plane_lut[lor.ring_pair];
    lor.plane = int'(entry[7:0]);
    lor.plane_ok = entry[8] && lor.plane < num_planes;

    lor.set = delayed && separate ? 1 : 0;
    lor.negative = delayed && !separate;
    lor.lane = lor.tof % 4;
    lor.address = word_address(lor.set, lor.plane, lor.view, lor.radial, lor.tof);
    return lor;
  endfunction

  function bcp_lor_t bin_word(logic [63:0] word);
    int crystal_a;
    int crystal_b;
    logic signed [11:0] dt;
    crystal_a = int'(word[`BCP_WORD_XTAL_A]);
    crystal_b = int'(word[`BCP_WORD_XTAL_B]);
    dt = word[`BCP_WORD_DT];
    return bin_pair((crystal_a / 256) * 16 + crystal_a % 16, (crystal_a % 256) / 16,
                    (crystal_b / 256) * 16 + crystal_b % 16, (crystal_b % 256) / 16, int'(dt),
                    word[`BCP_WORD_DELAYED]);
  endfunction

  function bit kept(bcp_lor_t lor);
    return lor.radial_ok && lor.tof_ok && lor.plane_ok;
  endfunction

  function logic [63:0] initial_word(longint unsigned addr);
    return start_words.exists(addr) ? start_words[addr] : fill_word;
  endfunction

  // set 0 is signed in SUBTRACT mode, every other bin unsigned
  function int bin_value(logic [15:0] raw, int set);
    if (!separate && set == 0) return int'($signed(raw));
    return int'(raw);
  endfunction

  // one increment, 0 when saturation leaves the bin as it was
  function bit bump(ref logic [63:0] word, input int lane, input bit negative);
    logic [15:0] value;
    value = word[16*lane+:16];
    if (!separate) begin
      if (!negative && value == 16'h7FFF) return 0;
      if (negative && value == 16'h8000) return 0;
    end else if (value == 16'hFFFF) return 0;
    word[16*lane+:16] = negative ? value - 16'd1 : value + 16'd1;
    return 1;
  endfunction

  function void apply(const ref bcp_token_t tokens[$]);
    final_words.delete();
    word_increments.delete();
    binned_prompts = 0;
    binned_delays = 0;
    out_of_range = 0;
    saturated = 0;
    saturated_prompts = 0;
    saturated_delays = 0;
    if (!enabled) return;

    foreach (tokens[i]) begin
      bcp_lor_t lor;
      longint unsigned key;
      logic [63:0] word;
      if (tokens[i].word[63]) continue;
      lor = bin_word(tokens[i].word);
      if (!kept(lor)) begin
        out_of_range++;
        continue;
      end
      if (lor.delayed) binned_delays++;
      else binned_prompts++;

      key = 64'(lor.address);
      if (!final_words.exists(key)) begin
        final_words[key] = initial_word(key);
        word_increments[key] = 0;
      end
      word = final_words[key];
      if (key - read_error_base < read_error_bytes) begin
        saturated++;
        if (lor.delayed) saturated_delays++;
        else saturated_prompts++;
      end else if (bump(word, lor.lane, lor.negative)) final_words[key] = word;
      else begin
        saturated++;
        if (lor.delayed) saturated_delays++;
        else saturated_prompts++;
      end
      word_increments[key]++;
    end
  endfunction

  function string lor_text(bcp_lor_t lor);
    return $sformatf("%s %0d-%0d: view %0d r %0d dt_s %0d ToF %0d%s ring pair %0d plane %0d%s%s",
                     lor.delayed ? "delayed" : "prompt", lor.index_a, lor.index_b, lor.view,
                     lor.radial, lor.dt_s, lor.tof, bcp_note(!lor.tof_ok, "outside"),
                     lor.ring_pair, lor.plane, bcp_note(!lor.plane_ok, "excluded"),
                     bcp_note(!lor.radial_ok, "radial out"));
  endfunction

  // the worked examples and the ToF example of the specification
  function int self_test();
    bcp_hist_model probe;
    int rows[6][8];
    int dts[5];
    int tofs[5];
    int errors;
    errors = 0;
    probe = new();
    probe.radial_bins = 256;

    // a, b, s, c, view, first, u, r
    rows = '{'{0, 190, 190, 190, 95, 190, 190, 126}, '{191, 383, 574, 190, 95, 191, 192, 128},
             '{0, 192, 192, 192, 96, 192, 192, 128}, '{100, 300, 400, 16, 8, 100, 184, 120},
             '{383, 1, 384, 0, 0, 1, 2, -62}, '{10, 20, 30, 30, 15, 20, 10, -54}};
    foreach (rows[i]) begin
      for (int swap = 0; swap < 2; swap++) begin
        bcp_lor_t lor;
        lor = swap ? probe.bin_pair(rows[i][1], 0, rows[i][0], 0, 0, 0) :
                     probe.bin_pair(rows[i][0], 0, rows[i][1], 0, 0, 0);
        if (lor.sum != rows[i][2] || lor.folded != rows[i][3] || lor.view != rows[i][4] ||
            lor.first != rows[i][5] || lor.u != rows[i][6] || lor.radial != rows[i][7] ||
            lor.radial_ok != (rows[i][7] >= 0)) begin
          errors++;
          $display("hist model: pair %0d-%0d gives s %0d c %0d view %0d first %0d u %0d r %0d",
                   lor.index_a, lor.index_b, lor.sum, lor.folded, lor.view, lor.first, lor.u,
                   lor.radial);
        end
      end
    end

    // rows 1 and 2 take the crystal on the same side first, so ToF and segment agree
    begin
      bcp_lor_t near;
      bcp_lor_t far;
      near = probe.bin_pair(0, 5, 190, 3, -60, 0);
      far = probe.bin_pair(191, 3, 383, 5, 60, 0);
      if (near.dt_s != 60 || far.dt_s != 60 || near.ring_pair != 53 || far.ring_pair != 53) begin
        errors++;
        $display("hist model: neighbours in view 95 give dt_s %0d/%0d ring pairs %0d/%0d",
                 near.dt_s, far.dt_s, near.ring_pair, far.ring_pair);
      end
    end

    probe.tof_bins = 8;
    probe.tof_bin_w = 100;
    dts = '{-400, -1, 0, 399, 400};
    tofs = '{0, 3, 4, 7, -1};
    foreach (dts[i]) begin
      bit in_span;
      int bin;
      bin = probe.tof_bin(dts[i], in_span);
      if (in_span != (tofs[i] >= 0) || (in_span && bin != tofs[i])) begin
        errors++;
        $display("hist model: dt_s %0d gives ToF bin %0d%s", dts[i], bin,
                 bcp_note(!in_span, "outside"));
      end
    end
    begin
      bit in_span;
      void'(probe.tof_bin(-401, in_span));
      if (in_span) begin
        errors++;
        $display("hist model: dt_s -401 lies inside the span");
      end
    end

    // an odd span rounds its lower edge down: 3 x 101 gives -151 .. 151
    probe.tof_bins = 3;
    probe.tof_bin_w = 101;
    begin
      bit kept_low;
      bit kept_high;
      bit below;
      int bin_low;
      int bin_high;
      bin_low = probe.tof_bin(-151, kept_low);
      bin_high = probe.tof_bin(151, kept_high);
      void'(probe.tof_bin(-152, below));
      if (!kept_low || bin_low != 0 || !kept_high || bin_high != 2 || below) begin
        errors++;
        $display("hist model: 3 bins of 101 give %0d/%0d at -151/151", bin_low, bin_high);
      end
    end

    // word address and lane, with a wrap past 2^32: set 1, plane 1, view 95,
    // r 3, ToF bin 4 is word 13,427 from the base
    probe.base = 32'hFFFF_FF00;
    probe.tof_bins = 5;
    probe.num_planes = 2;
    probe.radial_bins = 10;
    probe.separate = 1;
    probe.plane_lut[16] = {1'b1, 8'd1};
    begin
      bcp_lor_t lor;
      lor = probe.bin_pair(0, 0, 190, 1, -200, 1);
      if (!probe.kept(lor) || lor.ring_pair != 16 || lor.radial != 3 || lor.tof != 4 ||
          lor.lane != 0 || lor.set != 1 || lor.negative || lor.address != 32'h0001_A298) begin
        errors++;
        $display("hist model: %s at %h, expected 0001a298", lor_text(lor), lor.address);
      end
    end
    return errors;
  endfunction
endclass

// Sets up the histogram for a run and checks the DRAM against the model
// after DONE.
class bcp_hist_scoreboard;
  bcp_env        env;
  bcp_hist_model model;
  string         name = "hist";

  // words written into the region before the run, on top of a cleared region
  logic [63:0] preload[longint unsigned];
  int unsigned sentinel_count = 48;
  int unsigned report_limit = 12;

  // words whose final bins depend on timing, left out of the bin and sum checks
  bit loose_words[longint unsigned];

  // results of the last check
  int unsigned mismatches;
  int unsigned words_checked;
  int unsigned words_loose;
  int unsigned hist_writes;
  longint      set_sums[2];
  int unsigned most_in_flight;
  int unsigned bad_read_ids;

  protected logic [63:0] sentinels[longint unsigned];
  protected int unsigned beats_at_load;
  protected int unsigned reads_at_load;
  protected int unsigned writes_at_load;
  protected int          in_flight;
  protected bit          watching;

  function new(bcp_env env);
    this.env = env;
    model = new();
  endfunction

  function void error(string message);
    mismatches++;
    if (mismatches <= report_limit) bcp_error(name, message);
  endfunction

  // histogram writes between AW and B, and the ID of every read
  protected task watch();
    forever begin
      @(env.dram.vif.cb);
      if (!env.dram.vif.cb.rst_n) begin
        in_flight = 0;
        continue;
      end
      if (env.dram.vif.cb.awvalid && env.dram.vif.awready && env.dram.vif.cb.awid == `BCP_ID_HIST)
        in_flight++;
      if (env.dram.vif.bvalid && env.dram.vif.cb.bready && env.dram.vif.bid == `BCP_ID_HIST)
        in_flight--;
      if (in_flight > int'(most_in_flight)) most_in_flight = in_flight;
      if (env.dram.vif.cb.arvalid && env.dram.vif.arready && env.dram.vif.cb.arid != `BCP_ID_HIST)
        bad_read_ids++;
    end
  endtask

  task write(logic [11:0] addr, logic [31:0] data);
    env.write_expect(addr, data);
    env.read_expect(addr, data);
  endtask

  // APB cycles of one access, counted from the edge before it
  task timed_access(input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                    output logic [31:0] rdata, output bit slverr, output int unsigned span);
    longint unsigned mark_cycle;
    mark_cycle = bcp_cycle();
    if (is_write) env.write_reg(addr, data, slverr);
    else env.read_reg(addr, rdata, slverr);
    span = int'(env.apb.last_cycle - mark_cycle);
  endtask

  // The plane table is undefined after a reset, so it is written whole, with
  // junk in the unused upper bits of every write.
  task load_lut();
    int unsigned plain_span;
    int unsigned window_span;
    logic [31:0] data;
    bit slverr;
    int picks[$];

    timed_access(1, BCP_REG_LUT_ADDR, 0, data, slverr, plain_span);
    foreach (model.plane_lut[i]) begin
      timed_access(1, BCP_REG_LUT_DATA, {23'($urandom), model.plane_lut[i]}, data, slverr, window_span);
      if (slverr) error($sformatf("LUT_DATA write %0d got PSLVERR", i));
      if (i == 0 && window_span != plain_span)
        error($sformatf("LUT_DATA write took %0d cycles against %0d for a plain register",
                        window_span, plain_span));
    end
    env.read_expect(BCP_REG_LUT_ADDR, 0);

    // read back a few entries, the last one wrapping LUT_ADDR to 0
    picks = '{0, 255};
    repeat (3) picks.push_back($urandom_range(254, 1));
    foreach (picks[i]) begin
      env.write_expect(BCP_REG_LUT_ADDR, picks[i]);
      timed_access(0, BCP_REG_LUT_ADDR, 0, data, slverr, plain_span);
      timed_access(0, BCP_REG_LUT_DATA, 0, data, slverr, window_span);
      if (slverr || data !== 32'(model.plane_lut[picks[i]]))
        error($sformatf("LUT_DATA at %0d read %h%s, written %h", picks[i], data,
                        bcp_note(slverr, "PSLVERR"), model.plane_lut[picks[i]]));
      if (window_span != plain_span + 3)
        error($sformatf("LUT_DATA read took %0d cycles against %0d for a plain register, expected 3 wait states",
                        window_span, plain_span));
      env.read_expect(BCP_REG_LUT_ADDR, (picks[i] + 1) % 256);
    end
  endtask

  // While a run is on, window accesses get PSLVERR and leave LUT_ADDR alone.
  // The refused write would clear an entry, which the bins would show.
  task refuse_window_access();
    logic [31:0] address_before;
    logic [31:0] data;
    bit slverr;
    env.read_reg(BCP_REG_LUT_ADDR, address_before, slverr);
    env.write_expect(BCP_REG_LUT_DATA, 32'h0, 1);
    env.read_expect(BCP_REG_LUT_DATA, 32'h0, 32'h0, 1);
    env.write_expect(BCP_REG_LUT_ADDR, (address_before + 1) % 256, 1);
    env.read_expect(BCP_REG_LUT_ADDR, address_before);
  endtask

  // Registers, the plane table and the region in memory, in IDLE. Software
  // clears the region, and a test may preload words on top.
  task load();
    longint unsigned doomed[$];
    longint unsigned size;
    if (!watching) begin
      watching = 1;
      fork
        watch();
      join_none
    end
    most_in_flight = 0;
    bad_read_ids = 0;
    beats_at_load = env.dram.beats.size();
    reads_at_load = env.dram.read_count;
    writes_at_load = env.dram.bursts_by_id[`BCP_ID_HIST];
    sentinels.delete();
    model.start_words.delete();
    model.fill_word = env.dram.fill_word;
    if (!model.enabled) return;

    write(BCP_REG_HIST_BASE, model.base);
    write(BCP_REG_RADIAL_BINS, model.radial_bins);
    write(BCP_REG_TOF_BINS, model.tof_bins);
    write(BCP_REG_TOF_BIN_W, model.tof_bin_w);
    write(BCP_REG_NUM_PLANES, model.num_planes);
    load_lut();

    size = model.region_bytes();
    if (64'(model.base) + size <= 64'h1_0000_0000) env.dram.add_region("hist", model.base, size);
    else begin
      env.dram.add_region("hist", model.base, 64'h1_0000_0000 - 64'(model.base));
      env.dram.add_region("hist wrapped", 0, 64'(model.base) + size - 64'h1_0000_0000);
    end

    foreach (env.dram.mem[key]) if (model.in_region(key << 3)) doomed.push_back(key);
    foreach (doomed[i]) env.dram.mem.delete(doomed[i]);
    foreach (preload[addr]) env.dram.poke(addr, preload[addr]);

    // random words inside the region and the words either side of it
    for (int i = 0; i < sentinel_count; i++) begin
      longint unsigned addr;
      addr = 64'(model.base + 32'((bcp_urandom64() % (size / 8)) * 8));
      if (!preload.exists(addr)) sentinels[addr] = bcp_urandom64();
    end
    sentinels[64'(model.base - 32'd8)] = bcp_urandom64();
    sentinels[64'(model.base + 32'(size))] = bcp_urandom64();
    foreach (sentinels[addr]) env.dram.poke(addr, sentinels[addr]);

    foreach (env.dram.mem[key]) if (model.in_region(key << 3)) model.start_words[key << 3] = env.dram.mem[key];
  endtask

  // the histogram counters of the run, into the main model's expectations
  function void predict(bcp_model run_model);
    model.apply(run_model.pair_tokens);
    if (!model.enabled) return;
    run_model.counter[BCP_CNT_OUT_OF_RANGE] = model.out_of_range;
    run_model.counter[BCP_CNT_SATURATED] = model.saturated;
  endfunction

  function longint signed_bin(logic [63:0] word, int lane, int set);
    return longint'(model.bin_value(word[16*lane+:16], set));
  endfunction

  // every word the model touched, bin by bin, the sentinels, the write
  // addresses and the sums per set
  task check();
    longint expected_sums[2];
    mismatches = 0;
    words_checked = 0;
    words_loose = 0;
    hist_writes = env.dram.bursts_by_id[`BCP_ID_HIST] - writes_at_load;
    if (most_in_flight > 8) error($sformatf("%0d histogram writes in flight", most_in_flight));
    if (bad_read_ids != 0) error($sformatf("%0d reads with an ARID other than 1", bad_read_ids));

    if (!model.enabled) begin
      logic [31:0] config_value;
      bit slverr;
      env.read_reg(BCP_REG_CONFIG, config_value, slverr);
      if (config_value[1]) return;
      if (hist_writes != 0 || env.dram.read_count != reads_at_load)
        error($sformatf("%0d histogram writes and %0d reads with HIST_EN = 0", hist_writes,
                        env.dram.read_count - reads_at_load));
      return;
    end

    set_sums = '{0, 0};
    expected_sums = '{0, 0};
    foreach (model.final_words[addr]) begin
      logic [63:0] seen;
      logic [63:0] start;
      logic [31:0] offset;
      int set;
      seen = env.dram.peek(addr);
      start = model.initial_word(addr);

      // a word of a region that wraps past 2^32 lies below HIST_BASE
      offset = 32'(addr) - model.base;
      set = 64'(offset) >= model.set_bytes() ? 1 : 0;
      if (loose_words.exists(addr)) begin
        words_loose++;
        for (int lane = 0; lane < 4; lane++)
          expected_sums[set] -= signed_bin(model.final_words[addr], lane, set) -
                                signed_bin(start, lane, set);
        continue;
      end
      words_checked++;
      for (int lane = 0; lane < 4; lane++) begin
        set_sums[set] += signed_bin(seen, lane, set) - signed_bin(start, lane, set);
        if (seen[16*lane+:16] !== model.final_words[addr][16*lane+:16])
          error($sformatf("bin %0d of the word at %h is %0d, expected %0d (from %0d, %0d increments to the word)",
                          lane, addr, signed_bin(seen, lane, set),
                          signed_bin(model.final_words[addr], lane, set),
                          signed_bin(start, lane, set), model.word_increments[addr]));
      end
    end

    foreach (sentinels[addr])
      if (!model.final_words.exists(addr) && env.dram.peek(addr) !== sentinels[addr])
        error($sformatf("untouched word at %h changed from %h to %h", addr, sentinels[addr],
                        env.dram.peek(addr)));

    for (int i = beats_at_load; i < env.dram.beats.size(); i++)
      if (env.dram.beats[i].id == `BCP_ID_HIST && !model.final_words.exists(64'(env.dram.beats[i].addr)))
        error($sformatf("histogram write of %h to %h, a word no increment maps to",
                        env.dram.beats[i].data, env.dram.beats[i].addr));

    expected_sums[0] += longint'(model.binned_prompts) - longint'(model.saturated_prompts);
    if (model.separate) expected_sums[1] += longint'(model.binned_delays) - longint'(model.saturated_delays);
    else expected_sums[0] -= longint'(model.binned_delays) - longint'(model.saturated_delays);
    for (int set = 0; set < 2; set++)
      if (set_sums[set] != expected_sums[set])
        error($sformatf("set %0d sums to %0d, the binned pairs less saturations give %0d", set,
                        set_sums[set], expected_sums[set]));

    bcp_info(name, $sformatf(
             "%0d prompts and %0d delays binned, %0d out of range, %0d saturated, %0d words (%0d loose) in %0d writes (at most %0d in flight), sums %0d/%0d",
             model.binned_prompts, model.binned_delays, model.out_of_range, model.saturated,
             words_checked, words_loose, hist_writes, most_in_flight, set_sums[0], set_sums[1]));
  endtask
endclass
