`include "bcp_defs.vh"

interface hist_if (
    input logic clk
);
  logic                        rst_n;
  logic [`BCP_RUN_STATE_W-1:0] run_state;
  logic                        delay_mode;
  logic                        s_valid;
  logic [     `BCP_ADDR_W-1:0] s_address;
  logic [                 1:0] s_lane;
  logic                        s_negative;
  logic                        s_ready;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic [     `BCP_ADDR_W-1:0] m_axi_araddr;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic [     `BCP_DATA_W-1:0] m_axi_rdata;
  logic [                 1:0] m_axi_rresp;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic [     `BCP_ADDR_W-1:0] m_axi_awaddr;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic [     `BCP_DATA_W-1:0] m_axi_wdata;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic [                 1:0] m_axi_bresp;
  logic [                 7:0] saturated;
  logic                        idle;
endinterface

module tb_hist;

  localparam int LANES = 4;
  localparam int CLOCK_MHZ = 64;
  localparam int SUBTRACT = 0;
  localparam int SEPARATE = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam longint WORD_LIMIT = 64'd1 << 29;

  typedef virtual hist_if hist_vif;

  typedef struct {
    longint word;
    int     lane;
    bit     negative;
  } increment_t;

  typedef struct {
    logic [63:0] data;
    bit          error;
    longint      due;
  } read_t;

  typedef struct {
    longint      word;
    logic [63:0] data;
    longint      commit;
    longint      respond;
    bit          committed;
    bit          error;
  } write_t;

  class hist_config;
    int delay_mode          = SUBTRACT;
    int ready_percent       = 70;
    int read_latency        = 40;
    int commit_spread       = 16;
    int response_spread     = 8;
    int read_error_percent  = 0;
    int write_error_percent = 0;
    int offer_period        = 0;
    int offer_percent       = 100;
    int idle_gap_every      = 0;
    int idle_gap_cycles     = 0;
  endclass

  // Bins applied one increment at a time with saturation, as the
  // specification states the final result.
  class bin_model;
    int     delay_mode;
    int     values[longint];
    bit     poisoned[longint];
    longint saturated;
    longint applied;

    function new(int delay_mode);
      this.delay_mode = delay_mode;
    endfunction

    function int bin_value(logic [15:0] raw);
      return delay_mode == SEPARATE ? int'(raw) : int'($signed(raw));
    endfunction

    function void load(longint word, logic [63:0] data);
      for (int lane = 0; lane < LANES; lane++)
      values[word*LANES+lane] = bin_value(data[16*lane+:16]);
    endfunction

    function void apply(increment_t increment);
      longint key;
      int     high;
      int     low;
      int     value;
      key = increment.word * LANES + increment.lane;
      if (!values.exists(key)) $fatal(1, "model: word %0h was not loaded", increment.word);
      if (poisoned.exists(increment.word)) begin
        saturated++;
        return;
      end
      high  = delay_mode == SEPARATE ? 65535 : 32767;
      low   = delay_mode == SEPARATE ? 0 : -32768;
      value = values[key] + (increment.negative ? -1 : 1);
      if (value > high || value < low) saturated++;
      else begin
        values[key] = value;
        applied++;
      end
    endfunction

    function logic [63:0] word_value(longint word);
      logic [63:0] data;
      for (int lane = 0; lane < LANES; lane++) data[16*lane+:16] = 16'(values[word*LANES+lane]);
      return data;
    endfunction
  endclass

  // Histogram side of the DRAM: in-order single-beat reads with a fixed
  // latency, and writes that land at a random point before their response,
  // never ahead of an earlier write to the same word.
  class axi_memory;
    hist_vif           vif;
    hist_config        config_;
    logic       [63:0] data[longint];
    bit                poisoned[longint];
    bit                errored[longint];
    bit                written[longint];
    int                pending[longint];
    longint            last_commit[longint];
    read_t             reads                [$];
    longint            address_queue        [$];
    logic       [63:0] data_queue           [$];
    longint            data_cycles          [$];
    write_t            writes               [$];
    longint            read_count;
    longint            write_count;
    longint            pending_hits;
    longint            events;

    function new(hist_vif vif, hist_config config_);
      this.vif = vif;
      this.config_ = config_;
    endfunction

    function logic [63:0] read_word(longint word);
      return data.exists(word) ? data[word] : 64'd0;
    endfunction

    function bit quiet();
      return reads.size() == 0 && writes.size() == 0 && address_queue.size() == 0 &&
          data_queue.size() == 0;
    endfunction

    function bit chance(int percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    task step(longint cycle);
      foreach (writes[i]) begin
        if (!writes[i].committed && writes[i].commit <= cycle) begin
          data[writes[i].word] = writes[i].data;
          writes[i].committed  = 1;
        end
      end

      vif.m_axi_arready = chance(config_.ready_percent);
      vif.m_axi_awready = chance(config_.ready_percent);
      vif.m_axi_wready  = chance(config_.ready_percent);

      if (reads.size() > 0 && reads[0].due <= cycle) begin
        vif.m_axi_rvalid = 1;
        vif.m_axi_rdata  = reads[0].error ? {$urandom, $urandom} : reads[0].data;
        vif.m_axi_rresp  = reads[0].error ? RESP_SLVERR : RESP_OKAY;
      end else begin
        vif.m_axi_rvalid = 0;
        vif.m_axi_rdata  = {$urandom, $urandom};
        vif.m_axi_rresp  = RESP_OKAY;
      end

      if (writes.size() > 0 && writes[0].committed && writes[0].respond <= cycle) begin
        vif.m_axi_bvalid = 1;
        vif.m_axi_bresp  = writes[0].error ? RESP_SLVERR : RESP_OKAY;
      end else begin
        vif.m_axi_bvalid = 0;
        vif.m_axi_bresp  = RESP_OKAY;
      end

      // handshakes completing at the next edge
      if (vif.m_axi_arvalid && vif.m_axi_arready) begin
        read_t  read;
        longint word;
        if (vif.m_axi_araddr[2:0] != 3'd0) $fatal(1, "memory: unaligned read %h", vif.m_axi_araddr);
        word = longint'(vif.m_axi_araddr[31:3]);
        if (pending.exists(word) && pending[word] > 0)
          $fatal(1, "memory: read of word %0h overtakes its write", word);
        read.data  = read_word(word);
        read.error = poisoned.exists(word) || chance(config_.read_error_percent);
        read.due   = cycle + config_.read_latency;
        if (read.error) errored[word] = 1;
        reads.push_back(read);
        read_count++;
        events++;
      end

      if (vif.m_axi_rvalid && vif.m_axi_rready) begin
        void'(reads.pop_front());
        events++;
      end

      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        longint word;
        if (vif.m_axi_awaddr[2:0] != 3'd0)
          $fatal(1, "memory: unaligned write %h", vif.m_axi_awaddr);
        word = longint'(vif.m_axi_awaddr[31:3]);
        address_queue.push_back(word);
        pending[word] = pending.exists(word) ? pending[word] + 1 : 1;
      end

      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        data_queue.push_back(vif.m_axi_wdata);
        data_cycles.push_back(cycle);
      end

      while (address_queue.size() > 0 && data_queue.size() > 0) begin
        write_t write;
        longint start;
        start        = data_cycles.pop_front();
        start        = start > cycle ? start : cycle;
        write.word   = address_queue.pop_front();
        write.data   = data_queue.pop_front();
        write.commit = start + $urandom_range(0, config_.commit_spread);
        if (last_commit.exists(write.word) && last_commit[write.word] > write.commit)
          write.commit = last_commit[write.word];
        last_commit[write.word] = write.commit;
        write.respond           = write.commit + $urandom_range(0, config_.response_spread);
        write.committed         = 0;
        write.error             = chance(config_.write_error_percent);
        writes.push_back(write);
        written[write.word] = 1;
        write_count++;
      end

      if (vif.m_axi_bvalid && vif.m_axi_bready) begin
        write_t write;
        write = writes.pop_front();
        pending[write.word]--;
        events++;
      end
    endtask
  endclass

  // One run from IDLE to IDLE: offers the increments, serves the AXI side and
  // compares the words and the saturated count with the model.
  class hist_run;
    hist_vif    vif;
    hist_config config_;
    string      name;
    axi_memory  memory;
    bin_model   model;
    increment_t stimulus        [$];
    bit         positive_only;
    longint     cycle;
    longint     first_accept;
    longint     last_accept;
    longint     stall_cycles;
    longint     saturated_total;
    static int  runs_done            = 0;

    function new(hist_vif vif, hist_config config_, string name);
      this.vif = vif;
      this.config_ = config_;
      this.name = name;
      memory = new(vif, config_);
      model = new(config_.delay_mode);
    endfunction

    function void preload(longint word, logic [63:0] data);
      memory.data[word] = data;
    endfunction

    function void poison(longint word);
      memory.poisoned[word] = 1;
      model.poisoned[word]  = 1;
    endfunction

    function void add(longint word, int lane, bit negative);
      increment_t increment;
      increment.word = word;
      increment.lane = lane;
      increment.negative = negative;
      stimulus.push_back(increment);
    endfunction

    task start();
      vif.s_valid = 0;
      vif.s_address = '0;
      vif.s_lane = '0;
      vif.s_negative = 0;
      vif.m_axi_arready = 0;
      vif.m_axi_rvalid = 0;
      vif.m_axi_rdata = '0;
      vif.m_axi_rresp = RESP_OKAY;
      vif.m_axi_awready = 0;
      vif.m_axi_wready = 0;
      vif.m_axi_bvalid = 0;
      vif.m_axi_bresp = RESP_OKAY;
      vif.run_state = `BCP_STATE_IDLE;
      vif.delay_mode = config_.delay_mode[0];
      if (runs_done == 0) begin
        vif.rst_n = 0;
        repeat (4) @(negedge vif.clk);
        vif.rst_n = 1;
      end
      repeat (3) @(negedge vif.clk);
      if (!vif.idle) $fatal(1, "%s: not idle before the run", name);
      vif.run_state = `BCP_STATE_RUNNING;
      runs_done++;
    endtask

    task run();
      int     next_index;
      bit     presenting;
      longint next_offer;
      longint last_progress;
      longint last_events;
      int     quiet_cycles;

      foreach (stimulus[i]) begin
        if (!model.values.exists(stimulus[i].word * LANES))
          model.load(stimulus[i].word, memory.read_word(stimulus[i].word));
      end
      start();

      next_index = 0;
      presenting = 0;
      next_offer = 0;
      cycle = 0;
      last_progress = 0;
      last_events = 0;
      quiet_cycles = 0;
      first_accept = -1;
      forever begin
        @(negedge vif.clk);
        cycle++;
        saturated_total += vif.saturated;
        memory.step(cycle);

        // offer
        if (!presenting && next_index < stimulus.size()) begin
          if (config_.offer_period > 0) begin
            if (cycle >= next_offer) begin
              presenting = 1;
              next_offer = next_offer + config_.offer_period;
            end
          end else if (config_.idle_gap_every > 0 && next_index > 0 &&
                       next_index % config_.idle_gap_every == 0 && cycle < next_offer) begin
            presenting = 0;
          end else if ($urandom_range(0, 99) < config_.offer_percent) begin
            presenting = 1;
          end
        end
        vif.s_valid = presenting;
        if (presenting) begin
          increment_t increment;
          increment = stimulus[next_index];
          vif.s_address = {increment.word[28:0], 3'b000};
          vif.s_lane = increment.lane[1:0];
          vif.s_negative = increment.negative;
          if (vif.s_ready) begin
            if (memory.pending.exists(increment.word) && memory.pending[increment.word] > 0)
              memory.pending_hits++;
            model.apply(increment);
            if (first_accept < 0) first_accept = cycle;
            last_accept   = cycle;
            last_progress = cycle;
            next_index++;
            presenting = 0;
            if (config_.idle_gap_every > 0 && next_index % config_.idle_gap_every == 0)
              next_offer = cycle + config_.idle_gap_cycles;
          end else begin
            stall_cycles++;
          end
        end else begin
          vif.s_address = {$urandom} & 32'hffff_fff8;
          vif.s_lane = 2'($urandom);
          vif.s_negative = 1'($urandom);
        end

        if (memory.events != last_events) begin
          last_events   = memory.events;
          last_progress = cycle;
        end
        if (cycle - last_progress > 20000) $fatal(1, "%s: no progress for 20000 cycles", name);

        if (next_index == stimulus.size() && !presenting && vif.idle && memory.quiet())
          quiet_cycles++;
        else quiet_cycles = 0;
        if (quiet_cycles == 3) break;
      end

      vif.run_state = `BCP_STATE_DRAINING;
      repeat (3) begin
        @(negedge vif.clk);
        saturated_total += vif.saturated;
      end
      vif.run_state = `BCP_STATE_IDLE;
      repeat (2) @(negedge vif.clk);
    endtask

    function void check_exact();
      foreach (memory.written[word]) begin
        if (!model.values.exists(word * LANES)) $fatal(1, "%s: write to word %0h", name, word);
      end
      foreach (model.values[key]) begin
        longint        word;
        logic   [63:0] expected;
        logic   [63:0] actual;
        if (key % LANES != 0) continue;
        word = key / LANES;
        expected = model.word_value(word);
        actual = memory.read_word(word);
        if (actual !== expected)
          $fatal(1, "%s: word %0h is %016h, expected %016h", name, word, actual, expected);
      end
      if (saturated_total != model.saturated)
        $fatal(1, "%s: saturated %0d, expected %0d", name, saturated_total, model.saturated);
    endfunction

    // Random read errors: a word that saw none is exact, and every increment
    // missing from a word that saw one is counted as saturated.
    function void check_with_errors(bin_model initial_bins);
      longint missing;
      missing = 0;
      foreach (model.values[key]) begin
        longint        word;
        logic   [63:0] actual;
        word   = key / LANES;
        actual = memory.read_word(word);
        if (!memory.errored.exists(word)) begin
          if (actual[16*(key%LANES)+:16] !== 16'(model.values[key]))
            $fatal(
                1,
                "%s: word %0h without errors is %016h, expected %016h",
                name,
                word,
                actual,
                model.word_value(
                    word
                )
            );
        end else begin
          int value;
          int start;
          value = model.bin_value(actual[16*(key%LANES)+:16]);
          start = initial_bins.values[key];
          if (value < start || value > model.values[key])
            $fatal(
                1,
                "%s: bin %0d of word %0h is %0d, outside %0d..%0d",
                name,
                key % LANES,
                word,
                value,
                start,
                model.values[key]
            );
          missing += model.values[key] - value;
        end
      end
      if (saturated_total != model.saturated + missing)
        $fatal(
            1,
            "%s: saturated %0d, expected %0d lost to saturation and %0d to read errors",
            name,
            saturated_total,
            model.saturated,
            missing
        );
    endfunction

    function void report();
      $display("%s: %0d increments, %0d reads, %0d writes, %0d saturated, %0d cycles", name,
               stimulus.size(), memory.read_count, memory.write_count, saturated_total, cycle);
    endfunction

    function real rate();
      if (last_accept <= first_accept) return 0.0;
      return real'(stimulus.size() - 1) * CLOCK_MHZ / real'(last_accept - first_accept);
    endfunction
  endclass

  // stimulus helpers
  function automatic longint random_word();
    return longint'({$urandom, $urandom} % WORD_LIMIT);
  endfunction

  function automatic void word_set(ref longint words[$], input int size);
    longint base;
    bit     taken[longint];
    words.delete();
    base = random_word();
    while (words.size() < size) begin
      longint word;
      word = size <= 64 ? (base + $urandom_range(0, 4 * size)) % WORD_LIMIT : random_word();
      if (!taken.exists(word)) begin
        taken[word] = 1;
        words.push_back(word);
      end
    end
  endfunction

  function automatic logic [15:0] random_bin(int delay_mode, int near_percent);
    int value;
    if ($urandom_range(0, 99) < near_percent) begin
      if (delay_mode == SEPARATE)
        value = $urandom_range(0, 1) ? 65535 - $urandom_range(0, 12) : $urandom_range(0, 12);
      else
        value = $urandom_range(
            0, 1
        ) ? 32767 - $urandom_range(
            0, 12
        ) : -32768 + $urandom_range(
            0, 12
        );
    end else begin
      value = delay_mode == SEPARATE ? $urandom_range(100, 65000) :
          $urandom_range(0, 64000) - 32000;
    end
    return 16'(value);
  endfunction

  function automatic void preload_words(hist_run run, longint words[$], int near_percent);
    foreach (words[i]) begin
      logic [63:0] data;
      for (int lane = 0; lane < LANES; lane++)
      data[16*lane+:16] = random_bin(run.config_.delay_mode, near_percent);
      run.preload(words[i], data);
    end
  endfunction

  // Delays only subtract in SUBTRACT mode, so SEPARATE runs are positive.
  function automatic void add_random(hist_run run, longint words[$], int count,
                                     int negative_percent);
    for (int i = 0; i < count; i++) begin
      bit negative;
      negative = run.config_.delay_mode == SUBTRACT && $urandom_range(0, 99) < negative_percent;
      run.add(words[$urandom_range(0, words.size()-1)], $urandom_range(0, LANES - 1), negative);
    end
  endfunction

  logic clk;
  hist_if bus (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bcp_hist dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .run_state    (bus.run_state),
      .delay_mode   (bus.delay_mode),
      .s_valid      (bus.s_valid),
      .s_address    (bus.s_address),
      .s_lane       (bus.s_lane),
      .s_negative   (bus.s_negative),
      .s_ready      (bus.s_ready),
      .m_axi_arvalid(bus.m_axi_arvalid),
      .m_axi_arready(bus.m_axi_arready),
      .m_axi_araddr (bus.m_axi_araddr),
      .m_axi_rvalid (bus.m_axi_rvalid),
      .m_axi_rready (bus.m_axi_rready),
      .m_axi_rdata  (bus.m_axi_rdata),
      .m_axi_rresp  (bus.m_axi_rresp),
      .m_axi_awvalid(bus.m_axi_awvalid),
      .m_axi_awready(bus.m_axi_awready),
      .m_axi_awaddr (bus.m_axi_awaddr),
      .m_axi_wvalid (bus.m_axi_wvalid),
      .m_axi_wready (bus.m_axi_wready),
      .m_axi_wdata  (bus.m_axi_wdata),
      .m_axi_bvalid (bus.m_axi_bvalid),
      .m_axi_bready (bus.m_axi_bready),
      .m_axi_bresp  (bus.m_axi_bresp),
      .saturated    (bus.saturated),
      .idle         (bus.idle)
  );

  // forwarding events, read from the tracker
  longint forwards;
  longint forward_matched_at_response;
  longint forward_taken_at_response;
  longint forward_tail_waits;

  always @(posedge clk) begin
    if (bus.rst_n) begin
      if (dut.forward_fire) forwards++;
      if (dut.head_forward && bus.m_axi_bvalid && dut.table_entry == dut.write_head_index)
        forward_matched_at_response++;
      if (dut.forward_fire && bus.m_axi_bvalid && dut.forward_source == dut.write_head_index)
        forward_taken_at_response++;
      if (dut.tail_held) forward_tail_waits++;
    end
  end

  function automatic void clear_forward_events();
    forwards = 0;
    forward_matched_at_response = 0;
    forward_taken_at_response = 0;
    forward_tail_waits = 0;
  endfunction

  function automatic void report_forward_events(string name);
    $display(
        "%s: %0d forwards, %0d matched and %0d taken in the cycle of the B response, %0d tail waits",
        name, forwards, forward_matched_at_response, forward_taken_at_response, forward_tail_waits);
  endfunction

  // tests
  task automatic test_random(string name, int word_count, int increments);
    for (int mode = SUBTRACT; mode <= SEPARATE; mode++) begin
      hist_config config_;
      hist_run    run;
      longint     words   [$];
      config_ = new();
      config_.delay_mode = mode;
      config_.offer_percent = $urandom_range(20, 100);
      config_.write_error_percent = 5;
      run = new(bus, config_, $sformatf("%s %s", name, mode == SEPARATE ? "separate" : "subtract"));
      word_set(words, word_count);
      preload_words(run, words, 10);
      add_random(run, words, increments, 40);
      clear_forward_events();
      run.run();
      run.check_exact();
      run.report();
      report_forward_events(run.name);
    end
  endtask

  task automatic test_same_word();
    for (int mode = SUBTRACT; mode <= SEPARATE; mode++) begin
      hist_config config_;
      hist_run    run;
      longint     words   [$];
      config_ = new();
      config_.delay_mode = mode;
      config_.idle_gap_every = 40;
      config_.idle_gap_cycles = 120;
      run =
          new(bus, config_, $sformatf("same_word %s", mode == SEPARATE ? "separate" : "subtract"));
      word_set(words, 3);
      preload_words(run, words, 20);
      // runs of one word and one lane longer than a lane count can hold,
      // with sign changes inside a run
      for (int burst = 0; burst < 60; burst++) begin
        longint word;
        int     lane;
        bit     negative;
        word = words[$urandom_range(0, words.size()-1)];
        lane = $urandom_range(0, LANES - 1);
        negative = 0;
        for (int i = 0; i < 40; i++) begin
          if (mode == SUBTRACT && $urandom_range(0, 99) < 10) negative = !negative;
          if ($urandom_range(0, 99) < 25) lane = $urandom_range(0, LANES - 1);
          run.add(word, lane, negative);
        end
      end
      run.run();
      run.check_exact();
      if (run.memory.read_count * 4 > run.stimulus.size())
        $fatal(
            1,
            "same_word: %0d reads for %0d increments, merging is weak",
            run.memory.read_count,
            run.stimulus.size()
        );
      run.report();
    end
  endtask

  task automatic test_write_pending();
    hist_config config_;
    hist_run    run;
    longint     words   [$];
    config_ = new();
    config_.delay_mode = SUBTRACT;
    config_.commit_spread = 40;
    config_.response_spread = 60;
    config_.idle_gap_every = 4;
    config_.idle_gap_cycles = 60;
    run = new(bus, config_, "write_pending");
    word_set(words, 4);
    preload_words(run, words, 0);
    // each word again while its write is out, after a gap of about one read
    for (int i = 0; i < 400; i++) begin
      run.add(words[i%4], $urandom_range(0, LANES - 1), $urandom_range(0, 1));
    end
    run.run();
    run.check_exact();
    if (run.memory.pending_hits < 50)
      $fatal(1, "write_pending: only %0d increments met a pending write", run.memory.pending_hits);
    $display("write_pending: %0d increments met a write awaiting its response",
             run.memory.pending_hits);
    run.report();
  endtask

  task automatic test_saturation();
    for (int mode = SUBTRACT; mode <= SEPARATE; mode++) begin
      hist_config config_;
      hist_run    run;
      longint     words   [$];
      config_ = new();
      config_.delay_mode = mode;
      run =
          new(bus, config_, $sformatf("saturation %s", mode == SEPARATE ? "separate" : "subtract"));
      word_set(words, 12);
      preload_words(run, words, 100);
      // mostly towards the nearer limit, so most values pin and some come back
      for (int i = 0; i < 3000; i++) begin
        longint        word;
        int            lane;
        logic   [63:0] data;
        int            value;
        bit            negative;
        word = words[$urandom_range(0, words.size()-1)];
        lane = $urandom_range(0, LANES - 1);
        data = run.memory.read_word(word);
        value = mode == SEPARATE ? int'(data[16*lane+:16]) : int'($signed(data[16*lane+:16]));
        negative = 0;
        if (mode == SUBTRACT)
          negative = (value < 0) ? ($urandom_range(0, 99) < 85) : ($urandom_range(0, 99) < 15);
        run.add(word, lane, negative);
      end
      run.run();
      run.check_exact();
      if (run.model.saturated < 500)
        $fatal(1, "saturation: only %0d increments saturated", run.model.saturated);
      run.report();
    end
  endtask

  task automatic test_read_errors();
    hist_config config_;
    hist_run    run;
    hist_run    transient;
    bin_model   initial_bins;
    longint     words        [$];

    // words that always fail lose every increment
    config_ = new();
    config_.delay_mode = SUBTRACT;
    config_.offer_percent = 60;
    run = new(bus, config_, "read_errors poisoned");
    word_set(words, 16);
    preload_words(run, words, 10);
    for (int i = 0; i < 4; i++) run.poison(words[i]);
    add_random(run, words, 4000, 40);
    run.run();
    run.check_exact();
    run.report();

    // random failures, positive increments away from the limits
    config_ = new();
    config_.delay_mode = SEPARATE;
    config_.read_error_percent = 10;
    config_.offer_percent = 80;
    transient = new(bus, config_, "read_errors random");
    word_set(words, 24);
    preload_words(transient, words, 0);
    add_random(transient, words, 4000, 0);
    initial_bins = new(SEPARATE);
    foreach (words[i]) initial_bins.load(words[i], transient.memory.read_word(words[i]));
    transient.run();
    if (transient.memory.errored.size() == 0) $fatal(1, "read_errors: no read failed");
    transient.check_with_errors(initial_bins);
    transient.report();
  endtask

  task automatic test_throughput();
    int  percents[4] = '{0, 19, 25, 100};
    real rates   [4];
    for (int step = 0; step < 4; step++) begin
      hist_config config_;
      hist_run    run;
      longint     words   [$];
      config_ = new();
      config_.delay_mode = SEPARATE;
      if (step == 0) config_.offer_period = 8;
      else config_.offer_percent = percents[step];
      run = new(
          bus,
          config_,
          step == 0 ? "throughput 8 M/s" : $sformatf(
              "throughput %.1f M/s offered", real'(percents[step] * CLOCK_MHZ) / 100.0
          )
      );
      word_set(words, 65536);
      add_random(run, words, 20000, 0);
      run.run();
      run.check_exact();
      rates[step] = run.rate();
      run.report();
      $display("%s: sustained %.2f M/s, %0d stall cycles", run.name, rates[step], run.stall_cycles);
      if (step == 0 && run.stall_cycles != 0)
        $fatal(1, "throughput: %0d stall cycles at 8 M/s", run.stall_cycles);
    end
    if (rates[3] < 8.0) $fatal(1, "throughput: sustained %.2f M/s at full offer", rates[3]);
  endtask

  // One word incremented back to back with 40-cycle reads and 30% backpressure
  // on every ready. Each forward must find the youngest write of the word.
  task automatic test_hot_word();
    string labels[3] = '{"random lanes", "one lane", "subtract"};
    for (int step = 0; step < 3; step++) begin
      hist_config config_;
      hist_run    run;
      longint     words    [$];
      int         lane;
      bit         negative;
      config_ = new();
      config_.delay_mode = step == 2 ? SUBTRACT : SEPARATE;
      config_.ready_percent = 70;
      config_.read_latency = 40;
      run = new(bus, config_, $sformatf("hot_word %s", labels[step]));
      word_set(words, 1);
      preload_words(run, words, 0);
      lane = $urandom_range(0, LANES - 1);
      negative = 0;
      for (int i = 0; i < 6000; i++) begin
        if (step == 0) lane = $urandom_range(0, LANES - 1);
        if (step == 2 && $urandom_range(0, 99) < 2) negative = !negative;
        run.add(words[0], lane, negative);
      end
      clear_forward_events();
      run.run();
      run.check_exact();
      run.report();
      report_forward_events(run.name);
      $display("%s: sustained %.2f M/s over %0d cycles", run.name, run.rate(),
               run.last_accept - run.first_accept);
      if (forwards == 0) $fatal(1, "%s: no increment was forwarded", run.name);
      if (step < 2 && run.rate() < 8.0)
        $fatal(1, "%s: sustained %.2f M/s, below 8 M/s", run.name, run.rate());
    end
  endtask

  // Increments of one word spaced so that, over the sweep, a forward meets
  // the B response of its entry both when it matches and when it takes the
  // data. Every ready is high and the memory timing is fixed.
  task automatic test_forward_at_response();
    longint matched;
    longint taken;
    matched = 0;
    taken   = 0;
    for (int gap = 0; gap < 100; gap++) begin
      hist_config config_;
      hist_run    run;
      longint     words   [$];
      config_ = new();
      config_.delay_mode = SEPARATE;
      config_.ready_percent = 100;
      config_.commit_spread = 0;
      config_.response_spread = gap % 3;
      config_.idle_gap_every = 1;
      config_.idle_gap_cycles = gap;
      run = new(bus, config_, $sformatf("forward_at_response gap %0d", gap));
      word_set(words, 1);
      preload_words(run, words, 0);
      for (int i = 0; i < 4; i++) run.add(words[0], $urandom_range(0, LANES - 1), 0);
      clear_forward_events();
      run.run();
      run.check_exact();
      matched += forward_matched_at_response;
      taken += forward_taken_at_response;
    end
    $display(
        "forward_at_response: %0d forwards matched and %0d took their data in the cycle of the B response",
        matched, taken);
    if (matched == 0 || taken == 0)
      $fatal(1, "forward_at_response: the B response never met a forward");
  endtask

  initial begin
    string name;
    int    seed;
    if (!$value$plusargs("TEST=%s", name)) name = "random_small";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    bus.rst_n = 0;
    case (name)
      "random_small": test_random(name, 8, 6000);
      "random_large": test_random(name, 4096, 6000);
      "same_word": test_same_word();
      "write_pending": test_write_pending();
      "saturation": test_saturation();
      "read_errors": test_read_errors();
      "throughput": test_throughput();
      "hot_word": test_hot_word();
      "forward_at_response": test_forward_at_response();
      default: $fatal(1, "unknown test %s", name);
    endcase
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
