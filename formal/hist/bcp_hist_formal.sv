`include "bcp_defs.vh"

// Two slots, two write entries and a two-entry fifo. One word and lane are
// chosen freely and their increments are followed from the input to the
// apply that retires them.
module bcp_hist_formal (
    input                   clk,
    input                   s_valid,
    input [`BCP_ADDR_W-1:0] s_address,
    input [            1:0] s_lane,
    input                   s_negative,
    input                   m_axi_arready,
    input                   m_axi_rvalid,
    input [`BCP_DATA_W-1:0] m_axi_rdata,
    input [            1:0] m_axi_rresp,
    input                   m_axi_awready,
    input                   m_axi_wready,
    input                   m_axi_bvalid,
    input [            1:0] m_axi_bresp,
    input [`BCP_ADDR_W-4:0] choose_word,
    input [            1:0] choose_lane,
    input                   choose_mode
);

  localparam SLOTS = 2;
  localparam WRITES = 2;
  localparam FIFO_DEPTH = 2;
  localparam WORD_W = `BCP_ADDR_W - 3;
  localparam DATA_W = `BCP_DATA_W;
  localparam COUNT_W = 4;
  localparam TALLY_W = 8;
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_READ = 2'd1;
  localparam [1:0] SLOT_FORWARD = 2'd2;

  // reset in the first cycle only
  reg rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // the word, lane and mode are chosen in reset and held
  reg [WORD_W-1:0] tracked_word;
  reg [       1:0] tracked_lane;
  reg              delay_mode;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_word <= choose_word;
      tracked_lane <= choose_lane;
      delay_mode   <= choose_mode;
    end
  end

  wire                   s_ready;
  wire                   m_axi_arvalid;
  wire [`BCP_ADDR_W-1:0] m_axi_araddr;
  wire                   m_axi_rready;
  wire                   m_axi_awvalid;
  wire [`BCP_ADDR_W-1:0] m_axi_awaddr;
  wire                   m_axi_wvalid;
  wire [`BCP_DATA_W-1:0] m_axi_wdata;
  wire                   m_axi_bready;
  wire [            7:0] saturated;
  wire                   idle;

  bcp_hist #(
      .SLOTS     (SLOTS),
      .WRITES    (WRITES),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_state    (`BCP_STATE_RUNNING),
      .delay_mode   (delay_mode),
      .s_valid      (s_valid),
      .s_address    (s_address),
      .s_lane       (s_lane),
      .s_negative   (s_negative),
      .s_ready      (s_ready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .saturated    (saturated),
      .idle         (idle)
  );

  // storage of both register files, read without the settling inversion
  wire [WORD_W+2:0] fifo_row  [0:FIFO_DEPTH-1];
  wire [WORD_W-1:0] table_word[    0:WRITES-1];

  assign fifo_row[0]   = dut.increments.g_behavioral.memory_reg[0];
  assign fifo_row[1]   = dut.increments.g_behavioral.memory_reg[1];
  assign table_word[0] = dut.writes.g_behavioral.memory_reg[0][DATA_W+:WORD_W];
  assign table_word[1] = dut.writes.g_behavioral.memory_reg[1][DATA_W+:WORD_W];

  // Four words keep the state space small and the collisions frequent. The
  // payload registers have no reset, so their unused high bits are pinned in
  // the first cycle as well.
  always @* begin
    assume (s_address[`BCP_ADDR_W-1:5] == 0);
    assume (s_address[2:0] == 3'd0);
    if (!rst_n) begin
      assume (fifo_row[0][WORD_W+2:5] == 0);
      assume (fifo_row[1][WORD_W+2:5] == 0);
      assume (table_word[0][WORD_W-1:2] == 0);
      assume (table_word[1][WORD_W-1:2] == 0);
      assume (dut.head_word_reg[WORD_W-1:2] == 0);
      assume (dut.slot_word_reg[0][WORD_W-1:2] == 0);
      assume (dut.slot_word_reg[1][WORD_W-1:2] == 0);
      assume (choose_word[WORD_W-1:2] == 0);
    end
  end

  // AXI slave: data only for reads that were issued, responses only for
  // writes whose address and data were both sent
  reg  [TALLY_W-1:0] reads_open_reg;
  reg  [TALLY_W-1:0] addresses_open_reg;
  reg  [TALLY_W-1:0] data_open_reg;
  wire               read_issue;
  wire               read_return;
  wire               response;

  assign read_issue  = m_axi_arvalid && m_axi_arready;
  assign read_return = m_axi_rvalid && m_axi_rready;
  assign response    = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open_reg     <= 0;
      addresses_open_reg <= 0;
      data_open_reg      <= 0;
    end else begin
      reads_open_reg <= reads_open_reg + read_issue - read_return;
      addresses_open_reg <= addresses_open_reg + (m_axi_awvalid && m_axi_awready) - response;
      data_open_reg <= data_open_reg + (m_axi_wvalid && m_axi_wready) - response;
    end
  end

  // The register files have no reset, so nothing is written in the reset
  // cycle. A row would otherwise still be settling in the first cycle.
  always @* begin
    if (!rst_n) begin
      assume (!s_valid);
      assume (!dut.write_push);
      assume (!m_axi_rvalid);
      assume (!m_axi_bvalid);
    end
    assume (!m_axi_rvalid || reads_open_reg != 0);
    assume (!m_axi_bvalid || (addresses_open_reg != 0 && data_open_reg != 0));
  end

  // the tracked word and lane
  wire       tracked_in;
  wire       tracked_apply;
  wire [3:0] tracked_apply_count;

  assign tracked_in = s_valid && s_ready && (s_address[`BCP_ADDR_W-1:3] == tracked_word) &&
      (s_lane == tracked_lane);
  assign tracked_apply = dut.apply_fire && (dut.apply_word == tracked_word);
  assign tracked_apply_count = dut.apply_counts[tracked_lane*COUNT_W+:COUNT_W];

  // accepted and not yet retired
  reg [TALLY_W-1:0] outstanding_reg;

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= 0;
    else
      outstanding_reg <= outstanding_reg + tracked_in - (tracked_apply ? tracked_apply_count : 4'd0);
  end

  // tracked increments still held in the fifo, the head and the slots
  wire [ WORD_W+2:0] fifo_first;
  wire [ WORD_W+2:0] fifo_second;
  wire               fifo_first_tracked;
  wire               fifo_second_tracked;
  wire               head_tracked;
  wire [        1:0] slot_gathering;
  wire [TALLY_W-1:0] slot_first_held;
  wire [TALLY_W-1:0] slot_second_held;
  wire [TALLY_W-1:0] held;

  assign fifo_first = fifo_row[dut.fifo_read_pointer_reg];
  assign fifo_second = fifo_row[!dut.fifo_read_pointer_reg];
  assign fifo_first_tracked = (dut.fifo_count_reg != 0) &&
      (fifo_first[WORD_W+2:3] == tracked_word) && (fifo_first[2:1] == tracked_lane);
  assign fifo_second_tracked = (dut.fifo_count_reg == 2) &&
      (fifo_second[WORD_W+2:3] == tracked_word) && (fifo_second[2:1] == tracked_lane);
  assign head_tracked = dut.head_valid_reg && (dut.head_word_reg == tracked_word) &&
      (dut.head_lane_reg == tracked_lane);
  assign slot_gathering[0] = (dut.slot_state_reg[1:0] == SLOT_READ) ||
      (dut.slot_state_reg[1:0] == SLOT_FORWARD);
  assign slot_gathering[1] = (dut.slot_state_reg[3:2] == SLOT_READ) ||
      (dut.slot_state_reg[3:2] == SLOT_FORWARD);
  assign slot_first_held = (slot_gathering[0] && dut.slot_word_reg[0] == tracked_word) ?
      dut.slot_count_reg[0][tracked_lane*COUNT_W+:COUNT_W] : 0;
  assign slot_second_held = (slot_gathering[1] && dut.slot_word_reg[1] == tracked_word) ?
      dut.slot_count_reg[1][tracked_lane*COUNT_W+:COUNT_W] : 0;
  assign held = fifo_first_tracked + fifo_second_tracked + head_tracked + slot_first_held +
      slot_second_held;

  // write table levels from the head
  wire       head_index;
  wire [1:0] table_level;
  wire [1:0] address_level;
  wire [1:0] data_level;
  wire [1:0] ready_level;

  assign head_index = dut.write_head_reg[0];
  assign table_level = dut.write_tail_reg - dut.write_head_reg;
  assign address_level = dut.write_address_pointer_reg - dut.write_head_reg;
  assign data_level = dut.write_data_pointer_reg - dut.write_head_reg;
  assign ready_level = dut.write_ready_tail_reg - dut.write_head_reg;

  // read queue
  wire [1:0] read_slots;
  wire       order_first;
  wire       order_second;

  assign read_slots   = (dut.slot_state_reg[1:0] == SLOT_READ) + (dut.slot_state_reg[3:2] == SLOT_READ);
  assign order_first = dut.order_slot_reg[dut.order_read_pointer_reg];
  assign order_second = dut.order_slot_reg[!dut.order_read_pointer_reg];

  always @(posedge clk) begin
    if (rst_n) begin
      // exactly once: accepted = retired + held
      assert (outstanding_reg == held);

      // one slot a word
      assert (!(dut.slot_busy == 2'b11 && dut.slot_word_reg[0] == dut.slot_word_reg[1]));

      // fifo and its register file agree
      assert (dut.fifo_count_reg <= 2);
      assert (dut.fifo_write_pointer_reg ==
              (dut.fifo_read_pointer_reg ^ (dut.fifo_count_reg == 2'd1)));
      assert (dut.increments.g_behavioral.write_pending_reg == dut.fifo_settle_reg);
      assert (!dut.fifo_settle_reg || (dut.fifo_count_reg != 0 &&
              dut.increments.g_behavioral.write_row_reg == !dut.fifo_write_pointer_reg));

      // every read slot is queued once and has its read issued or pending
      assert (dut.order_count_reg == read_slots);
      assert (dut.order_write_pointer_reg ==
              (dut.order_read_pointer_reg ^ (dut.order_count_reg == 2'd1)));
      assert (dut.order_count_reg == 0 || (order_first ? dut.slot_state_reg[3:2] : dut.slot_state_reg[1:0]) == SLOT_READ);
      assert (dut.order_count_reg != 2 || order_first != order_second);
      assert (reads_open_reg <= 2);
      assert (dut.order_count_reg == reads_open_reg + dut.ar_valid_reg);

      // table pointers, busy rows and the bus
      assert (table_level <= 2);
      assert (dut.write_busy_reg[head_index] == (table_level != 0));
      assert (dut.write_busy_reg[!head_index] == (table_level == 2));
      assert (address_level <= ready_level && data_level <= ready_level);
      assert (addresses_open_reg == address_level && data_open_reg == data_level);
      assert (dut.writes.g_behavioral.write_pending_reg == dut.write_settle_reg);
      assert (!dut.write_settle_reg || (table_level != 0 &&
              dut.writes.g_behavioral.write_row_reg == !dut.write_tail_reg[0]));

      // the word of the row written last is kept while the row settles
      assert (!dut.write_settle_reg || dut.settle_word_reg == table_word[!dut.write_tail_reg[0]]);

      // an older write of a word is followed by the live one
      assert (!(dut.write_busy_reg[0] && !dut.write_live_reg[0]) ||
              (head_index == 1'b0 && dut.write_live_reg[1] && table_word[1] == table_word[0]));
      assert (!(dut.write_busy_reg[1] && !dut.write_live_reg[1]) ||
              (head_index == 1'b1 && dut.write_live_reg[0] && table_word[0] == table_word[1]));

      // a forward slot takes the live write of its word, or one whose B has returned
      assert (!(dut.slot_state_reg[1:0] == SLOT_FORWARD) ||
              ((dut.write_live_reg[dut.slot_source_reg[0]] ||
                !dut.write_busy_reg[dut.slot_source_reg[0]]) &&
               !(dut.write_live_reg[!dut.slot_source_reg[0]] &&
                 table_word[!dut.slot_source_reg[0]] == dut.slot_word_reg[0])));
      assert (!(dut.slot_state_reg[3:2] == SLOT_FORWARD) ||
              ((dut.write_live_reg[dut.slot_source_reg[1]] ||
                !dut.write_busy_reg[dut.slot_source_reg[1]]) &&
               !(dut.write_live_reg[!dut.slot_source_reg[1]] &&
                 table_word[!dut.slot_source_reg[1]] == dut.slot_word_reg[1])));

      // a read slot has no write of its word in the table
      assert (!(dut.slot_state_reg[1:0] == SLOT_READ && |(dut.write_busy_reg &
                {table_word[1] == dut.slot_word_reg[0], table_word[0] == dut.slot_word_reg[0]})));
      assert (!(dut.slot_state_reg[3:2] == SLOT_READ && |(dut.write_busy_reg &
                {table_word[1] == dut.slot_word_reg[1], table_word[0] == dut.slot_word_reg[1]})));

      // forwarding
      assert (!(dut.write_live_reg == 2'b11 && table_word[0] == table_word[1]));
      assert ((dut.write_live_reg & ~dut.write_busy_reg) == 2'b00);
      assert (!(dut.read_fire && dut.write_busy_reg[0] && table_word[0] == dut.apply_word));
      assert (!(dut.read_fire && dut.write_busy_reg[1] && table_word[1] == dut.apply_word));
      assert (!(dut.slot_state_reg[1:0] == SLOT_FORWARD &&
                table_word[dut.slot_source_reg[0]] != dut.slot_word_reg[0]));
      assert (!(dut.slot_state_reg[3:2] == SLOT_FORWARD &&
                table_word[dut.slot_source_reg[1]] != dut.slot_word_reg[1]));
    end
  end

  // forwarding reachable: at a B response, and held for the tail; a slot
  // read again in its apply cycle with the read queue full
  always @(posedge clk) begin
    if (rst_n) begin
      cover (dut.forward_fire && m_axi_bvalid && dut.forward_source == head_index);
      cover (dut.head_forward && m_axi_bvalid && dut.table_entry == head_index);
      cover (dut.forward_fire && dut.tail_held && tracked_apply && outstanding_reg == 2);
      cover (dut.head_read && dut.read_fire && dut.free_slot == dut.apply_slot &&
             dut.order_count_reg == 2);
    end
  end

endmodule
