`include "bcp_defs.vh"

interface axi_arbiter_if (
    input logic clk
);
  logic                   rst_n;
  logic                   s_list_awvalid;
  logic                   s_list_awready;
  logic [`BCP_ADDR_W-1:0] s_list_awaddr;
  logic [            7:0] s_list_awlen;
  logic                   s_list_wvalid;
  logic                   s_list_wready;
  logic [`BCP_DATA_W-1:0] s_list_wdata;
  logic                   s_list_wlast;
  logic                   s_list_bvalid;
  logic                   s_list_bready;
  logic [            1:0] s_list_bresp;
  logic                   s_hist_awvalid;
  logic                   s_hist_awready;
  logic [`BCP_ADDR_W-1:0] s_hist_awaddr;
  logic                   s_hist_wvalid;
  logic                   s_hist_wready;
  logic [`BCP_DATA_W-1:0] s_hist_wdata;
  logic                   s_hist_bvalid;
  logic                   s_hist_bready;
  logic [            1:0] s_hist_bresp;
  logic                   s_hist_arvalid;
  logic                   s_hist_arready;
  logic [`BCP_ADDR_W-1:0] s_hist_araddr;
  logic                   s_hist_rvalid;
  logic                   s_hist_rready;
  logic [`BCP_DATA_W-1:0] s_hist_rdata;
  logic [            1:0] s_hist_rresp;
  logic [  `BCP_ID_W-1:0] m_axi_awid;
  logic [`BCP_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [`BCP_DATA_W-1:0] m_axi_wdata;
  logic [            7:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [  `BCP_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [  `BCP_ID_W-1:0] m_axi_arid;
  logic [`BCP_ADDR_W-1:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [  `BCP_ID_W-1:0] m_axi_rid;
  logic [`BCP_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic                   bus_error_write;
  logic                   bus_error_read;
  logic                   idle;
endinterface

// Expected behaviour, from the interface specification (AXI usage): the list
// writer uses AWID 0 and bursts of 1 to 16 beats, the histogrammer AWID 1 and
// ARID 1 with single beats. AW requests of the two writers are granted
// round-robin per burst, W data follows AW order and B responses are routed
// by BID. At most 4 list bursts and 8 histogram writes are in flight. Every
// beat has WSTRB all ones, and an error response on B or R is reported.
//
// The specification does not say which writer wins the first tie after a
// reset, so that grant is not checked. Round-robin is taken in its usual
// sense: a writer that requests while the other was granted last wins, and a
// grant to a lone requester counts as its turn.
module tb_bcp_axi;

  parameter int PHASES = 12;
  parameter int PHASE_CYCLES = 5000;

  localparam int ADDR_W = `BCP_ADDR_W;
  localparam int DATA_W = `BCP_DATA_W;
  localparam int LIST_BURSTS_MAX = 4;
  localparam int HIST_WRITES_MAX = 8;
  localparam int READS_MAX = 8;
  localparam int BEATS_MAX = 16;
  localparam int READ_LATENCY_MAX = 40;
  localparam int WATCHDOG_CYCLES = 3000;
  localparam int DRAIN_CYCLES = 40000;

  // slave ready orders
  typedef enum int {
    AW_FIRST,
    W_FIRST,
    TOGETHER,
    RANDOM,
    STALLS
  } ready_mode_e;

  typedef virtual axi_arbiter_if arbiter_vif;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  class write_burst;
    bit                hist;
    logic [ADDR_W-1:0] address;
    int                beats;
    logic [DATA_W-1:0] data          [BEATS_MAX];
    logic [       1:0] response;
    bit                granted;
    bit                responded;
    int                due;
  endclass

  class read_beat;
    logic [DATA_W-1:0] data;
    logic [       1:0] response;
    int                due;
  endclass

  class data_burst;
    logic [DATA_W-1:0] data[$];
  endclass

  // list writer or histogrammer, upstream of the arbiter
  class writer;
    bit         hist;
    int         limit;
    int         offer_percent;
    int         valid_percent;
    int         ready_percent;
    bit         early_data;
    write_burst waiting       [$];
    write_burst data_queue    [$];
    write_burst responses     [$];
    int         beat;
    bit         aw_valid;
    bit         w_valid;
    bit         b_ready;
    int         grants;
    int         bursts_done;

    function new(bit hist);
      this.hist = hist;
      limit = hist ? HIST_WRITES_MAX : LIST_BURSTS_MAX;
    endfunction

    function void clear();
      waiting.delete();
      data_queue.delete();
      responses.delete();
      beat = 0;
      aw_valid = 1'b0;
      w_valid = 1'b0;
      b_ready = 1'b0;
    endfunction

    function void add_burst();
      write_burst burst = new();
      burst.hist = hist;
      if (hist) begin
        burst.address = {$urandom()} & ~32'h7;
        burst.beats = 1;
      end else begin
        burst.address = {$urandom()} & ~32'h7f;
        burst.beats = $urandom_range(1, BEATS_MAX);
      end
      for (int index = 0; index < burst.beats; index++) burst.data[index] = {$urandom(), $urandom()};
      waiting.push_back(burst);
      data_queue.push_back(burst);
    endfunction

    function bit busy();
      return waiting.size() != 0 || data_queue.size() != 0 || responses.size() != 0;
    endfunction

    function void step(bit generate_more);
      if (generate_more && waiting.size() < 4 && chance(offer_percent)) add_burst();
      if (!aw_valid && waiting.size() != 0 && responses.size() < limit && chance(valid_percent))
        aw_valid = 1'b1;
      if (!w_valid && data_queue.size() != 0 && (early_data || data_queue[0].granted) &&
          chance(valid_percent))
        w_valid = 1'b1;
      b_ready = chance(ready_percent);
    endfunction
  endclass

  // histogram reads, upstream of the arbiter
  class reader;
    int                valid_percent;
    int                ready_percent;
    logic [ADDR_W-1:0] waiting       [$];
    logic [ADDR_W-1:0] issued        [$];
    read_beat          returned      [$];
    bit                ar_valid;
    bit                r_ready;
    int                reads_done;

    function void clear();
      waiting.delete();
      issued.delete();
      returned.delete();
      ar_valid = 1'b0;
      r_ready  = 1'b0;
    endfunction

    function bit busy();
      return waiting.size() != 0 || issued.size() != 0 || returned.size() != 0;
    endfunction

    function void step(bit generate_more);
      if (generate_more && waiting.size() < 2 && chance(valid_percent))
        waiting.push_back({$urandom()} & ~32'h7);
      if (!ar_valid && waiting.size() != 0 && issued.size() + returned.size() < READS_MAX &&
          chance(valid_percent))
        ar_valid = 1'b1;
      r_ready = chance(ready_percent);
    endfunction
  endclass

  class arbiter_test;
    arbiter_vif  vif;
    writer       list;
    writer       hist;
    reader       reads;
    ready_mode_e mode;
    int          aw_percent;
    int          w_percent;
    int          b_percent;
    int          ar_percent;
    int          error_percent;
    int          stall_left;
    bit          stalled;
    int          cycle;
    int          progress_cycle;

    // grant order and the slave's view of the master port
    write_burst  grant_order     [$];
    write_burst  aw_seen         [$];
    data_burst   w_done          [$];
    data_burst   w_partial;
    write_burst  b_pending       [2]                                                                 [$];
    read_beat    r_pending       [$];
    int          aws_accepted;
    int          w_started;
    int          w_completed;
    bit          aw_valid;
    bit          b_valid;
    int          b_choice;
    bit          r_valid;
    bit          last_grant_known;
    bit          last_grant_hist;
    bit          error_write_expected;
    bit          error_read_expected;

    // what the run reached
    int          ties;
    int          ties_to_hist;
    int          ties_to_list;
    int          aw_before_w;
    int          w_before_aw;
    int          together;
    int          b_overtakes;
    int          write_errors;
    int          read_errors;
    int          resets;

    function new(arbiter_vif vif);
      this.vif = vif;
      list = new(1'b0);
      hist = new(1'b1);
      reads = new();
      w_partial = new();
    endfunction

    function void clear();
      list.clear();
      hist.clear();
      reads.clear();
      grant_order.delete();
      aw_seen.delete();
      w_done.delete();
      w_partial = new();
      b_pending[0].delete();
      b_pending[1].delete();
      r_pending.delete();
      aws_accepted = 0;
      w_started = 0;
      w_completed = 0;
      b_valid = 1'b0;
      r_valid = 1'b0;
      last_grant_known = 1'b0;
      error_write_expected = 1'b0;
      error_read_expected = 1'b0;
      stall_left = 0;
      stalled = 1'b0;
    endfunction

    function void pick_settings(ready_mode_e next_mode);
      mode = next_mode;
      aw_percent = $urandom_range(20, 100);
      w_percent = $urandom_range(20, 100);
      b_percent = $urandom_range(20, 100);
      ar_percent = $urandom_range(20, 100);
      error_percent = $urandom_range(0, 10);
      list.offer_percent = $urandom_range(20, 100);
      hist.offer_percent = $urandom_range(20, 100);
      list.valid_percent = $urandom_range(30, 100);
      hist.valid_percent = $urandom_range(30, 100);
      list.ready_percent = $urandom_range(30, 100);
      hist.ready_percent = $urandom_range(30, 100);
      list.early_data = 1'($urandom_range(0, 1));
      hist.early_data = 1'($urandom_range(0, 1));
      reads.valid_percent = $urandom_range(10, 80);
      reads.ready_percent = $urandom_range(30, 100);
    endfunction

    function bit busy();
      return list.busy() || hist.busy() || reads.busy() || r_pending.size() != 0 ||
          b_pending[0].size() != 0 || b_pending[1].size() != 0;
    endfunction

    // slave readiness for AW and W in the mode of the phase
    function void ready_aw_w(output bit aw_ready, output bit w_ready);
      bit both;
      case (mode)
        AW_FIRST: begin
          aw_ready = chance(aw_percent);
          w_ready  = chance(w_percent) && aws_accepted > w_completed;
        end
        W_FIRST: begin
          w_ready  = chance(w_percent);
          aw_ready = chance(aw_percent) && w_completed > aws_accepted;
        end
        TOGETHER: begin
          // both readies rise with both valids, and the later beats of an
          // accepted burst follow alone
          both = chance(aw_percent) && vif.m_axi_awvalid && vif.m_axi_wvalid;
          aw_ready = both;
          w_ready = both || (aws_accepted > w_completed && chance(w_percent));
        end
        RANDOM: begin
          aw_ready = chance(aw_percent);
          w_ready  = chance(w_percent);
        end
        default: begin
          if (stall_left == 0) begin
            stalled = !stalled;
            stall_left = stalled ? $urandom_range(10, 80) : $urandom_range(1, 24);
          end
          stall_left--;
          aw_ready = !stalled && chance(aw_percent);
          w_ready  = !stalled && chance(w_percent);
        end
      endcase
    endfunction

    function void drive_writer(writer source);
      write_burst burst;
      logic [ADDR_W-1:0] address = {$urandom()};
      logic [7:0] length = 8'($urandom());
      logic [DATA_W-1:0] data = {$urandom(), $urandom()};
      logic last = 1'($urandom());

      // fields are random while their valid is low
      if (source.aw_valid) begin
        address = source.waiting[0].address;
        length  = 8'(source.waiting[0].beats - 1);
      end
      if (source.w_valid) begin
        burst = source.data_queue[0];
        data  = burst.data[source.beat];
        last  = source.beat == burst.beats - 1;
      end
      if (source.hist) begin
        vif.s_hist_awvalid = source.aw_valid;
        vif.s_hist_awaddr  = address;
        vif.s_hist_wvalid  = source.w_valid;
        vif.s_hist_wdata   = data;
        vif.s_hist_bready  = source.b_ready;
      end else begin
        vif.s_list_awvalid = source.aw_valid;
        vif.s_list_awaddr  = address;
        vif.s_list_awlen   = length;
        vif.s_list_wvalid  = source.w_valid;
        vif.s_list_wdata   = data;
        vif.s_list_wlast   = last;
        vif.s_list_bready  = source.b_ready;
      end
    endfunction

    function void drive(bit generate_more);
      bit aw_ready;
      bit w_ready;
      bit ready_ids[2];
      logic [ADDR_W-1:0] address = {$urandom()};

      list.step(generate_more);
      hist.step(generate_more);
      reads.step(generate_more);
      drive_writer(list);
      drive_writer(hist);
      if (reads.ar_valid) address = reads.waiting[0];
      vif.s_hist_arvalid = reads.ar_valid;
      vif.s_hist_araddr  = address;
      vif.s_hist_rready  = reads.r_ready;

      ready_aw_w(aw_ready, w_ready);
      vif.m_axi_awready = aw_ready;
      vif.m_axi_wready  = w_ready;
      vif.m_axi_arready = chance(ar_percent);

      // responses of the two IDs may pass each other
      if (!b_valid) begin
        foreach (ready_ids[id]) ready_ids[id] = b_pending[id].size() != 0 && b_pending[id][0].due <= cycle;
        if (ready_ids[0] || ready_ids[1]) begin
          b_valid  = 1'b1;
          b_choice = ready_ids[0] && ready_ids[1] ? $urandom_range(0, 1) : (ready_ids[1] ? 1 : 0);
        end
      end
      vif.m_axi_bvalid = b_valid;
      vif.m_axi_bid = b_valid ? (b_choice == 1 ? `BCP_ID_HIST : `BCP_ID_LIST) : `BCP_ID_W'($urandom());
      vif.m_axi_bresp = b_valid ? b_pending[b_choice][0].response : 2'($urandom());

      if (!r_valid) r_valid = r_pending.size() != 0 && r_pending[0].due <= cycle;
      vif.m_axi_rvalid = r_valid;
      vif.m_axi_rid = `BCP_ID_HIST;
      vif.m_axi_rlast = 1'b1;
      vif.m_axi_rdata = r_valid ? r_pending[0].data : {$urandom(), $urandom()};
      vif.m_axi_rresp = r_valid ? r_pending[0].response : 2'($urandom());
    endfunction

    function logic [1:0] response();
      return chance(error_percent) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
    endfunction

    function void writer_side(writer source, bit aw, bit w, bit b, logic [1:0] bresp);
      write_burst burst;
      if (aw) begin
        burst = source.waiting.pop_front();
        burst.granted = 1'b1;
        source.responses.push_back(burst);
        source.aw_valid = 1'b0;
        source.grants++;
        grant_order.push_back(burst);
      end
      if (w) begin
        source.beat++;
        source.w_valid = 1'b0;
        if (source.beat == source.data_queue[0].beats) begin
          void'(source.data_queue.pop_front());
          source.beat = 0;
        end
      end
      if (b) begin
        if (source.responses.size() == 0) $fatal(1, "B to %s with nothing outstanding", source.hist ? "hist" : "list");
        burst = source.responses.pop_front();
        if (!burst.responded)
          $fatal(1, "B to %s before the slave answered its oldest write", source.hist ? "hist" : "list");
        if (bresp !== burst.response)
          $fatal(1, "B to %s carries %0d, the slave sent %0d", source.hist ? "hist" : "list", bresp, burst.response);
        source.bursts_done++;
      end
    endfunction

    function void match_bursts();
      write_burst burst;
      data_burst  beats;
      while (aw_seen.size() != 0 && w_done.size() != 0) begin
        burst = aw_seen.pop_front();
        beats = w_done.pop_front();
        if (beats.data.size() != burst.beats)
          $fatal(1, "%s burst at %h has %0d W beats, expected %0d", burst.hist ? "hist" : "list",
                 burst.address, beats.data.size(), burst.beats);
        foreach (beats.data[index])
          if (beats.data[index] !== burst.data[index])
            $fatal(1, "%s burst at %h beat %0d: W data %h, expected %h", burst.hist ? "hist" : "list",
                   burst.address, index, beats.data[index], burst.data[index]);
        burst.response = response();
        burst.due = cycle + $urandom_range(0, 30);
        b_pending[burst.hist].push_back(burst);
      end
    endfunction

    // everything that completes at the coming clock edge
    function void observe();
      bit list_aw = vif.s_list_awvalid && vif.s_list_awready;
      bit hist_aw = vif.s_hist_awvalid && vif.s_hist_awready;
      bit list_w = vif.s_list_wvalid && vif.s_list_wready;
      bit hist_w = vif.s_hist_wvalid && vif.s_hist_wready;
      bit list_b = vif.s_list_bvalid && vif.s_list_bready;
      bit hist_b = vif.s_hist_bvalid && vif.s_hist_bready;
      bit ar = vif.s_hist_arvalid && vif.s_hist_arready;
      bit r = vif.s_hist_rvalid && vif.s_hist_rready;
      bit m_aw = vif.m_axi_awvalid && vif.m_axi_awready;
      bit m_w = vif.m_axi_wvalid && vif.m_axi_wready;
      bit m_b = vif.m_axi_bvalid && vif.m_axi_bready;
      bit m_ar = vif.m_axi_arvalid && vif.m_axi_arready;
      bit m_r = vif.m_axi_rvalid && vif.m_axi_rready;
      bit first_beat;
      write_burst burst;
      read_beat beat;

      if (list_aw || hist_aw || list_w || hist_w || list_b || hist_b || ar || r || m_aw || m_w ||
          m_b || m_ar || m_r)
        progress_cycle = cycle;

      // error pulses follow their response by one cycle
      if (vif.bus_error_write !== error_write_expected)
        $fatal(1, "bus_error_write is %b, expected %b", vif.bus_error_write, error_write_expected);
      if (vif.bus_error_read !== error_read_expected)
        $fatal(1, "bus_error_read is %b, expected %b", vif.bus_error_read, error_read_expected);
      error_write_expected = m_b && vif.m_axi_bresp[1];
      error_read_expected = m_r && vif.m_axi_rresp[1];

      // round-robin grant per burst
      if (list_aw && hist_aw) $fatal(1, "both writers granted in one cycle");
      if (list_aw || hist_aw) begin
        if (vif.s_list_awvalid && vif.s_hist_awvalid) begin
          ties++;
          if (last_grant_known && hist_aw == last_grant_hist)
            $fatal(1, "tie granted to %s, which was also granted last", hist_aw ? "hist" : "list");
          if (hist_aw) ties_to_hist++;
          else ties_to_list++;
        end
        last_grant_known = 1'b1;
        last_grant_hist  = hist_aw;
      end

      // master AW in grant order with the writer's ID and fields
      if (m_aw) begin
        if (grant_order.size() == 0) $fatal(1, "AW at the master that no writer was granted");
        burst = grant_order.pop_front();
        if (vif.m_axi_awid !== (burst.hist ? `BCP_ID_HIST : `BCP_ID_LIST))
          $fatal(1, "AWID %0d, expected the %s writer's", vif.m_axi_awid, burst.hist ? "hist" : "list");
        if (vif.m_axi_awaddr !== burst.address || vif.m_axi_awlen !== 8'(burst.beats - 1))
          $fatal(1, "AW %h length %0d, expected %h length %0d", vif.m_axi_awaddr, vif.m_axi_awlen,
                 burst.address, burst.beats - 1);
        if (vif.m_axi_awsize !== 3'd3 || vif.m_axi_awburst !== 2'b01)
          $fatal(1, "AWSIZE %0d AWBURST %0d", vif.m_axi_awsize, vif.m_axi_awburst);
        aw_seen.push_back(burst);
      end

      // W order at the master, counted against AW
      first_beat = m_w && w_partial.data.size() == 0;
      if (m_aw && first_beat && aws_accepted == w_started) together++;
      else begin
        if (m_aw && w_started > aws_accepted) w_before_aw++;
        if (first_beat && aws_accepted > w_started) aw_before_w++;
      end
      if (m_aw) aws_accepted++;
      if (first_beat) w_started++;
      if (m_w) begin
        if (vif.m_axi_wstrb !== 8'hff) $fatal(1, "WSTRB %h", vif.m_axi_wstrb);
        w_partial.data.push_back(vif.m_axi_wdata);
        if (w_partial.data.size() > BEATS_MAX) $fatal(1, "W burst longer than %0d beats", BEATS_MAX);
        if (vif.m_axi_wlast) begin
          w_done.push_back(w_partial);
          w_partial = new();
          w_completed++;
        end
      end
      match_bursts();

      // B routed by BID
      if (m_b) begin
        burst = b_pending[b_choice].pop_front();
        burst.responded = 1'b1;
        if (b_choice == 0 && b_pending[1].size() != 0 && b_pending[1][0].due <= cycle) b_overtakes++;
        if (b_choice == 1 && b_pending[0].size() != 0 && b_pending[0][0].due <= cycle) b_overtakes++;
        if (vif.m_axi_bresp[1]) write_errors++;
        b_valid = 1'b0;
      end
      writer_side(list, list_aw, list_w, list_b, vif.s_list_bresp);
      writer_side(hist, hist_aw, hist_w, hist_b, vif.s_hist_bresp);

      // reads pass through in order
      if (ar) begin
        reads.issued.push_back(reads.waiting.pop_front());
        reads.ar_valid = 1'b0;
      end
      if (m_ar) begin
        if (reads.issued.size() == 0) $fatal(1, "AR at the master that the histogrammer did not issue");
        if (vif.m_axi_araddr !== reads.issued[0])
          $fatal(1, "ARADDR %h, expected %h", vif.m_axi_araddr, reads.issued[0]);
        if (vif.m_axi_arid !== `BCP_ID_HIST || vif.m_axi_arlen !== 8'd0 || vif.m_axi_arsize !== 3'd3 ||
            vif.m_axi_arburst !== 2'b01)
          $fatal(1, "ARID %0d ARLEN %0d ARSIZE %0d ARBURST %0d", vif.m_axi_arid, vif.m_axi_arlen,
                 vif.m_axi_arsize, vif.m_axi_arburst);
        void'(reads.issued.pop_front());
        beat = new();
        beat.data = {$urandom(), $urandom()};
        beat.response = response();
        beat.due = cycle + $urandom_range(1, READ_LATENCY_MAX);
        r_pending.push_back(beat);
      end
      if (m_r) begin
        beat = r_pending.pop_front();
        reads.returned.push_back(beat);
        if (vif.m_axi_rresp[1]) read_errors++;
        r_valid = 1'b0;
      end
      if (r) begin
        if (reads.returned.size() == 0) $fatal(1, "R to the histogrammer that the slave did not send");
        beat = reads.returned.pop_front();
        if (vif.s_hist_rdata !== beat.data || vif.s_hist_rresp !== beat.response)
          $fatal(1, "R %h resp %0d, the slave sent %h resp %0d", vif.s_hist_rdata, vif.s_hist_rresp,
                 beat.data, beat.response);
        reads.reads_done++;
      end

      if (busy() && cycle - progress_cycle > WATCHDOG_CYCLES)
        $fatal(1, "no transfer for %0d cycles in mode %s", WATCHDOG_CYCLES, mode.name());
    endfunction

    task step(bit generate_more);
      @(negedge vif.clk);
      cycle++;
      drive(generate_more);
      #1;
      observe();
    endtask

    // Reset with traffic outstanding. The slave is reset with the block, so
    // every model starts again empty.
    task reset(int cycles);
      @(negedge vif.clk);
      cycle++;
      vif.rst_n = 1'b0;
      clear();
      drive(1'b0);
      repeat (cycles) begin
        @(negedge vif.clk);
        cycle++;
        #1;
        if (vif.m_axi_awvalid || vif.m_axi_wvalid || vif.m_axi_arvalid || vif.s_list_bvalid ||
            vif.s_hist_bvalid || vif.s_hist_rvalid)
          $fatal(1, "a valid is high in reset");
      end
      vif.rst_n = 1'b1;
      resets++;
    endtask

    // both writers request in the first cycle after reset, and one is taken there
    task first_cycle();
      list.add_burst();
      hist.add_burst();
      list.aw_valid = 1'b1;
      hist.aw_valid = 1'b1;
      @(negedge vif.clk);
      cycle++;
      drive(1'b0);
      #1;
      if (!(vif.s_list_awready || vif.s_hist_awready)) $fatal(1, "no grant in the first cycle after reset");
      observe();
    endtask

    task drain();
      int start = cycle;
      while (busy()) begin
        step(1'b0);
        if (cycle - start > DRAIN_CYCLES) $fatal(1, "drain did not end in mode %s", mode.name());
      end
      repeat (4) step(1'b0);
      if (!vif.idle) $fatal(1, "idle low with nothing outstanding");
    endtask

    task run();
      ready_mode_e next_mode;
      vif.rst_n = 1'b0;
      reset(4);
      first_cycle();
      for (int phase = 0; phase < PHASES; phase++) begin
        next_mode = ready_mode_e'(phase % 5);
        pick_settings(next_mode);
        // the first phases keep both writers requesting
        if (phase < 5) begin
          list.offer_percent = 100;
          hist.offer_percent = 100;
          list.valid_percent = 100;
          hist.valid_percent = 100;
        end
        progress_cycle = cycle;
        repeat (PHASE_CYCLES) step(1'b1);
        if (phase % 3 == 2) begin
          reset($urandom_range(1, 4));
          first_cycle();
        end else begin
          drain();
        end
      end
      drain();

      $display("%0d list bursts, %0d histogram writes, %0d reads, %0d resets", list.bursts_done,
               hist.bursts_done, reads.reads_done, resets);
      $display("%0d ties (%0d to list, %0d to hist), AW before W %0d, W before AW %0d, together %0d",
               ties, ties_to_list, ties_to_hist, aw_before_w, w_before_aw, together);
      $display("%0d B sent while the other ID had one waiting, %0d write and %0d read errors", b_overtakes, write_errors,
               read_errors);
      if (ties < 100 || ties_to_list == 0 || ties_to_hist == 0 || aw_before_w == 0 ||
          w_before_aw == 0 || together == 0 || b_overtakes == 0 || write_errors == 0 ||
          read_errors == 0 || list.bursts_done < 100 || hist.bursts_done < 100 ||
          reads.reads_done < 100)
        $fatal(1, "weak traffic");
    endtask
  endclass

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  axi_arbiter_if bus (.clk(clk));

  bcp_axi dut (
      .clk            (clk),
      .rst_n          (bus.rst_n),
      .s_list_awvalid (bus.s_list_awvalid),
      .s_list_awready (bus.s_list_awready),
      .s_list_awaddr  (bus.s_list_awaddr),
      .s_list_awlen   (bus.s_list_awlen),
      .s_list_wvalid  (bus.s_list_wvalid),
      .s_list_wready  (bus.s_list_wready),
      .s_list_wdata   (bus.s_list_wdata),
      .s_list_wlast   (bus.s_list_wlast),
      .s_list_bvalid  (bus.s_list_bvalid),
      .s_list_bready  (bus.s_list_bready),
      .s_list_bresp   (bus.s_list_bresp),
      .s_hist_awvalid (bus.s_hist_awvalid),
      .s_hist_awready (bus.s_hist_awready),
      .s_hist_awaddr  (bus.s_hist_awaddr),
      .s_hist_wvalid  (bus.s_hist_wvalid),
      .s_hist_wready  (bus.s_hist_wready),
      .s_hist_wdata   (bus.s_hist_wdata),
      .s_hist_bvalid  (bus.s_hist_bvalid),
      .s_hist_bready  (bus.s_hist_bready),
      .s_hist_bresp   (bus.s_hist_bresp),
      .s_hist_arvalid (bus.s_hist_arvalid),
      .s_hist_arready (bus.s_hist_arready),
      .s_hist_araddr  (bus.s_hist_araddr),
      .s_hist_rvalid  (bus.s_hist_rvalid),
      .s_hist_rready  (bus.s_hist_rready),
      .s_hist_rdata   (bus.s_hist_rdata),
      .s_hist_rresp   (bus.s_hist_rresp),
      .m_axi_awid     (bus.m_axi_awid),
      .m_axi_awaddr   (bus.m_axi_awaddr),
      .m_axi_awlen    (bus.m_axi_awlen),
      .m_axi_awsize   (bus.m_axi_awsize),
      .m_axi_awburst  (bus.m_axi_awburst),
      .m_axi_awvalid  (bus.m_axi_awvalid),
      .m_axi_awready  (bus.m_axi_awready),
      .m_axi_wdata    (bus.m_axi_wdata),
      .m_axi_wstrb    (bus.m_axi_wstrb),
      .m_axi_wlast    (bus.m_axi_wlast),
      .m_axi_wvalid   (bus.m_axi_wvalid),
      .m_axi_wready   (bus.m_axi_wready),
      .m_axi_bid      (bus.m_axi_bid),
      .m_axi_bresp    (bus.m_axi_bresp),
      .m_axi_bvalid   (bus.m_axi_bvalid),
      .m_axi_bready   (bus.m_axi_bready),
      .m_axi_arid     (bus.m_axi_arid),
      .m_axi_araddr   (bus.m_axi_araddr),
      .m_axi_arlen    (bus.m_axi_arlen),
      .m_axi_arsize   (bus.m_axi_arsize),
      .m_axi_arburst  (bus.m_axi_arburst),
      .m_axi_arvalid  (bus.m_axi_arvalid),
      .m_axi_arready  (bus.m_axi_arready),
      .m_axi_rid      (bus.m_axi_rid),
      .m_axi_rdata    (bus.m_axi_rdata),
      .m_axi_rresp    (bus.m_axi_rresp),
      .m_axi_rlast    (bus.m_axi_rlast),
      .m_axi_rvalid   (bus.m_axi_rvalid),
      .m_axi_rready   (bus.m_axi_rready),
      .bus_error_write(bus.bus_error_write),
      .bus_error_read (bus.bus_error_read),
      .idle           (bus.idle)
  );

  initial begin
    arbiter_test test;
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_axi";
    process::self().srandom(seed);

    test = new(bus);
    test.run();
    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
