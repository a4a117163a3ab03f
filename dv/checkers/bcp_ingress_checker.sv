`include "bcp_defs.vh"

module bcp_ingress_checker #(
    parameter int LINKS = 4,
    parameter int SORT_DEPTH = 8
) (
    input                                 clk,
    input                                 rst_n,
    input [                    LINKS-1:0] s_axis_tvalid,
    input [                    LINKS-1:0] s_axis_tready,
    input [                    LINKS-1:0] module_en,
    input [              `BCP_TIME_W-1:0] run_clock,
    input                                 run_clock_valid,
    input                                 seed_turn,
    input [                    LINKS-1:0] seed_link,
    input [                    LINKS-1:0] m_valid,
    input [LINKS*`BCP_MERGE_SINGLE_W-1:0] m_single,
    input [                    LINKS-1:0] m_ready,
    input [  LINKS*`BCP_MERGE_TIME_W-1:0] m_bound,
    input [                    LINKS-1:0] m_bound_valid,
    input [                    LINKS-1:0] m_closed,
    input                                 single_in,
    input                                 drop,
    input                                 overflow,
    input                                 link_error,
    input [                    LINKS-1:0] timeout,
    input [                    LINKS-1:0] link_idle,
    input                                 run_active,
    input [                    LINKS-1:0] pick_reg,
    input [                    LINKS-1:0] pick,
    input [                    LINKS-1:0] take_reg,
    input                                 bound_write_reg,
    input [                    LINKS-1:0] outcome_link_reg,
    input [                    LINKS-1:0] waiting_reg,
    input                                 word_wait,
    input                                 word_error,
    input                                 word_in_range,
    input                                 forced,
    input [              `BCP_TIME_W-1:0] word_time,
    input                                 store_reg,
    input [                    LINKS-1:0] link_insert,
    input [                    LINKS-1:0] link_full,
    input [                    LINKS-1:0] link_empty,
    input [                    LINKS-1:0] link_timed_out,
    input [                    LINKS-1:0] link_bound_valid,
    input [        LINKS*`BCP_TIME_W-1:0] link_bound,
    input [        LINKS*`BCP_TIME_W-1:0] link_head_time
);

  localparam TIME_W = `BCP_TIME_W;
  localparam MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam MERGE_SINGLE_W = `BCP_MERGE_SINGLE_W;
  localparam KEY_W = `BCP_SORT_TIME_W;
  localparam int DISORDER = `BCP_DISORDER;
  localparam int SORT_SPAN = `BCP_SORT_SPAN;
  localparam [KEY_W-1:0] OFFSET_HIGH = KEY_W'(DISORDER);
  localparam [KEY_W-1:0] OFFSET_LOW = KEY_W'(-SORT_SPAN);

  logic [TIME_W-1:0] read_time_reg;
  logic              read_in_range_reg;
  logic [ LINKS-1:0] checked_reg;
  logic              wait_reg;

  function automatic logic earlier(input logic [TIME_W-1:0] first, input logic [TIME_W-1:0] second);
    logic [TIME_W-1:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[TIME_W-1];
  endfunction

  function automatic logic earlier_merge(input logic [MERGE_TIME_W-1:0] first,
                                         input logic [MERGE_TIME_W-1:0] second);
    logic [MERGE_TIME_W-1:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[MERGE_TIME_W-1];
  endfunction

  // the word read in the stage, applied in the next cycle
  always_ff @(posedge clk) begin
    read_time_reg     <= word_time;
    read_in_range_reg <= word_in_range;
    checked_reg       <= rst_n ? pick : '0;
    wait_reg          <= word_wait;
  end

  // the formatter splits properties apart, so they are laid out by hand
  // verilog_format: off

  // word stage
  one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_reg) && (pick & ~pick_reg) == '0);

  // the link whose outcome is applied now must not be checked again yet
  pick_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick & outcome_link_reg & (take_reg | {LINKS{bound_write_reg}})) == '0);

  seed_checked :
  assert property (@(posedge clk) disable iff (!rst_n) seed_turn && |seed_link |-> pick == seed_link);

  pick_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    |pick |-> (pick & s_axis_tvalid & module_en) != '0 && run_active);

  seed_turn_only :
  assert property (@(posedge clk) disable iff (!rst_n) seed_turn |-> (pick & ~seed_link) == '0);

  one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_reg));

  take_from_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_reg == (checked_reg & {LINKS{!wait_reg}}));

  outcome_from_pick :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_link_reg == checked_reg);

  wait_is_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_reg |-> (take_reg & checked_reg) == '0);

  error_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) |pick && word_error |-> !word_wait);

  waiting_on_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_active |-> (waiting_reg & ~s_axis_tvalid) == '0);

  store_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_reg && (|link_insert) |-> read_in_range_reg && run_clock_valid);

  // events
  drop_is_single :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> single_in);

  single_or_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(single_in && link_error));

  overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    |pick && forced |-> (pick & link_full) != '0);

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    logic [  MERGE_TIME_W-1:0] output_time;
    logic [  MERGE_TIME_W-1:0] effective;
    logic [        TIME_W-1:0] bound;
    logic [        TIME_W-1:0] head_time;
    logic [         KEY_W-1:0] head_offset;
    logic [        TIME_W-1:0] shadow_time_reg  [SORT_DEPTH];
    int                        shadow_count_reg;
    logic [        TIME_W-1:0] shadow_head;
    logic signed [TIME_W-1:0]  shadow_distance;
    logic                      timeout_seen_reg;
    logic                      output_seen_reg;
    logic [        TIME_W-1:0] output_time_reg;
    logic                      sorter_pop;
    logic [        TIME_W-1:0] past_bound_reg;
    logic                      past_bound_valid_reg;
    logic [  MERGE_TIME_W-1:0] past_effective_reg;
    logic                      past_m_bound_valid_reg;
    logic                      past_waiting_head_reg;
    logic [    MERGE_SINGLE_W-1:0] past_single_reg;
    logic                      past_take_reg;
    logic                      past_idle_reg;
    logic [               2:0] unchecked_reg;

    assign output_time = m_single[MERGE_SINGLE_W*link+25+:MERGE_TIME_W];
    assign bound = link_bound[TIME_W*link+:TIME_W];
    assign head_time = link_head_time[TIME_W*link+:TIME_W];
    assign head_offset = head_time[KEY_W-1:0] - bound[KEY_W-1:0];
    assign effective = m_valid[link] ? output_time : m_bound[MERGE_TIME_W*link+:MERGE_TIME_W];
    assign shadow_head = shadow_time_reg[0];
    assign shadow_distance = $signed(bound - shadow_head);
    assign sorter_pop = m_valid[link] & m_ready[link];

    // previous cycle, for the properties that compare two cycles
    always_ff @(posedge clk) begin
      past_bound_reg         <= bound;
      past_bound_valid_reg   <= rst_n & link_bound_valid[link] & !link_idle[link];
      past_effective_reg     <= effective;
      past_m_bound_valid_reg <= rst_n & m_bound_valid[link];
      past_waiting_head_reg  <= rst_n & m_valid[link] & !m_ready[link];
      past_single_reg        <= m_single[MERGE_SINGLE_W*link+:MERGE_SINGLE_W];
      past_take_reg          <= rst_n & take_reg[link];
      past_idle_reg          <= rst_n & link_idle[link];
    end

    // Cycles a word has been offered without a check, once R is valid. The
    // seed turn checks one link of the block only, so it starts the count again.
    always_ff @(posedge clk) begin
      if (!rst_n || !run_active || !run_clock_valid || seed_turn || !module_en[link] ||
          !s_axis_tvalid[link] || s_axis_tready[link] || pick[link])
        unchecked_reg <= '0;
      else if (unchecked_reg != '1) unchecked_reg <= unchecked_reg + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || link_idle[link]) begin
        timeout_seen_reg <= 1'b0;
        output_seen_reg  <= 1'b0;
      end else begin
        if (timeout[link]) timeout_seen_reg <= 1'b1;
        if (sorter_pop) begin
          output_seen_reg <= 1'b1;
          output_time_reg <= head_time;
        end
      end
    end

    // Full times of the stored entries, in sorter order. A pop always takes
    // the old head, before an insert of the same cycle.
    always_ff @(posedge clk) begin
      if (!rst_n || link_idle[link]) begin
        shadow_count_reg <= 0;
      end else begin
        logic [TIME_W-1:0] entries[SORT_DEPTH+1];
        int count;
        int position;
        count = shadow_count_reg;
        for (int slot = 0; slot < SORT_DEPTH; slot++) entries[slot] = shadow_time_reg[slot];
        entries[SORT_DEPTH] = '0;
        if (sorter_pop && count != 0) begin
          for (int slot = 0; slot < SORT_DEPTH; slot++) entries[slot] = entries[slot+1];
          count--;
        end
        if (link_insert[link]) begin
          position = count;
          for (int slot = count - 1; slot >= 0; slot--) begin
            if (earlier(read_time_reg, entries[slot])) position = slot;
          end
          for (int slot = SORT_DEPTH; slot > 0; slot--) begin
            if (slot > position) entries[slot] = entries[slot-1];
          end
          entries[position] = read_time_reg;
          count++;
        end
        for (int slot = 0; slot < SORT_DEPTH; slot++) shadow_time_reg[slot] <= entries[slot];
        shadow_count_reg <= count;
      end
    end

    // handshake
    ready_from_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
      run_active && module_en[link] |-> s_axis_tready[link] == take_reg[link]);

    take_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      take_reg[link] |-> s_axis_tvalid[link]);

    every_second_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_take_reg |-> !take_reg[link]);

    checked_within_five :
    assert property (@(posedge clk) disable iff (!rst_n)
      unchecked_reg == 3'd4 |-> pick[link] || !s_axis_tvalid[link] || !run_active || !run_clock_valid || seed_turn)
    else $error("link %0d: word offered for five cycles without a check", link);

    ready_outside_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      !run_active || !module_en[link] |-> s_axis_tready[link]);

    // bounds
    bound_rising :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_bound_valid_reg && link_bound_valid[link] |-> !earlier(bound, past_bound_reg))
    else $error("link %0d: B fell from %h to %h", link, past_bound_reg, bound);

    // The merge compares the head when there is one and the bound otherwise,
    // so that effective bound must never fall.
    effective_bound_rising :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_m_bound_valid_reg && m_bound_valid[link] |-> !earlier_merge(effective, past_effective_reg))
    else $error("link %0d: effective bound fell from %h to %h", link, past_effective_reg, effective);

    bound_after_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_bound_valid[link] && !link_idle[link] |-> run_clock_valid);

    // The earliest entry must stay within the window in which the 18-bit key
    // rebuilds it from B, and B never passes it by more than the span.
    entry_near_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      !link_empty[link] |-> link_bound_valid[link] &&
        (head_offset[KEY_W-1] ? head_offset >= OFFSET_LOW : head_offset <= OFFSET_HIGH))
    else $error("link %0d: earliest entry at offset %0d from B", link, $signed(head_offset));

    entry_rebuilt :
    assert property (@(posedge clk) disable iff (!rst_n)
      !link_empty[link] |-> head_time == shadow_head)
    else $error("link %0d: earliest entry rebuilt as %h, stored as %h", link, head_time, shadow_head);

    entry_within_span :
    assert property (@(posedge clk) disable iff (!rst_n)
      !link_empty[link] |-> shadow_distance <= SORT_SPAN && shadow_distance >= -DISORDER)
    else $error("link %0d: earliest entry %0d LSB below B", link, shadow_distance);

    shadow_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_empty[link] == (shadow_count_reg == 0) && link_full[link] == (shadow_count_reg == SORT_DEPTH));

    insert_with_room :
    assert property (@(posedge clk) disable iff (!rst_n) link_insert[link] |-> !link_full[link]);

    insert_on_open_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_insert[link] |-> run_active && module_en[link] && !link_timed_out[link]);

    // offered head
    head_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_waiting_head_reg |-> m_valid[link] && m_single[MERGE_SINGLE_W*link+:MERGE_SINGLE_W] == past_single_reg);

    head_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_valid[link] |-> !earlier(bound, head_time) && m_bound_valid[link]);

    head_is_earliest :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_valid[link] |-> output_time == head_time[MERGE_TIME_W-1:0] && head_time == shadow_head);

    // Consecutive outputs far apart alias in the modulo compare, so only
    // recent ones are compared. effective_bound_rising covers the long gaps.
    output_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      sorter_pop && output_seen_reg && (bound - output_time_reg < 32'h4000_0000)
          |-> !earlier(head_time, output_time_reg));

    ready_with_head :
    assert property (@(posedge clk) disable iff (!rst_n) m_ready[link] |-> m_valid[link]);

    // closing and idle
    closed_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_closed[link] |-> !m_valid[link] && link_empty[link]);

    idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_idle[link] |-> !m_bound_valid[link] && !m_closed[link]);

    idle_no_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_idle_reg && link_idle[link] |-> !m_valid[link]);

    timeout_once :
    assert property (@(posedge clk) disable iff (!rst_n) timeout[link] |-> !timeout_seen_reg);
  end

  // verilog_format: on

