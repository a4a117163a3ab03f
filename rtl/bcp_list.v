`include "bcp_defs.vh"
`include "bcp_build.vh"

module bcp_list (
    input                         clk,
    input                         rst_n,
    input  [`BCP_RUN_STATE_W-1:0] run_state,
    input                         list_en,
    input  [     `BCP_ADDR_W-1:0] list_base,
    input  [     `BCP_ADDR_W-1:0] list_size,
    input  [     `BCP_ADDR_W-1:0] list_tail,
    input                         s_valid,
    input  [     `BCP_WORD_W-1:0] s_word,
    input                         flush,
    output [     `BCP_ADDR_W-1:0] list_head,
    output                        lost,
    output                        idle,
    output                        m_axi_awvalid,
    input                         m_axi_awready,
    output [     `BCP_ADDR_W-1:0] m_axi_awaddr,
    output [                 7:0] m_axi_awlen,
    output                        m_axi_wvalid,
    input                         m_axi_wready,
    output [     `BCP_DATA_W-1:0] m_axi_wdata,
    output                        m_axi_wlast,
    input                         m_axi_bvalid,
    output                        m_axi_bready,
    input  [                 1:0] m_axi_bresp
);

  localparam FIFO_DEPTH = 64;
  localparam FIFO_ADDR_W = 6;
  localparam FIFO_POINTER_W = FIFO_ADDR_W + 1;
  localparam PREFETCH_DEPTH = 4;
  localparam PREFETCH_COUNT_W = 3;
  localparam BEATS_W = 5;
  localparam BOUNDARY_W = 7;
  localparam BOUNDARY_BEATS = 16;
  localparam LEN_W = 4;
  localparam BURSTS_MAX = 4;
  localparam BURST_INDEX_W = 2;
  localparam BURST_POINTER_W = BURST_INDEX_W + 1;
  localparam BYTE_OFFSET_W = 3;
  localparam ADDR_W = `BCP_ADDR_W;
  localparam WORD_W = `BCP_WORD_W;
  localparam OFFSET_W = ADDR_W - BYTE_OFFSET_W;

  // run start
  reg  [`BCP_RUN_STATE_W-1:0] run_state_reg;
  wire                        run_idle;
  wire                        run_start;
  wire                        active;

  assign run_idle  = (run_state == `BCP_STATE_IDLE);
  assign run_start = (run_state == `BCP_STATE_RUNNING) && (run_state_reg == `BCP_STATE_IDLE);
  assign active    = list_en && !run_idle;

  // word fifo pointers, one bit wider than the address
  reg  [FIFO_POINTER_W-1:0] write_pointer_reg;
  reg  [FIFO_POINTER_W-1:0] write_pointer_next;
  reg  [FIFO_POINTER_W-1:0] claim_pointer_reg;
  reg  [FIFO_POINTER_W-1:0] claim_pointer_next;
  reg  [FIFO_POINTER_W-1:0] read_pointer_reg;
  reg  [FIFO_POINTER_W-1:0] read_pointer_next;
  reg  [FIFO_POINTER_W-1:0] send_pointer_reg;
  reg  [FIFO_POINTER_W-1:0] send_pointer_next;
  wire [FIFO_POINTER_W-1:0] fifo_count;
  wire [FIFO_POINTER_W-1:0] words_waiting;
  wire                      fifo_full;

  assign fifo_count    = write_pointer_reg - send_pointer_reg;
  assign words_waiting = write_pointer_reg - claim_pointer_reg;
  assign fifo_full     = (fifo_count == FIFO_DEPTH[FIFO_POINTER_W-1:0]);

  // loss marker
  reg               marker_pending_reg;
  reg               marker_pending_next;
  reg  [      31:0] lost_count_reg;
  reg  [      31:0] lost_count_next;
  reg               lost_reg;
  reg  [WORD_W-1:0] marker_word;
  wire              word_drop;
  wire              word_store;
  wire              marker_store;
  wire              fifo_write;
  wire [WORD_W-1:0] fifo_write_data;

  assign word_drop = active && s_valid && (marker_pending_reg || fifo_full);
  assign word_store = active && s_valid && !marker_pending_reg && !fifo_full;
  assign marker_store = active && !s_valid && marker_pending_reg && !fifo_full;
  assign fifo_write = word_store || marker_store;
  assign fifo_write_data = marker_store ? marker_word : s_word;

  always @* begin
    marker_word                 = {WORD_W{1'b0}};
    marker_word[`BCP_WORD_TYPE] = `BCP_TYPE_LOSS;
    marker_word[`BCP_WORD_LOST] = lost_count_reg;

    marker_pending_next         = marker_pending_reg;
    lost_count_next             = lost_count_reg;
    if (word_drop) begin
      marker_pending_next = 1'b1;
      lost_count_next     = lost_count_reg + 1'b1;
    end else if (marker_store) begin
      marker_pending_next = 1'b0;
      lost_count_next     = 32'd0;
    end
    if (run_idle) begin
      marker_pending_next = 1'b0;
      lost_count_next     = 32'd0;
    end
  end

  // read side
  reg  [                 1:0] read_stage_reg;
  wire                        ram_read;
  wire [          WORD_W-1:0] ram_read_data;
  wire                        prefetch_push;
  wire                        w_handshake;
  wire                        prefetch_valid;
  wire [          WORD_W-1:0] prefetch_word;
  wire [PREFETCH_COUNT_W-1:0] prefetch_count;
  wire [PREFETCH_COUNT_W-1:0] prefetch_level;

  // the read credit keeps room for every push
  (* maybe_unused *)
  wire                        unused_prefetch_ready;

  // Reads are counted from issue until their data lands in the prefetch
  // queue, so a read is only issued when its word will have a place.
  assign prefetch_level = prefetch_count + {2'b00, read_stage_reg[0]} + {2'b00, read_stage_reg[1]};
  assign ram_read = (read_pointer_reg != write_pointer_reg) &&
      (prefetch_level < PREFETCH_DEPTH[PREFETCH_COUNT_W-1:0]);
  assign prefetch_push = read_stage_reg[1];

  bcp_ram_2p #(
      .DEPTH    (FIFO_DEPTH),
      .WIDTH    (WORD_W),
      .USE_MACRO(`BCP_MACRO_DEFAULT)
  ) word_ram (
      .clk    (clk),
      .wr_en  (fifo_write),
      .wr_addr(write_pointer_reg[FIFO_ADDR_W-1:0]),
      .wr_data(fifo_write_data),
      .rd_en  (ram_read),
      .rd_addr(read_pointer_reg[FIFO_ADDR_W-1:0]),
      .rd_data(ram_read_data)
  );

  bcp_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(WORD_W)
  ) prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (run_idle),
      .s_valid(prefetch_push),
      .s_ready(unused_prefetch_ready),
      .s_data (ram_read_data),
      .m_valid(prefetch_valid),
      .m_ready(w_handshake),
      .m_data (prefetch_word),
      .count  (prefetch_count)
  );

  // burst queue, one entry per burst from decision to B
  reg  [          LEN_W-1:0] burst_len_reg            [0:BURSTS_MAX-1];
  reg  [BURST_POINTER_W-1:0] burst_issue_pointer_reg;
  reg  [BURST_POINTER_W-1:0] burst_issue_pointer_next;
  reg  [BURST_POINTER_W-1:0] burst_data_pointer_reg;
  reg  [BURST_POINTER_W-1:0] burst_data_pointer_next;
  reg  [BURST_POINTER_W-1:0] burst_done_pointer_reg;
  reg  [BURST_POINTER_W-1:0] burst_done_pointer_next;
  wire [BURST_POINTER_W-1:0] bursts_in_flight;

  assign bursts_in_flight = burst_issue_pointer_reg - burst_done_pointer_reg;

  // Ring offsets are kept in words, because LIST_TAIL and LIST_SIZE are
  // multiples of 8 bytes.
  wire [OFFSET_W-1:0] tail_words;
  wire [OFFSET_W-1:0] size_words;
  // aligned by the register block
  (* maybe_unused *)
  wire [BOUNDARY_W+2*BYTE_OFFSET_W-1:0] unused_low_bits;

  assign unused_low_bits = {
    list_base[BOUNDARY_W-1:0], list_tail[BYTE_OFFSET_W-1:0], list_size[BYTE_OFFSET_W-1:0]
  };

  assign tail_words = list_tail[ADDR_W-1:BYTE_OFFSET_W];
  assign size_words = list_size[ADDR_W-1:BYTE_OFFSET_W];

  // burst decision
  reg  [OFFSET_W-1:0] issue_pointer_reg;
  reg  [OFFSET_W-1:0] issue_pointer_next;
  reg                 awvalid_reg;
  reg                 awvalid_next;
  reg  [   LEN_W-1:0] awlen_reg;
  reg  [   LEN_W-1:0] awlen_next;
  wire [OFFSET_W-1:0] issue_sum;
  wire [OFFSET_W-1:0] issue_wrapped;
  wire [ BEATS_W-1:0] boundary_beats;
  wire [ BEATS_W-1:0] burst_beats;
  wire [  OFFSET_W:0] tail_distance;
  wire                tail_behind;
  wire [OFFSET_W-1:0] ring_gap;
  wire                burst_complete;
  wire                burst_wanted;
  wire                ring_room;
  wire                burst_issue;
  wire                aw_handshake;

  // beats left before the next 128-byte boundary
  assign boundary_beats = BOUNDARY_BEATS[BEATS_W-1:0] -
      {1'b0, issue_pointer_reg[BOUNDARY_W-BYTE_OFFSET_W-1:0]};
  assign burst_complete = (words_waiting >= {2'b00, boundary_beats});
  assign burst_beats = burst_complete ? boundary_beats : words_waiting[BEATS_W-1:0];

  // A flush waits for a pending marker, which enters the FIFO in the next
  // cycle because nothing arrives while flushing.
  assign burst_wanted = burst_complete ||
      (flush && (words_waiting != {FIFO_POINTER_W{1'b0}}) && !marker_pending_reg);

  // equal pointers mean an empty ring, so a burst must leave at least one word free
  assign tail_distance = {1'b0, tail_words} - {1'b0, issue_pointer_reg};
  assign tail_behind = tail_distance[OFFSET_W] || (tail_distance == {(OFFSET_W + 1) {1'b0}});
  assign ring_gap = tail_behind ? tail_distance[OFFSET_W-1:0] + size_words :
      tail_distance[OFFSET_W-1:0];
  assign ring_room = (ring_gap > {{(OFFSET_W - BEATS_W) {1'b0}}, burst_beats});

  assign burst_issue = !run_idle && !run_start && !awvalid_reg && burst_wanted && ring_room &&
      (bursts_in_flight < BURSTS_MAX[BURST_POINTER_W-1:0]);
  assign aw_handshake = awvalid_reg && m_axi_awready;

  // No burst crosses a 128-byte boundary and LIST_SIZE is a multiple of 128,
  // so a burst ends at LIST_SIZE at the most and only wraps to zero there.
  assign issue_sum = issue_pointer_reg + {{(OFFSET_W - LEN_W - 1) {1'b0}}, {1'b0, awlen_reg} + 1'b1};
  assign issue_wrapped = (issue_sum == size_words) ? {OFFSET_W{1'b0}} : issue_sum;

  always @* begin
    issue_pointer_next = issue_pointer_reg;
    awvalid_next = awvalid_reg;
    awlen_next = awlen_reg;

    if (run_start) begin
      issue_pointer_next = tail_words;
    end else if (aw_handshake) begin
      issue_pointer_next = issue_wrapped;
    end

    if (burst_issue) begin
      awvalid_next = 1'b1;
      awlen_next   = burst_beats[LEN_W-1:0] - 1'b1;
    end else if (aw_handshake) begin
      awvalid_next = 1'b0;
    end
  end

  // write data
  reg  [LEN_W-1:0] beat_reg;
  reg  [LEN_W-1:0] beat_next;
  wire             burst_open;
  wire             b_handshake;

  assign burst_open   = (burst_data_pointer_reg != burst_issue_pointer_reg);
  assign m_axi_wvalid = burst_open && prefetch_valid;
  assign m_axi_wdata  = prefetch_word;
  assign m_axi_wlast  = (beat_reg == burst_len_reg[burst_data_pointer_reg[BURST_INDEX_W-1:0]]);
  assign w_handshake  = m_axi_wvalid && m_axi_wready;
  assign b_handshake  = m_axi_bvalid && m_axi_bready;

  // head, which advances whatever the response because bcp_axi counts the errors
  reg  [OFFSET_W-1:0] head_reg;
  reg  [OFFSET_W-1:0] head_next;
  wire [OFFSET_W-1:0] head_sum;
  wire [OFFSET_W-1:0] head_wrapped;
  (* maybe_unused *)
  wire [         1:0] unused_bresp;

  assign unused_bresp = m_axi_bresp;

  assign head_sum = head_reg + {{(OFFSET_W - LEN_W - 1) {1'b0}},
                                {1'b0, burst_len_reg[burst_done_pointer_reg[BURST_INDEX_W-1:0]]} + 1'b1};
  assign head_wrapped = (head_sum == size_words) ? {OFFSET_W{1'b0}} : head_sum;

  always @* begin
    head_next = head_reg;
    if (run_start) begin
      head_next = tail_words;
    end else if (b_handshake) begin
      head_next = head_wrapped;
    end
  end

  // pointers
  always @* begin
    write_pointer_next       = write_pointer_reg;
    claim_pointer_next       = claim_pointer_reg;
    read_pointer_next        = read_pointer_reg;
    send_pointer_next        = send_pointer_reg;
    burst_issue_pointer_next = burst_issue_pointer_reg;
    burst_data_pointer_next  = burst_data_pointer_reg;
    burst_done_pointer_next  = burst_done_pointer_reg;
    beat_next                = beat_reg;

    if (fifo_write) write_pointer_next = write_pointer_reg + 1'b1;
    if (ram_read) read_pointer_next = read_pointer_reg + 1'b1;

    if (burst_issue) begin
      claim_pointer_next       = claim_pointer_reg + {2'b00, burst_beats};
      burst_issue_pointer_next = burst_issue_pointer_reg + 1'b1;
    end

    if (w_handshake) begin
      send_pointer_next = send_pointer_reg + 1'b1;
      if (m_axi_wlast) begin
        burst_data_pointer_next = burst_data_pointer_reg + 1'b1;
        beat_next               = {LEN_W{1'b0}};
      end else begin
        beat_next = beat_reg + 1'b1;
      end
    end

    if (b_handshake) burst_done_pointer_next = burst_done_pointer_reg + 1'b1;

    // The FIFO is emptied in IDLE to keep every word of a run out of the ring
    // of the next. A drain ends with the FIFO empty, and nothing is dropped in
    // normal operation.
    if (run_idle) begin
      write_pointer_next = {FIFO_POINTER_W{1'b0}};
      claim_pointer_next = {FIFO_POINTER_W{1'b0}};
      read_pointer_next  = {FIFO_POINTER_W{1'b0}};
      send_pointer_next  = {FIFO_POINTER_W{1'b0}};
    end
  end

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      run_state_reg           <= `BCP_STATE_IDLE;
      write_pointer_reg       <= {FIFO_POINTER_W{1'b0}};
      claim_pointer_reg       <= {FIFO_POINTER_W{1'b0}};
      read_pointer_reg        <= {FIFO_POINTER_W{1'b0}};
      send_pointer_reg        <= {FIFO_POINTER_W{1'b0}};
      read_stage_reg          <= 2'b00;
      marker_pending_reg      <= 1'b0;
      lost_count_reg          <= 32'd0;
      lost_reg                <= 1'b0;
      burst_issue_pointer_reg <= {BURST_POINTER_W{1'b0}};
      burst_data_pointer_reg  <= {BURST_POINTER_W{1'b0}};
      burst_done_pointer_reg  <= {BURST_POINTER_W{1'b0}};
      beat_reg                <= {LEN_W{1'b0}};
      issue_pointer_reg       <= {OFFSET_W{1'b0}};
      head_reg                <= {OFFSET_W{1'b0}};
      awvalid_reg             <= 1'b0;
    end else begin
      run_state_reg           <= run_state;
      write_pointer_reg       <= write_pointer_next;
      claim_pointer_reg       <= claim_pointer_next;
      read_pointer_reg        <= read_pointer_next;
      send_pointer_reg        <= send_pointer_next;
      read_stage_reg          <= run_idle ? 2'b00 : {read_stage_reg[0], ram_read};
      marker_pending_reg      <= marker_pending_next;
      lost_count_reg          <= lost_count_next;
      lost_reg                <= word_drop;
      burst_issue_pointer_reg <= burst_issue_pointer_next;
      burst_data_pointer_reg  <= burst_data_pointer_next;
      burst_done_pointer_reg  <= burst_done_pointer_next;
      beat_reg                <= beat_next;
      issue_pointer_reg       <= issue_pointer_next;
      head_reg                <= head_next;
      awvalid_reg             <= awvalid_next;
    end
  end

  // payload registers
  always @(posedge clk) begin
    awlen_reg <= awlen_next;
    if (burst_issue) burst_len_reg[burst_issue_pointer_reg[BURST_INDEX_W-1:0]] <= awlen_next;
  end

  assign m_axi_awvalid = awvalid_reg;
  // The issue pointer holds still while AW is offered, and the arbiter
  // registers the address, so the sum needs no flop of its own. LIST_BASE is
  // a multiple of 128 bytes.
  assign m_axi_awaddr = {
    list_base[ADDR_W-1:BOUNDARY_W] + issue_pointer_reg[OFFSET_W-1:BOUNDARY_W-BYTE_OFFSET_W],
    issue_pointer_reg[BOUNDARY_W-BYTE_OFFSET_W-1:0],
    {BYTE_OFFSET_W{1'b0}}
  };
  assign m_axi_awlen = {4'b0000, awlen_reg};
  assign m_axi_bready = 1'b1;
  assign list_head = {head_reg, {BYTE_OFFSET_W{1'b0}}};
  assign lost = lost_reg;
  assign idle = (fifo_count == {FIFO_POINTER_W{1'b0}}) && !marker_pending_reg &&
      (bursts_in_flight == {BURST_POINTER_W{1'b0}}) && !s_valid;

endmodule
