typedef struct {
  longint unsigned cycle;
  logic [3:0]      id;
  logic [31:0]     addr;
  logic [63:0]     data;
} bcp_dram_beat_t;

typedef struct {
  longint unsigned first_cycle;
  longint unsigned cycle;
  logic [31:0]     addr;
  int unsigned     len;
} bcp_dram_request_t;

typedef struct {
  string           name;
  longint unsigned base;
  longint unsigned size;
} bcp_dram_region_t;

class bcp_dram_write;
  logic [3:0] id;
  logic [31:0] addr;
  int unsigned len;
  bit has_address;
  logic [63:0] data[$];
  logic [1:0] resp;
  bit committed;
  longint unsigned aw_cycle;
  longint unsigned last_cycle;
  longint unsigned commit_cycle;
  longint unsigned respond_cycle;
  longint unsigned b_cycle;
endclass

class bcp_dram_read;
  logic [3:0] id;
  logic [31:0] addr;
  logic [63:0] data;
  logic [1:0] resp;
  longint unsigned ar_cycle;
  longint unsigned ready_cycle;
  longint unsigned r_cycle;
endclass

// AXI4 slave with a sparse 64-bit memory behind the master port.
class bcp_dram_model;
  virtual bcp_axi_if vif;

  // configuration
  int unsigned read_latency = 40;
  int unsigned ready_stall_percent = 30;
  int unsigned response_delay_percent = 30;
  int unsigned response_gap_max = 8;
  int unsigned write_error_percent = 0;
  int unsigned read_error_percent = 0;
  logic [1:0] error_resp = 2'b10;
  bit check_read_hazard = 1;
  logic [63:0] fill_word = '0;

  logic [63:0] mem[longint unsigned];

  // log and statistics
  bcp_dram_beat_t beats[$];
  bit keep_beats = 1;
  int unsigned write_bursts;
  int unsigned write_beats;
  int unsigned read_count;
  int unsigned write_errors;
  int unsigned read_errors;
  int unsigned hazard_reads;
  int unsigned ordered_commits;
  int unsigned bursts_by_id[16];
  logic [31:0] failed_writes[$];

  // list write requests in issue order, from the cycle each AW was first seen
  bcp_dram_request_t list_requests[$];

  protected bcp_dram_region_t regions[$];
  protected bcp_dram_region_t error_ranges[$];
  protected bcp_dram_region_t write_error_ranges[$];
  protected bcp_dram_write aw_wait[$];
  protected bcp_dram_write w_wait[$];
  protected bcp_dram_write w_current;
  protected bcp_dram_write commits[$];
  protected bcp_dram_write b_queue[16][$];
  protected bcp_dram_read r_queue[16][$];
  protected bcp_dram_write b_active;
  protected bcp_dram_read r_active;
  protected bit awready;
  protected bit wready;
  protected bit arready;
  protected bit aw_seen;
  protected longint unsigned aw_first_cycle;
  protected bit driven_awready;
  protected bit driven_wready;
  protected bit driven_arready;
  protected bcp_dram_write driven_b;
  protected bcp_dram_read driven_r;

  function new(virtual bcp_axi_if vif);
    this.vif = vif;
  endfunction

  // regions that writes may touch; with none, every address is allowed
  function void add_region(string name, longint unsigned base, longint unsigned size);
    regions.push_back('{name, base, size});
  endfunction

  function void clear_regions();
    regions.delete();
  endfunction

  function void add_error_range(longint unsigned base, longint unsigned size);
    error_ranges.push_back('{"error", base, size});
  endfunction

  // writes to these addresses get error_resp on B, reads are answered normally
  function void add_write_error_range(longint unsigned base, longint unsigned size);
    write_error_ranges.push_back('{"write error", base, size});
  endfunction

  function void clear_error_ranges();
    error_ranges.delete();
    write_error_ranges.delete();
  endfunction

  // backdoor
  function logic [63:0] peek(longint unsigned addr);
    longint unsigned key;
    key = addr >> 3;
    return mem.exists(key) ? mem[key] : fill_word;
  endfunction

  function void poke(longint unsigned addr, logic [63:0] data);
    mem[addr>>3] = data;
  endfunction

  function bit idle();
    if (aw_wait.size() != 0 || w_wait.size() != 0 || w_current != null) return 0;
    if (b_active != null || r_active != null) return 0;
    foreach (b_queue[id]) if (b_queue[id].size() != 0 || r_queue[id].size() != 0) return 0;
    return 1;
  endfunction

  // called when a write's B response is taken
  virtual function void write_done(bcp_dram_write write);
  endfunction

  protected function bit in_ranges(const ref bcp_dram_region_t ranges[$],
                                   input longint unsigned base, input longint unsigned size);
    foreach (ranges[i])
      if (base < ranges[i].base + ranges[i].size && ranges[i].base < base + size) return 1;
    return 0;
  endfunction

  protected function bit inside_region(longint unsigned base, longint unsigned size);
    if (regions.size() == 0) return 1;
    foreach (regions[i])
      if (base >= regions[i].base && base + size <= regions[i].base + regions[i].size) return 1;
    return 0;
  endfunction

  protected function bit overlaps_pending_write(logic [31:0] addr);
    bcp_dram_write candidates[$];
    candidates = aw_wait;
    if (w_current != null && w_current.has_address) candidates.push_back(w_current);
    if (b_active != null) candidates.push_back(b_active);
    foreach (b_queue[id]) foreach (b_queue[id][i]) candidates.push_back(b_queue[id][i]);
    foreach (candidates[i]) begin
      longint unsigned base;
      base = 64'(candidates[i].addr);
      if (64'(addr) >= base && 64'(addr) < base + 8 * (64'(candidates[i].len) + 1)) return 1;
    end
    return 0;
  endfunction

  protected function void reset_channels();
    aw_wait.delete();
    w_wait.delete();
    w_current = null;
    commits.delete();
    foreach (b_queue[id]) begin
      b_queue[id].delete();
      r_queue[id].delete();
    end
    b_active = null;
    r_active = null;
    awready = 0;
    wready = 0;
    arready = 0;
    aw_seen = 0;
  endfunction

  protected function void accept_aw(longint unsigned cycle);
    bcp_dram_write write;
    longint unsigned bytes;
    if (w_wait.size() != 0) write = w_wait.pop_front();
    else if (w_current != null && !w_current.has_address) write = w_current;
    else begin
      write = new();
      aw_wait.push_back(write);
    end
    write.has_address = 1;
    write.id = vif.cb.awid;
    write.addr = vif.cb.awaddr;
    write.len = 32'(vif.cb.awlen);
    write.aw_cycle = cycle;
    bytes = 8 * (64'(write.len) + 1);
    if (write.id == `BCP_ID_LIST) list_requests.push_back('{aw_first_cycle, cycle, write.addr, write.len});

    if (vif.cb.awsize != 3'd3 || vif.cb.awburst != 2'd1 || vif.cb.awlen > 15 || write.addr[2:0] != 0)
      bcp_error("dram", $sformatf(
                "bad AW: id %0d addr %h len %0d size %0d burst %0d", write.id, write.addr,
                vif.cb.awlen, vif.cb.awsize, vif.cb.awburst));
    if (64'(write.addr & 32'hFFF) + bytes > 4096)
      bcp_error("dram", $sformatf(
                "burst at %h of %0d beats crosses a 4 KB boundary", write.addr, write.len + 1));
    if (!inside_region(64'(write.addr), bytes))
      bcp_error("dram", $sformatf(
                "write of %0d beats at %h is outside every allowed region", write.len + 1,
                write.addr));

    // W data may have been complete before its AW
    if (write.data.size() != 0 && write != w_current) complete(write, cycle);
  endfunction

  protected function void accept_w(longint unsigned cycle);
    if (w_current == null) begin
      if (aw_wait.size() != 0) w_current = aw_wait.pop_front();
      else w_current = new();
    end
    if (vif.cb.wstrb != 8'hFF) bcp_error("dram", $sformatf("WSTRB %h", vif.cb.wstrb));
    w_current.data.push_back(vif.cb.wdata);
    w_current.last_cycle = cycle;
    if (vif.cb.wlast) begin
      if (w_current.has_address) complete(w_current, cycle);
      else w_wait.push_back(w_current);
      w_current = null;
    end
  endfunction

  protected function bit same_target(bcp_dram_write a, bcp_dram_write b);
    longint unsigned a_end;
    longint unsigned b_end;
    if (a.id != b.id) return 0;
    a_end = 64'(a.addr) + 8 * (64'(a.len) + 1);
    b_end = 64'(b.addr) + 8 * (64'(b.len) + 1);
    return 64'(a.addr) < b_end && 64'(b.addr) < a_end;
  endfunction

  // A complete write is committed at a random cycle between its last beat and
  // its B response, so a read issued before the B can see the old data. A
  // write never commits ahead of an earlier write with its ID to its address.
  protected function void complete(bcp_dram_write write, longint unsigned cycle);
    int unsigned gap;
    bit held;
    if (write.data.size() != write.len + 1)
      bcp_error("dram", $sformatf(
                "write at %h has %0d beats for AWLEN %0d", write.addr, write.data.size(),
                write.len));
    gap = 1 + $urandom_range(response_gap_max, 0);
    write.respond_cycle = cycle + 64'(gap);
    write.commit_cycle = cycle + 64'($urandom_range(gap, 0));
    held = 0;
    foreach (commits[i])
      if (!commits[i].committed && same_target(commits[i], write) &&
          commits[i].commit_cycle > write.commit_cycle) begin
        write.commit_cycle = commits[i].commit_cycle;
        held = 1;
      end
    if (held) ordered_commits++;
    if (write.respond_cycle < write.commit_cycle) write.respond_cycle = write.commit_cycle;
    write.resp = 2'b00;
    if (in_ranges(error_ranges, 64'(write.addr), 8 * (64'(write.len) + 1)) ||
        in_ranges(write_error_ranges, 64'(write.addr), 8 * (64'(write.len) + 1)) ||
        bcp_chance(write_error_percent))
      write.resp = error_resp;
    commits.push_back(write);
    b_queue[write.id].push_back(write);
  endfunction

  protected function void commit(bcp_dram_write write, longint unsigned cycle);
    if (write.committed) return;
    write.committed = 1;
    write.commit_cycle = cycle;
    write_bursts++;
    bursts_by_id[write.id]++;
    if (write.resp != 2'b00) begin
      write_errors++;
      failed_writes.push_back(write.addr);
      return;
    end
    foreach (write.data[i]) begin
      longint unsigned addr;
      addr = 64'(write.addr) + 64'(8 * i);
      mem[addr>>3] = write.data[i];
      write_beats++;
      if (keep_beats) beats.push_back('{cycle, write.id, 32'(addr), write.data[i]});
    end
  endfunction

  protected function void accept_ar(longint unsigned cycle);
    bcp_dram_read read;
    read = new();
    read.id = vif.cb.arid;
    read.addr = vif.cb.araddr;
    read.ar_cycle = cycle;
    read.ready_cycle = cycle + 64'(read_latency);
    read.data = peek(64'(read.addr));
    read.resp = 2'b00;
    read_count++;
    if (vif.cb.arlen != 0 || vif.cb.arsize != 3'd3 || vif.cb.arburst != 2'd1 || read.addr[2:0] != 0)
      bcp_error("dram", $sformatf(
                "bad AR: id %0d addr %h len %0d size %0d burst %0d", read.id, read.addr,
                vif.cb.arlen, vif.cb.arsize, vif.cb.arburst));
    if (overlaps_pending_write(read.addr)) begin
      hazard_reads++;
      if (check_read_hazard)
        bcp_error("dram", $sformatf("read of %h while a write to it awaits its B response",
                                    read.addr));
    end
    if (in_ranges(error_ranges, 64'(read.addr), 8) || bcp_chance(read_error_percent)) begin
      read.resp = error_resp;
      read.data = bcp_urandom64();
      read_errors++;
    end
    r_queue[read.id].push_back(read);
  endfunction

  protected function void choose_b(longint unsigned cycle);
    int ready_ids[$];
    foreach (b_queue[id]) if (b_queue[id].size() != 0 && b_queue[id][0].respond_cycle <= cycle) ready_ids.push_back(id);
    if (ready_ids.size() == 0 || bcp_chance(response_delay_percent)) return;
    b_active = b_queue[ready_ids[$urandom_range(ready_ids.size() - 1, 0)]].pop_front();
    commit(b_active, cycle);
  endfunction

  protected function void choose_r(longint unsigned cycle);
    int ready_ids[$];
    foreach (r_queue[id]) if (r_queue[id].size() != 0 && r_queue[id][0].ready_cycle <= cycle) ready_ids.push_back(id);
    if (ready_ids.size() == 0 || bcp_chance(response_delay_percent)) return;
    r_active = r_queue[ready_ids[$urandom_range(ready_ids.size() - 1, 0)]].pop_front();
  endfunction

  function void step(longint unsigned cycle);
    if (!vif.cb.rst_n) reset_channels();
    else begin
      // transfers at this edge, responses first so that a read taken with
      // the B of its word is not a hazard
      if (b_active != null && vif.cb.bready) begin
        b_active.b_cycle = cycle;
        write_done(b_active);
        b_active = null;
      end
      if (r_active != null && vif.cb.rready) begin
        r_active.r_cycle = cycle;
        r_active = null;
      end
      if (vif.cb.awvalid && !aw_seen) begin
        aw_seen = 1;
        aw_first_cycle = cycle;
      end
      if (vif.cb.awvalid && awready) begin
        accept_aw(cycle);
        aw_seen = 0;
      end
      if (vif.cb.wvalid && wready) accept_w(cycle);
      if (vif.cb.arvalid && arready) accept_ar(cycle);

      // issue order, so that writes to one address due together land in order
      foreach (commits[i])
        if (!commits[i].committed && commits[i].commit_cycle <= cycle) commit(commits[i], cycle);
      for (int i = commits.size() - 1; i >= 0; i--) if (commits[i].committed) commits.delete(i);

      if (b_active == null) choose_b(cycle);
      if (r_active == null) choose_r(cycle);
      awready = !bcp_chance(ready_stall_percent);
      wready = !bcp_chance(ready_stall_percent);
      arready = !bcp_chance(ready_stall_percent);
    end

    // drive, touching the clocking block only on a change
    if (awready != driven_awready) vif.cb.awready <= awready;
    if (wready != driven_wready) vif.cb.wready <= wready;
    if (arready != driven_arready) vif.cb.arready <= arready;
    driven_awready = awready;
    driven_wready = wready;
    driven_arready = arready;
    if (b_active != driven_b) begin
      vif.cb.bvalid <= b_active != null;
      if (b_active != null) begin
        vif.cb.bid <= b_active.id;
        vif.cb.bresp <= b_active.resp;
      end
      driven_b = b_active;
    end
    if (r_active != driven_r) begin
      vif.cb.rvalid <= r_active != null;
      vif.cb.rlast <= r_active != null;
      if (r_active != null) begin
        vif.cb.rid <= r_active.id;
        vif.cb.rdata <= r_active.data;
        vif.cb.rresp <= r_active.resp;
      end else vif.cb.rdata <= bcp_urandom64();
      driven_r = r_active;
    end
  endfunction

  task run();
    forever begin
      @(vif.cb);
      step(bcp_cycle());
    end
  endtask
endclass