endmodule

bind bcp_ingress bcp_ingress_checker #(
    .LINKS     (LINKS),
    .SORT_DEPTH(DEPTH)
) ingress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .module_en       (module_en),
    .run_clock       (run_clock),
    .run_clock_valid (run_clock_valid),
    .seed_turn       (seed_turn),
    .seed_link       (seed_link),
    .m_valid         (m_valid),
    .m_single        (m_single),
    .m_ready         (m_ready),
    .m_bound         (m_bound),
    .m_bound_valid   (m_bound_valid),
    .m_closed        (m_closed),
    .single_in       (single_in),
    .drop            (drop),
    .overflow        (overflow),
    .link_error      (link_error),
    .timeout         (timeout),
    .link_idle       (link_idle),
    .run_active      (run_active),
    .pick_reg        (pick_reg),
    .pick            (pick),
    .take_reg        (take_reg),
    .bound_write_reg (bound_write_reg),
    .outcome_link_reg(outcome_link_reg),
    .waiting_reg     (waiting_reg),
    .word_wait       (word_wait),
    .word_error      (word_error),
    .word_in_range   (word_in_range),
    .forced          (forced),
    .word_time       (word_time),
    .store_reg       (store_reg),
    .link_insert     (link_insert),
    .link_full       (link_full),
    .link_empty      (link_empty),
    .link_timed_out  (link_timed_out),
    .link_bound_valid(link_bound_valid),
    .link_bound      (link_bound),
    .link_head_time  (link_head_time)
);
