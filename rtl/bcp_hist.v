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
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam SLOT_W = $clog2(SLOTS);
  localparam ORDER_COUNT_W = $clog2(SLOTS + 1);
  localparam WRITE_W = $clog2(WRITES);
  localparam WRITE_POINTER_W = WRITE_W + 1;

  // a lane count at its maximum takes no more increments
  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  integer entry;

  wire idle_state;

  assign idle_state = (run_state == `BCP_STATE_IDLE);

  // increment fifo, cleared between runs
  wire                    fifo_valid;
  wire                    fifo_pop;
  wire [ INCREMENT_W-1:0] fifo_data;
  wire [FIFO_COUNT_W-1:0] fifo_count;

  bcp_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(INCREMENT_W)
  ) increments (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (idle_state),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data ({s_address[ADDR_W-1:OFFSET_W], s_lane, s_negative}),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .count  (fifo_count)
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
  reg  [   SLOTS-1:0] slot_busy_reg;
  reg  [   SLOTS-1:0] slot_busy_next;
  reg  [  WORD_W-1:0] slot_word_reg      [0:SLOTS-1];
  reg  [  WORD_W-1:0] slot_word_next     [0:SLOTS-1];
  reg  [   SLOTS-1:0] slot_negative_reg;
  reg  [   SLOTS-1:0] slot_negative_next;
  reg  [COUNTS_W-1:0] slot_count_reg     [0:SLOTS-1];
  reg  [COUNTS_W-1:0] slot_count_next    [0:SLOTS-1];

  // read address
  reg                 ar_valid_reg;
  reg                 ar_valid_next;
  reg  [  WORD_W-1:0] ar_word_reg;
  reg  [  WORD_W-1:0] ar_word_next;
  wire                ar_open;

  assign ar_open = !ar_valid_reg || m_axi_arready;

  // apply
  wire                apply_fire;
  wire                apply_error;
  wire [  SLOT_W-1:0] apply_slot;
  wire [COUNTS_W-1:0] apply_counts;
  wire                apply_negative;
  wire [  WORD_W-1:0] apply_word;
  wire [  DATA_W-1:0] apply_data;
  wire [COUNTS_W-1:0] apply_lost;
  reg  [ TOTAL_W-1:0] apply_total;
  reg  [ TOTAL_W-1:0] apply_lost_total;
  wire                write_push;
  wire                write_full;
  wire                write_match;

  // tracker lookup
  reg  [   SLOTS-1:0] slot_match;
  reg  [   SLOTS-1:0] slot_full;
  reg  [   SLOTS-1:0] slot_open;
  reg                 free_found;
  reg  [  SLOT_W-1:0] free_slot;
  wire                head_merge;
  wire                head_allocate;

  always @* begin : slot_match_search
    integer slot;
    integer lane;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_match[slot] = slot_busy_reg[slot] && (slot_word_reg[slot] == head_word_reg);

      slot_full[slot]  = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if ((head_lane_reg == lane[LANE_W-1:0]) &&
            (slot_count_reg[slot][lane*COUNT_W+:COUNT_W] == COUNT_FULL))
          slot_full[slot] = 1'b1;
      end

      // The slot whose read data is applied in this cycle takes no merge, so
      // the head waits and finds the word in the write table next cycle.
      slot_open[slot] = (slot_negative_reg[slot] == head_negative_reg) && !slot_full[slot] &&
          !(apply_fire && (apply_slot == slot[SLOT_W-1:0]));
    end
  end

  always @* begin : free_search
    integer slot;
    free_found = 1'b0;
    free_slot  = {SLOT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!free_found && !slot_busy_reg[slot]) begin
        free_found = 1'b1;
        free_slot  = slot[SLOT_W-1:0];
      end
    end
  end

  assign head_merge = head_valid_reg && |(slot_match & slot_open);
  assign head_allocate = head_valid_reg && !(|slot_match) && !write_match && free_found && ar_open;
  assign head_take = head_merge || head_allocate;

  // slot updates
  always @* begin : slot_update
    integer slot;
    integer lane;
    lane = 0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_busy_next[slot] = slot_busy_reg[slot];
      slot_word_next[slot] = slot_word_reg[slot];
      slot_negative_next[slot] = slot_negative_reg[slot];
      slot_count_next[slot] = slot_count_reg[slot];

      if (apply_fire && (apply_slot == slot[SLOT_W-1:0])) slot_busy_next[slot] = 1'b0;

      if (head_allocate && (free_slot == slot[SLOT_W-1:0])) begin
        slot_busy_next[slot] = 1'b1;
        slot_word_next[slot] = head_word_reg;
        slot_negative_next[slot] = head_negative_reg;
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
    if (head_allocate) begin
      ar_valid_next = 1'b1;
      ar_word_next  = head_word_reg;
    end
  end

  // slot numbers in read issue order, matched to the returning data
  wire                     order_ready;
  wire                     order_valid;
  wire [ORDER_COUNT_W-1:0] order_count;

  bcp_fifo #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) order (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(head_allocate),
      .s_ready(order_ready),
      .s_data (free_slot),
      .m_valid(order_valid),
      .m_ready(apply_fire),
      .m_data (apply_slot),
      .count  (order_count)
  );

  // Every busy slot has a place in the queue and data only returns for a
  // busy slot. The count and flags are left for the checker.
  (* maybe_unused *)
  wire [ORDER_COUNT_W+FIFO_COUNT_W+1:0] unused_counts;

  assign unused_counts = {order_ready, order_valid, order_count, fifo_count};

  // apply the gathered counts to the returning word
  assign apply_fire = m_axi_rvalid && !write_full;
  assign apply_error = m_axi_rresp[1];
  assign apply_counts = slot_count_reg[apply_slot];
  assign apply_negative = slot_negative_reg[apply_slot];
  assign apply_word = slot_word_reg[apply_slot];

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : lanes
      bcp_hist_lane #(
          .BIN_W  (BIN_W),
          .COUNT_W(COUNT_W)
      ) saturate (
          .bin       (m_axi_rdata[lane_index*BIN_W+:BIN_W]),
          .count     (apply_counts[lane_index*COUNT_W+:COUNT_W]),
          .negative  (apply_negative),
          .delay_mode(delay_mode),
          .result    (apply_data[lane_index*BIN_W+:BIN_W]),
          .lost      (apply_lost[lane_index*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  always @* begin : apply_sum
    integer lane;
    apply_total = {TOTAL_W{1'b0}};
    apply_lost_total = {TOTAL_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      apply_total = apply_total + {{LANE_W{1'b0}}, apply_counts[lane*COUNT_W+:COUNT_W]};
      apply_lost_total = apply_lost_total + {{LANE_W{1'b0}}, apply_lost[lane*COUNT_W+:COUNT_W]};
    end
  end

  assign write_push = apply_fire && !apply_error;

  reg [SATURATED_W-1:0] saturated_reg;
  reg [SATURATED_W-1:0] saturated_next;

  always @* begin
    saturated_next = {SATURATED_W{1'b0}};
    if (apply_fire) begin
      if (apply_error) saturated_next = {{(SATURATED_W - TOTAL_W) {1'b0}}, apply_total};
      else saturated_next = {{(SATURATED_W - TOTAL_W) {1'b0}}, apply_lost_total};
    end
  end

  // Write table. Entries are taken at the tail when a word is applied, leave
  // through the AW and W pointers, and are freed at the head by B responses,
  // which return in order.
  reg  [         WRITES-1:0] write_busy_reg;
  reg  [         WRITES-1:0] write_busy_next;
  reg  [         WORD_W-1:0] write_word_reg             [0:WRITES-1];
  reg  [         DATA_W-1:0] write_data_reg             [0:WRITES-1];
  reg  [WRITE_POINTER_W-1:0] write_tail_reg;
  reg  [WRITE_POINTER_W-1:0] write_tail_next;
  reg  [WRITE_POINTER_W-1:0] write_address_pointer_reg;
  reg  [WRITE_POINTER_W-1:0] write_address_pointer_next;
  reg  [WRITE_POINTER_W-1:0] write_data_pointer_reg;
  reg  [WRITE_POINTER_W-1:0] write_data_pointer_next;
  reg  [WRITE_POINTER_W-1:0] write_head_reg;
  reg  [WRITE_POINTER_W-1:0] write_head_next;
  reg  [         WRITES-1:0] write_hit;
  wire [        WRITE_W-1:0] write_tail_index;
  wire [        WRITE_W-1:0] write_head_index;
  wire                       aw_load;
  wire                       w_load;
  wire                       b_fire;

  assign write_tail_index = write_tail_reg[WRITE_W-1:0];
  assign write_head_index = write_head_reg[WRITE_W-1:0];
  assign write_full = (write_tail_reg[WRITE_W] != write_head_reg[WRITE_W]) &&
      (write_tail_index == write_head_index);

  always @* begin
    for (entry = 0; entry < WRITES; entry = entry + 1) begin
      write_hit[entry] = write_busy_reg[entry] && (write_word_reg[entry] == head_word_reg);
    end
  end

  assign write_match = |write_hit;

  reg              aw_valid_reg;
  reg              aw_valid_next;
  reg [WORD_W-1:0] aw_word_reg;
  reg [WORD_W-1:0] aw_word_next;
  reg              w_valid_reg;
  reg              w_valid_next;
  reg [DATA_W-1:0] w_data_reg;
  reg [DATA_W-1:0] w_data_next;

  assign aw_load = (write_address_pointer_reg != write_tail_reg) && (!aw_valid_reg || m_axi_awready);
  assign w_load = (write_data_pointer_reg != write_tail_reg) && (!w_valid_reg || m_axi_wready);
  assign b_fire = m_axi_bvalid;

  always @* begin
    write_busy_next = write_busy_reg;
    write_tail_next = write_tail_reg;
    write_address_pointer_next = write_address_pointer_reg;
    write_data_pointer_next = write_data_pointer_reg;
    write_head_next = write_head_reg;

    if (b_fire) begin
      write_busy_next[write_head_index] = 1'b0;
      write_head_next = write_head_reg + 1'b1;
    end
    if (write_push) begin
      write_busy_next[write_tail_index] = 1'b1;
      write_tail_next = write_tail_reg + 1'b1;
    end
    if (aw_load) write_address_pointer_next = write_address_pointer_reg + 1'b1;
    if (w_load) write_data_pointer_next = write_data_pointer_reg + 1'b1;
  end

  always @* begin
    aw_valid_next = aw_valid_reg;
    aw_word_next  = aw_word_reg;
    w_valid_next  = w_valid_reg;
    w_data_next   = w_data_reg;

    if (m_axi_awready) aw_valid_next = 1'b0;
    if (aw_load) begin
      aw_valid_next = 1'b1;
      aw_word_next  = write_word_reg[write_address_pointer_reg[WRITE_W-1:0]];
    end

    if (m_axi_wready) w_valid_next = 1'b0;
    if (w_load) begin
      w_valid_next = 1'b1;
      w_data_next  = write_data_reg[write_data_pointer_reg[WRITE_W-1:0]];
    end
  end

  // write errors are counted by the arbiter, and SLVERR and DECERR are alike
  (* maybe_unused *)
  wire [2:0] unused_responses;

  assign unused_responses = {m_axi_bresp, m_axi_rresp[0]};

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg            <= 1'b0;
      slot_busy_reg             <= {SLOTS{1'b0}};
      ar_valid_reg              <= 1'b0;
      write_busy_reg            <= {WRITES{1'b0}};
      write_tail_reg            <= {WRITE_POINTER_W{1'b0}};
      write_address_pointer_reg <= {WRITE_POINTER_W{1'b0}};
      write_data_pointer_reg    <= {WRITE_POINTER_W{1'b0}};
      write_head_reg            <= {WRITE_POINTER_W{1'b0}};
      aw_valid_reg              <= 1'b0;
      w_valid_reg               <= 1'b0;
      saturated_reg             <= {SATURATED_W{1'b0}};
    end else begin
      head_valid_reg            <= head_valid_next;
      slot_busy_reg             <= slot_busy_next;
      ar_valid_reg              <= ar_valid_next;
      write_busy_reg            <= write_busy_next;
      write_tail_reg            <= write_tail_next;
      write_address_pointer_reg <= write_address_pointer_next;
      write_data_pointer_reg    <= write_data_pointer_next;
      write_head_reg            <= write_head_next;
      aw_valid_reg              <= aw_valid_next;
      w_valid_reg               <= w_valid_next;
      saturated_reg             <= saturated_next;
    end
  end

  // payload registers
  always @(posedge clk) begin : slot_payload
    integer slot;
    if (fifo_pop) begin
      {head_word_reg, head_lane_reg, head_negative_reg} <= fifo_data;
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_word_reg[slot]  <= slot_word_next[slot];
      slot_count_reg[slot] <= slot_count_next[slot];
    end
    slot_negative_reg <= slot_negative_next;
    ar_word_reg       <= ar_word_next;
    if (write_push) begin
      write_word_reg[write_tail_index] <= apply_word;
      write_data_reg[write_tail_index] <= apply_data;
    end
    aw_word_reg <= aw_word_next;
    w_data_reg  <= w_data_next;
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_araddr = {ar_word_reg, {OFFSET_W{1'b0}}};
  assign m_axi_rready = !write_full;
  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awaddr = {aw_word_reg, {OFFSET_W{1'b0}}};
  assign m_axi_wvalid = w_valid_reg;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_bready = 1'b1;
  assign saturated = saturated_reg;
  assign idle = !fifo_valid && !head_valid_reg && (slot_busy_reg == {SLOTS{1'b0}}) &&
      (write_busy_reg == {WRITES{1'b0}}) && (saturated_reg == {SATURATED_W{1'b0}});

endmodule
