`include "bcp_defs.vh"

module bcp_hist #(
    parameter SLOTS      = 8,
    parameter WRITES     = 8,
    parameter FIFO_DEPTH = 32
) (
    input                         clk,
    input                         rst_n,
    input  [`BCP_RUN_STATE_W-1:0] run_state,
    input                         delay_mode,
    input                         s_valid,
    input  [     `BCP_ADDR_W-1:0] s_address,
    input  [                 1:0] s_lane,
    input                         s_negative,
    output                        s_ready,
    output                        m_axi_arvalid,
    input                         m_axi_arready,
    output [     `BCP_ADDR_W-1:0] m_axi_araddr,
    input                         m_axi_rvalid,
    output                        m_axi_rready,
    input  [     `BCP_DATA_W-1:0] m_axi_rdata,
    input  [                 1:0] m_axi_rresp,
    output                        m_axi_awvalid,
    input                         m_axi_awready,
    output [     `BCP_ADDR_W-1:0] m_axi_awaddr,
    output                        m_axi_wvalid,
    input                         m_axi_wready,
    output [     `BCP_DATA_W-1:0] m_axi_wdata,
    input                         m_axi_bvalid,
    output                        m_axi_bready,
    input  [                 1:0] m_axi_bresp,
    output [                 7:0] saturated,
    output                        idle
);

  localparam ADDR_W = `BCP_ADDR_W;
  localparam DATA_W = `BCP_DATA_W;
  localparam OFFSET_W = 3;
  localparam WORD_W = ADDR_W - OFFSET_W;
  localparam LANES = 4;
  localparam LANE_W = 2;
  localparam BIN_W = 16;
  localparam COUNT_W = 4;
  localparam COUNTS_W = LANES * COUNT_W;
  localparam TOTAL_W = COUNT_W + LANE_W;
  localparam SATURATED_W = 8;
  localparam INCREMENT_W = WORD_W + LANE_W + 1;
  localparam FIFO_POINTER_W = $clog2(FIFO_DEPTH);
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam SLOT_W = $clog2(SLOTS);
  localparam ORDER_COUNT_W = $clog2(SLOTS + 1);
  localparam WRITE_W = $clog2(WRITES);
  localparam WRITE_POINTER_W = WRITE_W + 1;
  localparam TABLE_W = WORD_W + DATA_W;

  // slot states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_READ = 2'd1;
  localparam [STATE_W-1:0] SLOT_FORWARD = 2'd2;

  // a lane count at its maximum takes no more increments
  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  wire idle_state;

  assign idle_state = (run_state == `BCP_STATE_IDLE);

  // increment fifo, cleared between runs
  reg  [        FIFO_POINTER_W-1:0] fifo_write_pointer_reg;
  reg  [        FIFO_POINTER_W-1:0] fifo_write_pointer_next;
  reg  [        FIFO_POINTER_W-1:0] fifo_read_pointer_reg;
  reg  [        FIFO_POINTER_W-1:0] fifo_read_pointer_next;
  reg  [          FIFO_COUNT_W-1:0] fifo_count_reg;
  reg  [          FIFO_COUNT_W-1:0] fifo_count_next;
  reg                               fifo_settle_reg;
  wire                              fifo_push;
  wire                              fifo_valid;
  wire                              fifo_pop;
  wire [           INCREMENT_W-1:0] fifo_data;

  wire [FIFO_DEPTH*INCREMENT_W-1:0] fifo_rows;

  assign s_ready = (fifo_count_reg != FIFO_DEPTH[FIFO_COUNT_W-1:0]);
  assign fifo_push = s_valid && s_ready;

  // The row written last cycle is still settling, so a lone entry waits one
  // more cycle before it can be read.
  assign fifo_valid = (fifo_count_reg > {{(FIFO_COUNT_W - 1) {1'b0}}, 1'b1}) ||
      ((fifo_count_reg != {FIFO_COUNT_W{1'b0}}) && !fifo_settle_reg);

  always @* begin
    fifo_write_pointer_next = fifo_write_pointer_reg;
    fifo_read_pointer_next  = fifo_read_pointer_reg;
    fifo_count_next         = fifo_count_reg;

    if (idle_state) begin
      fifo_write_pointer_next = {FIFO_POINTER_W{1'b0}};
      fifo_read_pointer_next  = {FIFO_POINTER_W{1'b0}};
      fifo_count_next         = {FIFO_COUNT_W{1'b0}};
    end else begin
      if (fifo_push) fifo_write_pointer_next = fifo_write_pointer_reg + 1'b1;
      if (fifo_pop) fifo_read_pointer_next = fifo_read_pointer_reg + 1'b1;
      if (fifo_push && !fifo_pop) fifo_count_next = fifo_count_reg + 1'b1;
      if (!fifo_push && fifo_pop) fifo_count_next = fifo_count_reg - 1'b1;
    end
  end

  bcp_latch_rf #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(INCREMENT_W)
  ) increments (
      .clk    (clk),
      .wr_en  (fifo_push),
      .wr_addr(fifo_write_pointer_reg),
      .wr_data({s_address[ADDR_W-1:OFFSET_W], s_lane, s_negative}),
      .rd_en  (fifo_valid),
      .rd_addr(fifo_read_pointer_reg),
      .rd_data(fifo_data),
      .rows   (fifo_rows)
  );

  // the increments are word aligned
  (* maybe_unused *)
  wire [OFFSET_W-1:0] unused_offset;

  assign unused_offset = s_address[OFFSET_W-1:0];

  // head register, compared against the slots and the write table
  reg               head_valid_reg;
  reg               head_valid_next;
  reg  [WORD_W-1:0] head_word_reg;
  reg  [LANE_W-1:0] head_lane_reg;
  reg               head_negative_reg;
  wire              head_take;

  assign fifo_pop = fifo_valid && (!head_valid_reg || head_take);

  always @* begin
    head_valid_next = head_valid_reg;
    if (fifo_pop) head_valid_next = 1'b1;
    else if (head_take) head_valid_next = 1'b0;
    if (idle_state) head_valid_next = 1'b0;
  end

  // slots
  reg [SLOTS*STATE_W-1:0] slot_state_reg;
  reg [SLOTS*STATE_W-1:0] slot_state_next;
  reg [       WORD_W-1:0] slot_word_reg      [0:SLOTS-1];
  reg [       WORD_W-1:0] slot_word_next     [0:SLOTS-1];
  reg [        SLOTS-1:0] slot_negative_reg;
  reg [        SLOTS-1:0] slot_negative_next;
  reg [     COUNTS_W-1:0] slot_count_reg     [0:SLOTS-1];
  reg [     COUNTS_W-1:0] slot_count_next    [0:SLOTS-1];
  reg [      WRITE_W-1:0] slot_source_reg    [0:SLOTS-1];
  reg [      WRITE_W-1:0] slot_source_next   [0:SLOTS-1];
  reg [        SLOTS-1:0] slot_busy;
  reg [        SLOTS-1:0] slot_forward;

  always @* begin : slot_flags
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_busy[slot]    = (slot_state_reg[slot*STATE_W+:STATE_W] != SLOT_FREE);
      slot_forward[slot] = (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_FORWARD);
    end
  end

  // read address
  reg               ar_valid_reg;
  reg               ar_valid_next;
  reg  [WORD_W-1:0] ar_word_reg;
  reg  [WORD_W-1:0] ar_word_next;
  wire              ar_open;

  assign ar_open = !ar_valid_reg || m_axi_arready;

  // apply
  wire                read_fire;
  wire                forward_fire;
  wire                apply_fire;
  wire                apply_error;
  wire [  SLOT_W-1:0] read_slot;
  wire [  SLOT_W-1:0] apply_slot;
  reg  [   SLOTS-1:0] slot_applied;
  wire [COUNTS_W-1:0] apply_counts;
  wire                apply_negative;
  wire [  WORD_W-1:0] apply_word;
  wire [  DATA_W-1:0] apply_base;
  wire [  DATA_W-1:0] apply_data;
  wire [COUNTS_W-1:0] apply_lost;
  wire                write_push;
  reg                 write_full_reg;
  wire                table_match;
  reg  [ WRITE_W-1:0] table_entry;

  // tracker lookup
  reg  [   SLOTS-1:0] slot_match;
  reg  [   SLOTS-1:0] slot_full;
  reg  [   SLOTS-1:0] slot_open;
  reg  [   SLOTS-1:0] slot_vacant;
  reg                 free_found;
  reg  [  SLOT_W-1:0] free_slot;
  reg                 write_settle_reg;
  reg  [  WORD_W-1:0] settle_word_reg;
  wire                settle_match;
  wire                head_merge;
  wire                head_read;
  wire                head_forward;
  wire                head_allocate;

  always @* begin : slot_match_search
    integer slot;
    integer lane;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_match[slot] = slot_busy[slot] && (slot_word_reg[slot] == head_word_reg);

      slot_full[slot]  = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if ((head_lane_reg == lane[LANE_W-1:0]) &&
            (slot_count_reg[slot][lane*COUNT_W+:COUNT_W] == COUNT_FULL))
          slot_full[slot] = 1'b1;
      end

      // a slot applied in this cycle takes no merge
      slot_open[slot] = ((slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_READ) ||
                         (slot_state_reg[slot*STATE_W+:STATE_W] == SLOT_FORWARD)) &&
          (slot_negative_reg[slot] == head_negative_reg) && !slot_full[slot] &&
          !slot_applied[slot];
    end
  end

  // A slot applied in this cycle is taken again at once. Its word and counts
  // are still read by the apply, and the new ones are stored at the edge.
  always @* begin : free_search
    integer slot;
    free_found = 1'b0;
    free_slot  = {SLOT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_vacant[slot] = !slot_busy[slot] || slot_applied[slot];
      if (!free_found && slot_vacant[slot]) begin
        free_found = 1'b1;
        free_slot  = slot[SLOT_W-1:0];
      end
    end
  end

  // The table row written in the previous cycle still settles and cannot be
  // matched, so a head with its word waits on a copy of the word.
  assign settle_match = write_settle_reg && (settle_word_reg == head_word_reg);

  assign head_merge = head_valid_reg && |(slot_match & slot_open);
  assign head_read = head_valid_reg && !(|slot_match) && !settle_match && !table_match &&
      free_found && ar_open;
  assign head_forward = head_valid_reg && !(|slot_match) && !settle_match && table_match &&
      free_found;
  assign head_allocate = head_read || head_forward;
  assign head_take = head_merge || head_allocate;

  // slot updates
  always @* begin : slot_update
    integer slot;
    integer lane;
    lane = 0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_state_next[slot*STATE_W+:STATE_W] = slot_state_reg[slot*STATE_W+:STATE_W];
      slot_word_next[slot] = slot_word_reg[slot];
      slot_negative_next[slot] = slot_negative_reg[slot];
      slot_count_next[slot] = slot_count_reg[slot];
      slot_source_next[slot] = slot_source_reg[slot];

      if (slot_applied[slot]) slot_state_next[slot*STATE_W+:STATE_W] = SLOT_FREE;

      if (head_allocate && (free_slot == slot[SLOT_W-1:0])) begin
        slot_state_next[slot*STATE_W+:STATE_W] = head_forward ? SLOT_FORWARD : SLOT_READ;
        slot_word_next[slot] = head_word_reg;
        slot_negative_next[slot] = head_negative_reg;
        slot_source_next[slot] = table_entry;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (head_lane_reg == lane[LANE_W-1:0])
            slot_count_next[slot][lane*COUNT_W+:COUNT_W] = COUNT_ONE;
          else slot_count_next[slot][lane*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
        end
      end

      if (head_merge && slot_match[slot]) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (head_lane_reg == lane[LANE_W-1:0]) begin
            slot_count_next[slot][lane*COUNT_W+:COUNT_W] =
                slot_count_reg[slot][lane*COUNT_W+:COUNT_W] + COUNT_ONE;
          end
        end
      end
    end
  end

  always @* begin
    ar_valid_next = ar_valid_reg;
    ar_word_next  = ar_word_reg;
    if (m_axi_arready) ar_valid_next = 1'b0;
    if (head_read) begin
      ar_valid_next = 1'b1;
      ar_word_next  = head_word_reg;
    end
  end

  // Read slots in issue order, matched to the returning data. Every read slot
  // has one place, and a slot taken again in its apply cycle is pushed as it
  // is popped, also when all places are used. The count is left for the
  // checker.
  reg [       SLOT_W-1:0] order_slot_reg          [0:SLOTS-1];
  reg [       SLOT_W-1:0] order_write_pointer_reg;
  reg [       SLOT_W-1:0] order_read_pointer_reg;
  reg [ORDER_COUNT_W-1:0] order_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_write_pointer_reg <= {SLOT_W{1'b0}};
      order_read_pointer_reg  <= {SLOT_W{1'b0}};
      order_count_reg         <= {ORDER_COUNT_W{1'b0}};
    end else begin
      if (head_read) order_write_pointer_reg <= order_write_pointer_reg + 1'b1;
      if (read_fire) order_read_pointer_reg <= order_read_pointer_reg + 1'b1;
      if (head_read && !read_fire) order_count_reg <= order_count_reg + 1'b1;
      if (!head_read && read_fire) order_count_reg <= order_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (head_read) order_slot_reg[order_write_pointer_reg] <= free_slot;
  end

  assign read_slot = order_slot_reg[order_read_pointer_reg];

  // Write table. Entries are taken at the tail when a word is applied, leave
  // through the AW and W pointers, and stop awaiting B at the head, where the
  // responses return in order.
  reg  [         WRITES-1:0] write_busy_reg;
  reg  [         WRITES-1:0] write_busy_next;
  reg  [         WRITES-1:0] write_live_reg;
  reg  [         WRITES-1:0] write_live_next;
  reg  [WRITE_POINTER_W-1:0] write_tail_reg;
  reg  [WRITE_POINTER_W-1:0] write_tail_next;
  reg  [WRITE_POINTER_W-1:0] write_ready_tail_reg;
  reg  [WRITE_POINTER_W-1:0] write_address_pointer_reg;
  reg  [WRITE_POINTER_W-1:0] write_address_pointer_next;
  reg  [WRITE_POINTER_W-1:0] write_data_pointer_reg;
  reg  [WRITE_POINTER_W-1:0] write_data_pointer_next;
  reg  [WRITE_POINTER_W-1:0] write_head_reg;
  reg  [WRITE_POINTER_W-1:0] write_head_next;
  wire [ WRITES*TABLE_W-1:0] table_rows;
  wire [        TABLE_W-1:0] table_read;
  reg  [         WRITES-1:0] write_data_select_reg;
  reg  [         WRITES-1:0] write_data_select_next;
  reg  [         DATA_W-1:0] write_data_out;
  reg  [         WRITES-1:0] write_address_select_reg;
  reg  [         WRITES-1:0] write_address_select_next;
  reg  [         WORD_W-1:0] write_address_out;
  reg  [         WORD_W-1:0] write_word                 [0:WRITES-1];
  reg  [         DATA_W-1:0] write_data                 [0:WRITES-1];
  reg  [         WRITES-1:0] write_settling;
  reg  [         WRITES-1:0] write_hit;
  wire [        WRITE_W-1:0] write_tail_index;
  wire [        WRITE_W-1:0] write_head_index;
  wire                       aw_valid;
  wire                       w_valid;
  wire                       aw_fire;
  wire                       w_fire;
  wire                       b_fire;

  assign write_tail_index = write_tail_reg[WRITE_W-1:0];
  assign write_head_index = write_head_reg[WRITE_W-1:0];
  // The row pushed last cycle still settles and is not read, so the table is
  // ready up to the last cycle's tail, which is kept in a register of its own.
  always @* begin : table_lookup
    integer entry;
    for (entry = 0; entry < WRITES; entry = entry + 1) begin
      write_word[entry] = table_rows[entry*TABLE_W+DATA_W+:WORD_W];
      write_data[entry] = table_rows[entry*TABLE_W+:DATA_W];
      write_settling[entry] = write_settle_reg &&
          (write_ready_tail_reg[WRITE_W-1:0] == entry[WRITE_W-1:0]);
      write_hit[entry] = write_live_reg[entry] && !write_settling[entry] &&
          (write_word[entry] == head_word_reg);
    end
  end

  // at most one live entry holds a word, the youngest write of it
  always @* begin : table_encode
    integer entry;
    table_entry = {WRITE_W{1'b0}};
    for (entry = 0; entry < WRITES; entry = entry + 1) begin
      if (write_hit[entry]) table_entry = table_entry | entry[WRITE_W-1:0];
    end
  end

  assign table_match = |write_hit;

  // Forwarding. The slot whose source row is next at the tail goes first,
  // because only its own push may overwrite that row.
  reg  [  SLOTS-1:0] slot_holds_tail_reg;
  reg  [  SLOTS-1:0] slot_holds_tail_next;
  wire               tail_held;
  wire [WRITE_W-1:0] write_tail_following;
  wire               entry_at_tail;
  wire               entry_following_tail;
  reg                forward_found_reg;
  reg                forward_found_next;
  reg  [ SLOT_W-1:0] forward_slot_reg;
  reg  [ SLOT_W-1:0] forward_slot_next;
  reg  [WRITE_W-1:0] forward_source;
  reg  [ DATA_W-1:0] forward_data;
  reg                read_turn_reg;
  wire               read_open;
  wire               forward_ready;

  assign tail_held = |slot_holds_tail_reg;

  always @* begin : forward_source_select
    integer slot;
    forward_source = {WRITE_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (forward_slot_reg == slot[SLOT_W-1:0]) forward_source = slot_source_reg[slot];
    end
    forward_data = write_data[forward_source];
  end

  // The tail holders and the forward slot are found a cycle ahead from the
  // next slot states, because the search would otherwise gate the read data
  // and the slot update. Both places of the next tail are compared, and the
  // push picks one at the end.
  assign write_tail_following = write_tail_index + 1'b1;
  assign entry_at_tail = (table_entry == write_tail_index);
  assign entry_following_tail = (table_entry == write_tail_following);

  always @* begin : tail_hold_update
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (head_allocate && (free_slot == slot[SLOT_W-1:0])) begin
        slot_holds_tail_next[slot] = head_forward &&
            (write_push ? entry_following_tail : entry_at_tail);
      end else begin
        slot_holds_tail_next[slot] = slot_forward[slot] &&
            !slot_applied[slot] &&
            (write_push ? (slot_source_reg[slot] == write_tail_following) :
                          (slot_source_reg[slot] == write_tail_index));
      end
    end
  end

  always @* begin : forward_search
    integer slot;
    forward_found_next = 1'b0;
    forward_slot_next  = {SLOT_W{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if ((|slot_holds_tail_next) ? slot_holds_tail_next[slot] :
          (slot_state_next[slot*STATE_W+:STATE_W] == SLOT_FORWARD)) begin
        forward_found_next = 1'b1;
        forward_slot_next  = slot[SLOT_W-1:0];
      end
    end
  end

  // read data and forwards share the apply stage and take turns
  assign forward_ready = forward_found_reg && !write_full_reg;
  assign read_open = !write_full_reg && !tail_held && (!forward_ready || read_turn_reg);
  assign read_fire = m_axi_rvalid && read_open;
  assign forward_fire = forward_ready && !read_fire;
  assign apply_fire = read_fire || forward_fire;
  assign apply_error = read_fire && m_axi_rresp[1];

  always @* begin : apply_select
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_applied[slot] = read_fire ? (read_slot == slot[SLOT_W-1:0]) :
          (forward_ready && (forward_slot_reg == slot[SLOT_W-1:0]));
    end
  end

  assign apply_slot = read_fire ? read_slot : forward_slot_reg;
  assign apply_base = read_fire ? m_axi_rdata : forward_data;
  assign apply_counts = slot_count_reg[apply_slot];
  assign apply_negative = slot_negative_reg[apply_slot];
  assign apply_word = slot_word_reg[apply_slot];

  // apply the gathered counts to the word
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : lanes
      bcp_hist_lane #(
          .BIN_W  (BIN_W),
          .COUNT_W(COUNT_W)
      ) saturate (
          .bin       (apply_base[lane_index*BIN_W+:BIN_W]),
          .count     (apply_counts[lane_index*COUNT_W+:COUNT_W]),
          .negative  (apply_negative),
          .delay_mode(delay_mode),
          .result    (apply_data[lane_index*BIN_W+:BIN_W]),
          .lost      (apply_lost[lane_index*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  assign write_push = apply_fire && !apply_error;

  // The lost counts are registered per lane and summed in the next cycle, so
  // saturated follows the apply by two cycles. A read error loses every count.
  reg [   COUNTS_W-1:0] lost_reg;
  reg [   COUNTS_W-1:0] lost_next;
  reg [    TOTAL_W-1:0] lost_total;
  reg [SATURATED_W-1:0] saturated_reg;

  always @* begin
    lost_next = {COUNTS_W{1'b0}};
    if (apply_fire) lost_next = apply_error ? apply_counts : apply_lost;
  end

  always @* begin : lost_sum
    integer lane;
    lost_total = {TOTAL_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lost_total = lost_total + {{LANE_W{1'b0}}, lost_reg[lane*COUNT_W+:COUNT_W]};
    end
  end

  bcp_latch_rf #(
      .DEPTH(WRITES),
      .WIDTH(TABLE_W)
  ) writes (
      .clk    (clk),
      .wr_en  (write_push),
      .wr_addr(write_tail_index),
      .wr_data({apply_word, apply_data}),
      .rd_en  (1'b0),
      .rd_addr({WRITE_W{1'b0}}),
      .rd_data(table_read),
      .rows   (table_rows)
  );

  // AW and W are driven from the table rows, which hold still until B
  assign aw_valid = (write_address_pointer_reg != write_ready_tail_reg);
  assign w_valid  = (write_data_pointer_reg != write_ready_tail_reg);
  assign aw_fire  = aw_valid && m_axi_awready;
  assign w_fire   = w_valid && m_axi_wready;
  assign b_fire   = m_axi_bvalid;

  always @* begin
    write_busy_next = write_busy_reg;
    write_live_next = write_live_reg;
    write_tail_next = write_tail_reg;
    write_address_pointer_next = write_address_pointer_reg;
    write_data_pointer_next = write_data_pointer_reg;
    write_head_next = write_head_reg;

    if (b_fire) begin
      write_busy_next[write_head_index] = 1'b0;
      write_live_next[write_head_index] = 1'b0;
      write_head_next = write_head_reg + 1'b1;
    end
    if (forward_fire) write_live_next[forward_source] = 1'b0;
    if (write_push) begin
      write_busy_next[write_tail_index] = 1'b1;
      write_live_next[write_tail_index] = 1'b1;
      write_tail_next = write_tail_reg + 1'b1;
    end
    if (aw_fire) write_address_pointer_next = write_address_pointer_reg + 1'b1;
    if (w_fire) write_data_pointer_next = write_data_pointer_reg + 1'b1;
  end

  // The W row is decoded a cycle ahead and read from the rows, because the
  // pointer compare and decode in front of the table read port would take
  // most of the output's share of the period. The table is ready next cycle
  // up to this cycle's tail.
  always @* begin : write_data_read
    integer entry;
    write_data_out = {DATA_W{1'b0}};
    for (entry = 0; entry < WRITES; entry = entry + 1) begin
      write_data_select_next[entry] = (write_data_pointer_next != write_tail_reg) &&
          (write_data_pointer_next[WRITE_W-1:0] == entry[WRITE_W-1:0]);
      if (write_data_select_reg[entry]) write_data_out = write_data_out | write_data[entry];
    end
  end

  // the AW row likewise, unqualified as before
  always @* begin : write_address_read
    integer entry;
    write_address_out = {WORD_W{1'b0}};
    for (entry = 0; entry < WRITES; entry = entry + 1) begin
      write_address_select_next[entry] =
          (write_address_pointer_next[WRITE_W-1:0] == entry[WRITE_W-1:0]);
      if (write_address_select_reg[entry])
        write_address_out = write_address_out | write_word[entry];
    end
  end

  // write errors are counted by the arbiter, and SLVERR and DECERR are alike
  (* maybe_unused *)
  wire [2:0] unused_responses;

  assign unused_responses = {m_axi_bresp, m_axi_rresp[0]};

  // the fifo is read through its port and the table through its rows
  (* maybe_unused *)
  wire [FIFO_DEPTH*INCREMENT_W+TABLE_W-1:0] unused_rows;

  assign unused_rows = {fifo_rows, table_read};

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_write_pointer_reg    <= {FIFO_POINTER_W{1'b0}};
      fifo_read_pointer_reg     <= {FIFO_POINTER_W{1'b0}};
      fifo_count_reg            <= {FIFO_COUNT_W{1'b0}};
      fifo_settle_reg           <= 1'b0;
      head_valid_reg            <= 1'b0;
      slot_state_reg            <= {SLOTS{SLOT_FREE}};
      ar_valid_reg              <= 1'b0;
      read_turn_reg             <= 1'b0;
      write_busy_reg            <= {WRITES{1'b0}};
      write_live_reg            <= {WRITES{1'b0}};
      write_tail_reg            <= {WRITE_POINTER_W{1'b0}};
      write_address_pointer_reg <= {WRITE_POINTER_W{1'b0}};
      write_data_pointer_reg    <= {WRITE_POINTER_W{1'b0}};
      write_head_reg            <= {WRITE_POINTER_W{1'b0}};
      write_ready_tail_reg      <= {WRITE_POINTER_W{1'b0}};
      write_full_reg            <= 1'b0;
      write_settle_reg          <= 1'b0;
      slot_holds_tail_reg       <= {SLOTS{1'b0}};
      forward_found_reg         <= 1'b0;
      forward_slot_reg          <= {SLOT_W{1'b0}};
      write_data_select_reg     <= {WRITES{1'b0}};
      write_address_select_reg  <= {{(WRITES - 1) {1'b0}}, 1'b1};
      lost_reg                  <= {COUNTS_W{1'b0}};
      saturated_reg             <= {SATURATED_W{1'b0}};
    end else begin
      fifo_write_pointer_reg <= fifo_write_pointer_next;
      fifo_read_pointer_reg  <= fifo_read_pointer_next;
      fifo_count_reg         <= fifo_count_next;
      fifo_settle_reg        <= fifo_push;
      head_valid_reg         <= head_valid_next;
      slot_state_reg         <= slot_state_next;
      ar_valid_reg           <= ar_valid_next;
      if (m_axi_rvalid && forward_ready && !write_full_reg && !tail_held)
        read_turn_reg <= !read_turn_reg;
      write_busy_reg            <= write_busy_next;
      write_live_reg            <= write_live_next;
      write_tail_reg            <= write_tail_next;
      write_address_pointer_reg <= write_address_pointer_next;
      write_data_pointer_reg    <= write_data_pointer_next;
      write_head_reg            <= write_head_next;
      write_ready_tail_reg      <= write_tail_reg;
      // full flag found a cycle ahead to keep the tail off the apply path
      write_full_reg            <= (write_tail_next[WRITE_W] != write_head_next[WRITE_W]) &&
          (write_tail_next[WRITE_W-1:0] == write_head_next[WRITE_W-1:0]);
      write_settle_reg          <= write_push;
      slot_holds_tail_reg       <= slot_holds_tail_next;
      forward_found_reg         <= forward_found_next;
      forward_slot_reg          <= forward_slot_next;
      write_data_select_reg     <= write_data_select_next;
      write_address_select_reg  <= write_address_select_next;
      lost_reg                  <= lost_next;
      saturated_reg             <= {{(SATURATED_W - TOTAL_W) {1'b0}}, lost_total};
    end
  end

  // payload registers
  always @(posedge clk) begin : slot_payload
    integer slot;
    if (fifo_pop) begin
      {head_word_reg, head_lane_reg, head_negative_reg} <= fifo_data;
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_word_reg[slot]   <= slot_word_next[slot];
      slot_count_reg[slot]  <= slot_count_next[slot];
      slot_source_reg[slot] <= slot_source_next[slot];
    end
    slot_negative_reg <= slot_negative_next;
    settle_word_reg   <= apply_word;
    ar_word_reg       <= ar_word_next;
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_araddr = {ar_word_reg, {OFFSET_W{1'b0}}};
  assign m_axi_rready = read_open;
  assign m_axi_awvalid = aw_valid;
  assign m_axi_awaddr = {write_address_out, {OFFSET_W{1'b0}}};
  assign m_axi_wvalid = w_valid;
  assign m_axi_wdata = write_data_out;
  assign m_axi_bready = 1'b1;
  assign saturated = saturated_reg;
  assign idle = (fifo_count_reg == {FIFO_COUNT_W{1'b0}}) && !head_valid_reg &&
      (slot_busy == {SLOTS{1'b0}}) && (write_busy_reg == {WRITES{1'b0}}) &&
      (lost_reg == {COUNTS_W{1'b0}}) && (saturated_reg == {SATURATED_W{1'b0}});

endmodule
