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
  localparam COUNT_W = 4;
  localparam TALLY_W = 8;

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

  // Four words keep the state space small and the collisions frequent. The
  // payload registers have no reset, so their unused high bits are pinned in
  // the first cycle as well.
  always @* begin
    assume (s_address[`BCP_ADDR_W-1:5] == 0);
    assume (s_address[2:0] == 3'd0);
    if (!rst_n) begin
      assume (dut.increments.storage_reg[0][`BCP_ADDR_W-1:5] == 0);
      assume (dut.increments.storage_reg[1][`BCP_ADDR_W-1:5] == 0);
      assume (dut.head_word_reg[WORD_W-1:2] == 0);
      assume (dut.slot_word_reg[0][WORD_W-1:2] == 0);
      assume (dut.slot_word_reg[1][WORD_W-1:2] == 0);
      assume (dut.write_word_reg[0][WORD_W-1:2] == 0);
      assume (dut.write_word_reg[1][WORD_W-1:2] == 0);
      assume (choose_word[WORD_W-1:2] == 0);
    end
  end

  // AXI slave: data only for reads that were issued, responses only for
  // writes whose address and data were both sent
  reg [TALLY_W-1:0] reads_issued_reg;
  reg [TALLY_W-1:0] reads_returned_reg;
  reg [TALLY_W-1:0] addresses_sent_reg;
  reg [TALLY_W-1:0] data_sent_reg;
  reg [TALLY_W-1:0] responses_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_issued_reg   <= 0;
      reads_returned_reg <= 0;
      addresses_sent_reg <= 0;
      data_sent_reg      <= 0;
      responses_reg      <= 0;
    end else begin
      reads_issued_reg   <= reads_issued_reg + (m_axi_arvalid && m_axi_arready);
      reads_returned_reg <= reads_returned_reg + (m_axi_rvalid && m_axi_rready);
      addresses_sent_reg <= addresses_sent_reg + (m_axi_awvalid && m_axi_awready);
      data_sent_reg      <= data_sent_reg + (m_axi_wvalid && m_axi_wready);
      responses_reg      <= responses_reg + (m_axi_bvalid && m_axi_bready);
    end
  end

  always @* begin
    if (!rst_n) begin
      assume (!m_axi_rvalid);
      assume (!m_axi_bvalid);
    end
    assume (!m_axi_rvalid || reads_issued_reg != reads_returned_reg);
    assume (!m_axi_bvalid || (responses_reg != addresses_sent_reg && responses_reg != data_sent_reg));
  end

  // the tracked word and lane
  wire       tracked_in;
  wire       tracked_apply;
  wire [3:0] tracked_apply_count;

  assign tracked_in = s_valid && s_ready && (s_address[`BCP_ADDR_W-1:3] == tracked_word) &&
      (s_lane == tracked_lane);
  assign tracked_apply = dut.apply_fire && (dut.apply_word == tracked_word);
  assign tracked_apply_count = dut.apply_counts[tracked_lane*COUNT_W+:COUNT_W];

  reg [TALLY_W-1:0] accepted_reg;
  reg [TALLY_W-1:0] retired_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= 0;
      retired_reg  <= 0;
    end else begin
      accepted_reg <= accepted_reg + tracked_in;
      retired_reg  <= retired_reg + (tracked_apply ? tracked_apply_count : 4'd0);
    end
  end

  // tracked increments still held in the fifo, the head and the slots
  wire [ WORD_W+2:0] fifo_first;
  wire [ WORD_W+2:0] fifo_second;
  wire               fifo_first_tracked;
  wire               fifo_second_tracked;
  wire               head_tracked;
  wire [TALLY_W-1:0] slot_first_held;
  wire [TALLY_W-1:0] slot_second_held;
  wire [TALLY_W-1:0] held;

  assign fifo_first = dut.increments.storage_reg[dut.increments.read_pointer_reg];
  assign fifo_second = dut.increments.storage_reg[!dut.increments.read_pointer_reg];
  assign fifo_first_tracked = (dut.increments.count_reg != 0) &&
      (fifo_first[WORD_W+2:3] == tracked_word) && (fifo_first[2:1] == tracked_lane);
  assign fifo_second_tracked = (dut.increments.count_reg == 2) &&
      (fifo_second[WORD_W+2:3] == tracked_word) && (fifo_second[2:1] == tracked_lane);
  assign head_tracked = dut.head_valid_reg && (dut.head_word_reg == tracked_word) &&
      (dut.head_lane_reg == tracked_lane);
  assign slot_first_held = (dut.slot_busy_reg[0] && dut.slot_word_reg[0] == tracked_word) ?
      dut.slot_count_reg[0][tracked_lane*COUNT_W+:COUNT_W] : 0;
  assign slot_second_held = (dut.slot_busy_reg[1] && dut.slot_word_reg[1] == tracked_word) ?
      dut.slot_count_reg[1][tracked_lane*COUNT_W+:COUNT_W] : 0;
  assign held = fifo_first_tracked + fifo_second_tracked + head_tracked + slot_first_held +
      slot_second_held;

  always @(posedge clk) begin
    if (rst_n) begin
      // exactly once: accepted = retired + held, never twice in two slots
      assert (accepted_reg == retired_reg + held);
      assert (!(dut.slot_busy_reg == 2'b11 && dut.slot_word_reg[0] == dut.slot_word_reg[1]));
      assert (!(dut.write_busy_reg == 2'b11 && dut.write_word_reg[0] == dut.write_word_reg[1]));
      assert (!(dut.apply_fire && dut.write_busy_reg[0] && dut.write_word_reg[0] == dut.apply_word));
      assert (!(dut.apply_fire && dut.write_busy_reg[1] && dut.write_word_reg[1] == dut.apply_word));
    end
  end

endmodule
