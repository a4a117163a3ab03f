`include "bcp_defs.vh"

module bcp_hist_checker #(
    parameter int SLOTS      = 8,
    parameter int WRITES     = 8,
    parameter int FIFO_DEPTH = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [    `BCP_RUN_STATE_W-1:0] run_state,
    input logic                            s_valid,
    input logic                            s_ready,
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic [         `BCP_ADDR_W-1:0] m_axi_araddr,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic [         `BCP_ADDR_W-1:0] m_axi_awaddr,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic [         `BCP_DATA_W-1:0] m_axi_wdata,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic [                     7:0] saturated,
    input logic                            idle,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    input logic                            head_valid,
    input logic [               SLOTS-1:0] slot_busy,
    input logic [             2*SLOTS-1:0] slot_state_bits,
    input logic [         `BCP_ADDR_W-4:0] slot_word            [ SLOTS],
    input logic [                    15:0] slot_count           [ SLOTS],
    input logic [      $clog2(WRITES)-1:0] slot_source          [ SLOTS],
    input logic [     $clog2(SLOTS+1)-1:0] order_count,
    input logic [              WRITES-1:0] write_busy,
    input logic [              WRITES-1:0] write_live,
    input logic [              WRITES-1:0] write_settling,
    input logic [         `BCP_ADDR_W-4:0] write_word           [WRITES],
    input logic [        $clog2(WRITES):0] write_tail,
    input logic [        $clog2(WRITES):0] write_head,
    input logic                            write_push,
    input logic                            apply_fire,
    input logic                            apply_error,
    input logic [                    15:0] apply_counts,
    input logic                            forward_fire,
    input logic [       $clog2(SLOTS)-1:0] forward_slot,
    input logic                            read_fire,
    input logic [         `BCP_ADDR_W-4:0] apply_word,
    input logic                            fifo_push,
    input logic                            fifo_settle,
    input logic [  $clog2(FIFO_DEPTH)-1:0] fifo_write_pointer,
    input logic [  $clog2(FIFO_DEPTH)-1:0] fifo_read_pointer,
    input logic [       $clog2(SLOTS)-1:0] order_storage        [ SLOTS],
    input logic [       $clog2(SLOTS)-1:0] order_read_pointer,
    input logic                            ar_valid,
    input logic [       $clog2(SLOTS)-1:0] order_write_pointer,
    input logic [        $clog2(WRITES):0] write_address_pointer,
    input logic [        $clog2(WRITES):0] write_data_pointer,
    input logic                            write_settle,
    input logic [         `BCP_ADDR_W-4:0] settle_word,
    input logic [        $clog2(WRITES):0] write_ready_tail,
    input logic [               SLOTS-1:0] slot_holds_tail,
    input logic                            write_full,
    input logic                            forward_found,
    input logic [              WRITES-1:0] write_data_select,
    input logic [              WRITES-1:0] write_address_select
);

  localparam int LANES = 4;
  localparam int COUNT_W = 4;
  localparam int TOTAL_W = 32;
  localparam logic [1:0] SLOT_READ = 2'd1;
  localparam logic [1:0] SLOT_FORWARD = 2'd2;
  localparam int WRITE_W = $clog2(WRITES);

  logic [1:0] slot_state[SLOTS];
  logic [SLOTS-1:0] tail_holders;
  logic expected_forward_found;
  logic [$clog2(SLOTS)-1:0] expected_forward_slot;

  always_comb
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = slot_state_bits[2*slot+:2];

  always_comb
    for (int slot = 0; slot < SLOTS; slot++)
    tail_holders[slot] = slot_state[slot] == SLOT_FORWARD &&
        slot_source[slot] == write_tail[$clog2(WRITES)-1:0];

  logic                    idle_state;
  logic                    duplicate_slot;
  logic                    duplicate_live;
  logic                    read_in_table;
  logic                    live_outside_table;
  logic                    source_overwritten;
  logic                    source_mismatch;
  int                      read_slots;
  logic [$clog2(WRITES):0] write_level;
  logic [$clog2(WRITES):0] address_level;
  logic [$clog2(WRITES):0] data_level;
  logic [$clog2(WRITES):0] ready_level;
  logic [     TOTAL_W-1:0] slot_held;
  logic [     TOTAL_W-1:0] held;
  int                      busy_slots;
  int                      busy_writes;
  logic [     TOTAL_W-1:0] accepted_reg;
  logic [     TOTAL_W-1:0] retired_reg;
  logic [     TOTAL_W-1:0] address_sent_reg;
  logic [     TOTAL_W-1:0] data_sent_reg;
  logic [     TOTAL_W-1:0] responses_reg;
  logic [     TOTAL_W-1:0] reads_issued_reg;
  logic [     TOTAL_W-1:0] reads_returned_reg;
  logic                    queue_not_reading;
  logic                    queue_duplicate;
  logic                    read_apply_pending;
  logic                    busy_outside_pointers;
  logic                    superseded_alone;
  logic                    forward_source_stale;
  logic                    read_slot_pending;
  logic [             5:0] apply_total;
  logic                    early_apply_reg;
  logic                    early_error_reg;
  logic [             5:0] early_total_reg;
  logic                    last_apply_reg;
  logic                    last_error_reg;
  logic [             5:0] last_total_reg;

  assign idle_state = (run_state == `BCP_STATE_IDLE);
  assign write_level = write_tail - write_head;
  assign address_level = write_address_pointer - write_head;
  assign data_level = write_data_pointer - write_head;
  assign ready_level = write_level - ($clog2(WRITES) + 1)'(write_settle);

  // structure
  always_comb begin
    duplicate_slot = 1'b0;
    duplicate_live = 1'b0;
    read_in_table = 1'b0;
    live_outside_table = 1'b0;
    source_overwritten = 1'b0;
    source_mismatch = 1'b0;
    slot_held = '0;
    busy_slots = 0;
    read_slots = 0;
    busy_writes = 0;
    for (int first = 0; first < SLOTS; first++) begin
      if (slot_busy[first]) busy_slots = busy_slots + 1;
      if (slot_state[first] == SLOT_READ) read_slots = read_slots + 1;
      if (slot_state[first] == SLOT_READ || slot_state[first] == SLOT_FORWARD) begin
        for (int lane = 0; lane < LANES; lane++)
        slot_held = slot_held + TOTAL_W'(slot_count[first][lane*COUNT_W+:COUNT_W]);
      end
      if (slot_state[first] == SLOT_FORWARD) begin
        if (write_word[slot_source[first]] != slot_word[first]) source_mismatch = 1'b1;
        if (write_push && slot_source[first] == write_tail[$clog2(
                WRITES
            )-1:0] && !(forward_fire && forward_slot == $clog2(
                SLOTS
            )'(first)))
          source_overwritten = 1'b1;
      end
      for (int second = first + 1; second < SLOTS; second++) begin
        if (slot_busy[first] && slot_busy[second] && slot_word[first] == slot_word[second])
          duplicate_slot = 1'b1;
      end
    end
    for (int entry = 0; entry < WRITES; entry++) begin
      if (write_busy[entry]) begin
        busy_writes = busy_writes + 1;
        if (!write_settling[entry] && write_word[entry] == m_axi_araddr[`BCP_ADDR_W-1:3])
          read_in_table = 1'b1;
      end
      if (write_live[entry] && !write_busy[entry]) live_outside_table = 1'b1;
      for (int second = entry + 1; second < WRITES; second++) begin
        if (write_live[entry] && write_live[second] && !write_settling[entry] &&
            !write_settling[second] && write_word[entry] == write_word[second])
          duplicate_live = 1'b1;
      end
    end
    held = TOTAL_W'(fifo_count) + TOTAL_W'(head_valid) + slot_held;

    // queued read slots, oldest first
    queue_not_reading = 1'b0;
    queue_duplicate = 1'b0;
    for (int first = 0; first < SLOTS; first++) begin
      if (first < int'(order_count)) begin
        if (slot_state[order_storage[$clog2(SLOTS)'(int'(order_read_pointer)+first)]] != SLOT_READ)
          queue_not_reading = 1'b1;
        for (int second = first + 1; second < SLOTS; second++) begin
          if (second < int'(order_count) && order_storage[$clog2(
                  SLOTS
              )'(int'(order_read_pointer)+first)] == order_storage[$clog2(
                  SLOTS
              )'(int'(order_read_pointer)+second)])
            queue_duplicate = 1'b1;
        end
      end
    end

    // age order of the table from its head, and the words of its rows
    busy_outside_pointers = 1'b0;
    superseded_alone = 1'b0;
    for (int entry = 0; entry < WRITES; entry++) begin
      int age;
      age = (entry - int'(write_head[WRITE_W-1:0]) + WRITES) % WRITES;
      if (write_busy[entry] != (age < int'(write_level))) busy_outside_pointers = 1'b1;
      if (write_busy[entry] && !write_live[entry] && !write_settling[entry]) begin
        logic followed;
        followed = 1'b0;
        for (int later = 0; later < WRITES; later++) begin
          int later_age;
          later_age = (later - int'(write_head[WRITE_W-1:0]) + WRITES) % WRITES;
          if (write_live[later] && later_age > age &&
              (write_settling[later] || write_word[later] == write_word[entry]))
            followed = 1'b1;
        end
        if (!followed) superseded_alone = 1'b1;
      end
    end

    forward_source_stale = 1'b0;
    read_slot_pending = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int entry = 0; entry < WRITES; entry++) begin
        if (slot_state[slot] == SLOT_FORWARD) begin
          if (entry == int'(slot_source[slot]) && write_busy[entry] && !write_live[entry])
            forward_source_stale = 1'b1;
          if (entry != int'(slot_source[slot]) && write_live[entry] && !write_settling[entry] &&
              write_word[entry] == slot_word[slot])
            forward_source_stale = 1'b1;
        end
        if (slot_state[slot] == SLOT_READ && write_busy[entry] && !write_settling[entry] &&
            write_word[entry] == slot_word[slot])
          read_slot_pending = 1'b1;
      end
    end

    read_apply_pending = 1'b0;
    for (int entry = 0; entry < WRITES; entry++) begin
      if (read_fire && write_busy[entry] && !write_settling[entry] && write_word[entry] == apply_word)
        read_apply_pending = 1'b1;
    end
  end

  unique_slot_words :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_slot);

  no_read_of_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !read_in_table);

  read_slots_match_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_slots <= busy_slots && read_slots == int'(order_count));

  queued_slots_reading :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_not_reading && !queue_duplicate);

  // a read slot has its read waiting in AR or issued and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_issued_reg   <= '0;
      reads_returned_reg <= '0;
    end else begin
      reads_issued_reg   <= reads_issued_reg + TOTAL_W'(m_axi_arvalid && m_axi_arready);
      reads_returned_reg <= reads_returned_reg + TOTAL_W'(m_axi_rvalid && m_axi_rready);
    end
  end

  read_queue_matches_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_issued_reg - reads_returned_reg <= TOTAL_W'(SLOTS) &&
      TOTAL_W'(order_count) == reads_issued_reg - reads_returned_reg + TOTAL_W'(ar_valid));

  order_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n) order_write_pointer == $clog2(
      SLOTS
  )'(int'(order_read_pointer) + int'(order_count)));

  // write table pointers and the bus
  write_busy_from_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_outside_pointers);

  write_pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      address_level <= ready_level && data_level <= ready_level);

  write_channels_match_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      TOTAL_W'(address_level) == address_sent_reg - responses_reg &&
      TOTAL_W'(data_level) == data_sent_reg - responses_reg);

  // the word of the row pushed last is kept while the row settles
  write_settle_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push |=> write_settle && settle_word == $past(
      apply_word
  ));

  write_settle_follows_push :
  assert property (@(posedge clk) disable iff (!rst_n) write_settle == $past(write_push));

  ready_tail_behind_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ready_tail == write_tail - ($clog2(WRITES) + 1)'(write_settle));

  // the tail holders found a cycle ahead are the forward slots whose source is the tail row
  tail_holders_current :
  assert property (@(posedge clk) disable iff (!rst_n) slot_holds_tail == tail_holders);

  // the forward slot found a cycle ahead is the lowest tail holder, or the
  // lowest forward slot when no slot holds the tail
  always_comb begin
    logic [SLOTS-1:0] candidates;
    candidates = '0;
    for (int slot = 0; slot < SLOTS; slot++) candidates[slot] = slot_state[slot] == SLOT_FORWARD;
    if (tail_holders != '0) candidates = tail_holders;
    expected_forward_found = candidates != '0;
    expected_forward_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--)
    if (candidates[slot]) expected_forward_slot = $clog2(SLOTS)'(slot);
  end

  forward_choice_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_found == expected_forward_found &&
      (!forward_found || forward_slot == expected_forward_slot));

  // W reads exactly the row at its pointer while W is valid, and never a settling row
  write_data_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_data_select == (m_axi_wvalid ? WRITES'(1) << write_data_pointer[WRITE_W-1:0] : '0) &&
      (write_data_select & write_settling) == '0);

  write_address_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_address_select == WRITES'(1) << write_address_pointer[WRITE_W-1:0]);

  write_full_current :
  assert property (@(posedge clk) disable iff (!rst_n) write_full == (int'(write_level) == WRITES));

  superseded_write_followed :
  assert property (@(posedge clk) disable iff (!rst_n) !superseded_alone);

  forward_source_live :
  assert property (@(posedge clk) disable iff (!rst_n) !forward_source_stale);

  read_slot_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !read_slot_pending);

  read_apply_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !read_apply_pending);

  // the increment fifo and its register file
  fifo_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write_pointer == $clog2(
      FIFO_DEPTH
  )'(int'(fifo_read_pointer) + int'(fifo_count)));

  fifo_settle_follows_push :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_settle == $past(fifo_push));

  fifo_push_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && !idle_state |=> fifo_write_pointer == $past(
      fifo_write_pointer
  ) + 1'b1);

  fifo_settling_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && !idle_state |=> fifo_count != '0);

  // forwarding
  one_live_entry_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_live);

  live_entries_await_response :
  assert property (@(posedge clk) disable iff (!rst_n) !live_outside_table);

  forward_source_holds_word :
  assert property (@(posedge clk) disable iff (!rst_n) !source_mismatch);

  forward_source_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !source_overwritten);

  forward_never_fails :
  assert property (@(posedge clk) disable iff (!rst_n) forward_fire |-> !apply_error && write_push);

  fifo_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) <= FIFO_DEPTH);

  read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> order_count != '0);

  write_table_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_writes <= WRITES && busy_writes == int'(write_level));

  write_table_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> busy_writes < WRITES);

  write_table_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> busy_writes != 0);

  // AXI write channel counts, B only after both halves of a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_sent_reg <= '0;
      data_sent_reg    <= '0;
      responses_reg    <= '0;
    end else begin
      address_sent_reg <= address_sent_reg + TOTAL_W'(m_axi_awvalid && m_axi_awready);
      data_sent_reg    <= data_sent_reg + TOTAL_W'(m_axi_wvalid && m_axi_wready);
      responses_reg    <= responses_reg + TOTAL_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  response_after_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> responses_reg < address_sent_reg);

  response_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |-> responses_reg < data_sent_reg);

  // handshakes
  read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));

  write_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ));

  // Exactly-once accounting within a run. An increment is retired when its
  // slot is applied, whether it landed or was counted on saturated.
  always_ff @(posedge clk) begin
    if (!rst_n || idle_state) begin
      accepted_reg <= '0;
      retired_reg  <= '0;
    end else begin
      accepted_reg <= accepted_reg + TOTAL_W'(s_valid && s_ready);
      retired_reg  <= retired_reg + (apply_fire ? TOTAL_W'(apply_total) : '0);
    end
  end

  always_comb begin
    apply_total = '0;
    for (int lane = 0; lane < LANES; lane++)
    apply_total = apply_total + 6'(apply_counts[lane*COUNT_W+:COUNT_W]);
  end

  // saturated follows its apply by two cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_apply_reg <= 1'b0;
      early_error_reg <= 1'b0;
      early_total_reg <= '0;
      last_apply_reg  <= 1'b0;
      last_error_reg  <= 1'b0;
      last_total_reg  <= '0;
    end else begin
      early_apply_reg <= apply_fire;
      early_error_reg <= apply_error;
      early_total_reg <= apply_total;
      last_apply_reg  <= early_apply_reg;
      last_error_reg  <= early_error_reg;
      last_total_reg  <= early_total_reg;
    end
  end

  increments_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || idle_state)
      accepted_reg == retired_reg + held);

  saturated_within_apply :
  assert property (@(posedge clk) disable iff (!rst_n) saturated <= {2'b00, last_total_reg});

  saturated_only_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !last_apply_reg |-> saturated == '0);

  read_error_drops_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_apply_reg && last_error_reg |-> saturated == {2'b00, last_total_reg});

  read_error_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) apply_fire && apply_error |-> !write_push);

  idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> held == '0 && busy_writes == 0 && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

endmodule

bind bcp_hist bcp_hist_checker #(
    .SLOTS     (SLOTS),
    .WRITES    (WRITES),
    .FIFO_DEPTH(FIFO_DEPTH)
) hist_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .run_state            (run_state),
    .s_valid              (s_valid),
    .s_ready              (s_ready),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .saturated            (saturated),
    .idle                 (idle),
    .fifo_count           (fifo_count_reg),
    .head_valid           (head_valid_reg),
    .slot_busy            (slot_busy),
    .slot_state_bits      (slot_state_reg),
    .slot_word            (slot_word_reg),
    .slot_count           (slot_count_reg),
    .slot_source          (slot_source_reg),
    .order_count          (order_count_reg),
    .write_busy           (write_busy_reg),
    .write_live           (write_live_reg),
    .write_settling       (write_settling),
    .write_word           (write_word),
    .write_tail           (write_tail_reg),
    .write_head           (write_head_reg),
    .write_push           (write_push),
    .apply_fire           (apply_fire),
    .apply_error          (apply_error),
    .apply_counts         (apply_counts),
    .forward_fire         (forward_fire),
    .forward_slot         (forward_slot_reg),
    .read_fire            (read_fire),
    .apply_word           (apply_word),
    .fifo_push            (fifo_push),
    .fifo_settle          (fifo_settle_reg),
    .fifo_write_pointer   (fifo_write_pointer_reg),
    .fifo_read_pointer    (fifo_read_pointer_reg),
    .order_storage        (order_slot_reg),
    .order_read_pointer   (order_read_pointer_reg),
    .ar_valid             (ar_valid_reg),
    .order_write_pointer  (order_write_pointer_reg),
    .write_address_pointer(write_address_pointer_reg),
    .write_data_pointer   (write_data_pointer_reg),
    .write_settle         (write_settle_reg),
    .settle_word          (settle_word_reg),
    .write_ready_tail     (write_ready_tail_reg),
    .slot_holds_tail      (slot_holds_tail_reg),
    .write_full           (write_full_reg),
    .forward_found        (forward_found_reg),
    .write_data_select    (write_data_select_reg),
    .write_address_select (write_address_select_reg)
);
