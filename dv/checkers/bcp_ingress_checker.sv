`include "bcp_defs.vh"

module bcp_ingress_checker #(
    parameter int SORT_DEPTH = 8
) (
    input                        clk,
    input                        rst_n,
    input                        s_axis_tvalid,
    input                        s_axis_tready,
    input [     `BCP_LINK_W-1:0] link_word,
    input [`BCP_RUN_STATE_W-1:0] run_state,
    input                        module_en,
    input [     `BCP_TIME_W-1:0] run_clock,
    input                        run_clock_valid,
    input                        m_valid,
    input [`BCP_MERGE_SINGLE_W-1:0] m_single,
    input                        m_ready,
    input [`BCP_MERGE_TIME_W-1:0] m_bound,
    input                        m_bound_valid,
    input                        m_closed,
    input                        seed_request,
    input                        single_in,
    input                        drop,
    input                        overflow,
    input                        timeout,
    input [     `BCP_TIME_W-1:0] bound_reg,
    input                        bound_valid_reg,
    input                        timed_out_reg,
    input                        held_valid_reg,
    input                        held_run_reg,
    input                        held_leaves,
    input                        word_counts,
    input                        word_error,
    input                        word_open,
    input [     `BCP_TIME_W-1:0] word_time,
    input                        sorter_insert,
    input                        sorter_pop,
    input                        sorter_empty,
    input                        sorter_full,
    input [`BCP_SORT_TIME_W-1:0] head_offset,
    input [     `BCP_TIME_W-1:0] head_time
);

  localparam TIME_W = `BCP_TIME_W;
  localparam MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam logic [TIME_W-1:0] RANGE_LIMIT = `BCP_RANGE_LIMIT;
  localparam KEY_W = `BCP_SORT_TIME_W;
  localparam int DISORDER = `BCP_DISORDER;
  localparam int SORT_SPAN = `BCP_SORT_SPAN;
  localparam [KEY_W-1:0] OFFSET_HIGH = KEY_W'(DISORDER);
  localparam [KEY_W-1:0] OFFSET_LOW = KEY_W'(-SORT_SPAN);

  logic  [MERGE_TIME_W-1:0] output_time;
  logic  [MERGE_TIME_W-1:0] effective;
  logic                     word_in_range;
  logic        [TIME_W-1:0] shadow_time_reg  [SORT_DEPTH];
  int                       shadow_count_reg;
  logic        [TIME_W-1:0] shadow_head;
  logic signed [TIME_W-1:0] shadow_distance;
  logic                     run_idle;
  logic                     run_active;
  logic               [1:0] link_kind;
  logic        [TIME_W-1:0] link_delta;
  logic                     timeout_seen_reg;
  logic                     output_seen_reg;
  logic        [TIME_W-1:0] output_time_reg;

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

  assign output_time = m_single[`BCP_MERGE_SINGLE_TIME];
  assign effective = m_valid ? output_time : m_bound;
  assign word_in_range = (word_time - run_clock + RANGE_LIMIT) < 2 * RANGE_LIMIT;
  assign shadow_head = shadow_time_reg[0];
  assign shadow_distance = $signed(bound_reg - shadow_head);
  assign run_idle = (run_state == `BCP_STATE_IDLE);
  assign run_active = (run_state == `BCP_STATE_RUNNING);
  assign link_kind = link_word[`BCP_LINK_KIND];
  assign link_delta = link_word[TIME_W-1:0] - bound_reg;

  // run history
  always_ff @(posedge clk) begin
    if (!rst_n || run_idle) begin
      timeout_seen_reg <= 1'b0;
      output_seen_reg  <= 1'b0;
    end else begin
      if (timeout) timeout_seen_reg <= 1'b1;
      if (m_valid && m_ready) begin
        output_seen_reg <= 1'b1;
        output_time_reg <= head_time;
      end
    end
  end

  // Full times of the stored entries, in sorter order. A pop always takes the
  // old head, before an insert of the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || run_idle) begin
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
      if (sorter_insert) begin
        position = count;
        for (int slot = count - 1; slot >= 0; slot--) begin
          if (earlier(word_time, entries[slot])) position = slot;
        end
        for (int slot = SORT_DEPTH; slot > 0; slot--) begin
          if (slot > position) entries[slot] = entries[slot-1];
        end
        entries[position] = word_time;
        count++;
      end
      for (int slot = 0; slot < SORT_DEPTH; slot++) shadow_time_reg[slot] <= entries[slot];
      shadow_count_reg <= count;
    end
  end

  // the formatter splits properties apart, so they are laid out by hand
  // verilog_format: off

  // bounds
  bound_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    bound_valid_reg && !run_idle |=> !bound_valid_reg || !earlier(bound_reg, $past(bound_reg)));

  // The merge compares the head when there is one and the bound otherwise,
  // so that effective bound must never fall.
  effective_bound_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_bound_valid |=> !m_bound_valid || !earlier_merge(effective, $past(effective)));

  // The earliest entry must stay within the window in which the 18-bit key
  // rebuilds it from B. The offset alone can alias, so the rebuilt time is
  // also compared with the full time the entry came in with.
  entry_near_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sorter_empty |-> bound_valid_reg &&
      (head_offset[KEY_W-1] ? head_offset >= OFFSET_LOW : head_offset <= OFFSET_HIGH))
  else $error("earliest entry at offset %0d from B", $signed(head_offset));

  entry_rebuilt :
  assert property (@(posedge clk) disable iff (!rst_n) !sorter_empty |-> head_time == shadow_head)
  else $error("earliest entry rebuilt as %h, stored as %h", head_time, shadow_head);

  entry_within_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sorter_empty |-> shadow_distance <= SORT_SPAN && shadow_distance >= -DISORDER)
  else $error("earliest entry %0d LSB below B", shadow_distance);

  shadow_matches :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_empty == (shadow_count_reg == 0));

  // offered head
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && !m_ready |=> m_valid && $stable(m_single));

  head_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid |-> !earlier(bound_reg, head_time) && m_bound_valid);

  head_is_earliest :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid |-> output_time == head_time[MERGE_TIME_W-1:0] && head_time == shadow_head);

  // Consecutive outputs far apart alias in the modulo compare, so only recent
  // ones are compared. effective_bound_rising covers the long gaps.
  output_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_ready && output_seen_reg && (bound_reg - output_time_reg < 32'h4000_0000)
        |-> !earlier(head_time, output_time_reg));

  ready_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) m_ready |-> m_valid);

  // closing and idle
  closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_closed |-> !m_valid && sorter_empty);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) run_idle |-> !m_bound_valid && !m_closed);

  idle_no_head :
  assert property (@(posedge clk) disable iff (!rst_n) run_idle |=> !run_idle || !m_valid);

  // link handshake
  wait_on_open_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid_reg && !held_leaves |-> word_counts && !word_error &&
        (!run_clock_valid || word_open && bound_valid_reg));

  ready_low_on_run_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    !s_axis_tready |-> held_valid_reg && word_counts && !word_error);

  ready_with_held_leaving :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tready && held_valid_reg |-> held_leaves);

  ready_after_near_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tready && run_active && module_en && !link_kind[1] &&
        bound_valid_reg && run_clock_valid && shadow_count_reg < SORT_DEPTH - 1 &&
        link_delta < 32'h1_0000 && (shadow_count_reg == 0 || shadow_distance <= 32'sh1_0000)
        |=> s_axis_tready);

  held_from_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tready |=> held_valid_reg && held_run_reg == $past(run_active));

  held_run_word_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid_reg && held_run_reg && module_en |-> !run_idle);

  // run clock
  seed_from_run_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_request |-> !run_clock_valid && word_counts && !word_error);

  insert_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sorter_insert |-> run_clock_valid && word_in_range);

  bound_after_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    bound_valid_reg && !run_idle |-> run_clock_valid);

  // sorter use
  insert_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_insert |-> !sorter_full);

  insert_on_open_lane :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_insert |-> word_open);

  // events
  timeout_once :
  assert property (@(posedge clk) disable iff (!rst_n) timeout |-> !timeout_seen_reg);

  drop_is_single :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> single_in);

  single_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) single_in |-> $past(
      held_run_reg
  ) && $past(
      module_en
  ));

  overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> $past(sorter_full));

  // verilog_format: on

endmodule

bind bcp_ingress bcp_ingress_checker #(
    .SORT_DEPTH(SORT_DEPTH)
) ingress_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .link_word      (link_word),
    .run_state      (run_state),
    .module_en      (module_en),
    .run_clock      (run_clock),
    .run_clock_valid(run_clock_valid),
    .m_valid        (m_valid),
    .m_single       (m_single),
    .m_ready        (m_ready),
    .m_bound        (m_bound),
    .m_bound_valid  (m_bound_valid),
    .m_closed       (m_closed),
    .seed_request   (seed_request),
    .single_in      (single_in),
    .drop           (drop),
    .overflow       (overflow),
    .timeout        (timeout),
    .bound_reg      (bound_reg),
    .bound_valid_reg(bound_valid_reg),
    .timed_out_reg  (timed_out_reg),
    .held_valid_reg (held_valid_reg),
    .held_run_reg   (held_run_reg),
    .held_leaves    (held_leaves),
    .word_counts    (word_counts),
    .word_error     (word_error),
    .word_open      (word_open),
    .word_time      (word_time),
    .sorter_insert  (sorter_insert),
    .sorter_pop     (sorter_pop),
    .sorter_empty   (sorter_empty),
    .sorter_full    (sorter_full),
    .head_offset    (head_offset),
    .head_time      (head_time)
);
