`include "bcp_defs.vh"

module bcp_coinc_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`BCP_RUN_STATE_W-1:0] run_state,
    input logic                        s_valid,
    input logic                        s_ready,
    input logic [   `BCP_SINGLE_W-1:0] s_single,
    input logic [     `BCP_TIME_W-1:0] s_bound,
    input logic                        s_bound_valid,
    input logic                        m_valid,
    input logic                        m_ready,
    input logic [     `BCP_WORD_W-1:0] m_token,
    input logic [                 4:0] write_pointer,
    input logic [                 4:0] free_pointer,
    input logic [                 4:0] prompt_pointer,
    input logic [                 4:0] delayed_pointer,
    input logic                        take,
    input logic                        delay_push,
    input logic [                 1:0] delay_pop,
    input logic                        delay_full,
    input logic                        delay_empty,
    input logic                        delay_head_valid,
    input logic                        delay_next_valid,
    input logic                        mark_take,
    input logic                        delayed_take,
    input logic                        prompt_take,
    input logic [     `BCP_TIME_W-1:0] mark_key,
    input logic [     `BCP_TIME_W-1:0] delayed_key,
    input logic [     `BCP_TIME_W-1:0] prompt_key,
    input logic                        prompt_result_valid,
    input logic [                 4:0] prompt_result_base,
    input logic [                 3:0] prompt_follower_index,
    input logic                        delayed_result_valid,
    input logic [                 4:0] delayed_result_base,
    input logic [                 3:0] delayed_follower_index,
    input logic [                 3:0] gate_held,
    input logic                        gate_armed,
    input logic                        idle,
    input logic                        taken_before,
    input logic [           16*57-1:0] rsb_rows,
    input logic [           16*16-1:0] narrow_times,
    input logic [            16*5-1:0] narrow_modules,
    input logic [     `BCP_TIME_W-1:0] delayed_pointer_time,
    input logic                        prompt_push,
    input logic                        delayed_push,
    input logic                        prompt_richest_request,
    input logic                        delayed_richest_request,
    input logic                        prompt_richest_fix,
    input logic                        delayed_richest_fix
);

  localparam int TIME_W = `BCP_TIME_W;
  localparam logic [5:0] RSB_DEPTH = 6'd16;

  logic [       4:0] rsb_count;
  logic [       4:0] prompt_offset;
  logic [       4:0] delayed_offset;
  logic              idle_state;
  logic [TIME_W-1:0] single_time;
  logic [TIME_W-1:0] load_key;
  logic              key_load;
  logic              last_single_seen_reg;
  logic [TIME_W-1:0] last_single_time_reg;
  logic              last_key_seen_reg;
  logic [TIME_W-1:0] last_key_reg;

  function automatic logic earlier(input logic [TIME_W-1:0] first, input logic [TIME_W-1:0] second);
    logic [TIME_W-1:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[TIME_W-1];
  endfunction

  assign rsb_count      = write_pointer - free_pointer;
  assign prompt_offset  = prompt_pointer - free_pointer;
  assign delayed_offset = delayed_pointer - free_pointer;
  assign idle_state     = (run_state == `BCP_STATE_IDLE);
  assign single_time    = s_single[`BCP_SINGLE_TIME];
  assign key_load       = mark_take || delayed_take || prompt_take;
  assign load_key       = mark_take ? mark_key : delayed_take ? delayed_key : prompt_key;

  // History within a run. The floor also follows the bound, so a gap of
  // more than 2^31 LSB between two singles does not alias.
  always_ff @(posedge clk) begin
    if (!rst_n || idle_state) begin
      last_single_seen_reg <= 1'b0;
      last_key_seen_reg    <= 1'b0;
    end else begin
      if (s_valid && s_ready) begin
        last_single_seen_reg <= 1'b1;
        last_single_time_reg <= single_time;
      end else if (!s_valid && s_bound_valid && last_single_seen_reg && earlier(
              last_single_time_reg, s_bound
          )) begin
        last_single_time_reg <= s_bound;
      end
      if (key_load) begin
        last_key_seen_reg <= 1'b1;
        last_key_reg      <= load_key;
      end
    end
  end

  // recent singles buffer
  rsb_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rsb_count <= RSB_DEPTH)
  else $error("recent singles buffer holds %0d entries", rsb_count);

  rsb_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> rsb_count < RSB_DEPTH);

  // the prompt pointer stays between the free and the write pointer
  rsb_prompt_inside :
  assert property (@(posedge clk) disable iff (!rst_n) prompt_offset <= rsb_count);

  // so does the delayed pointer
  rsb_delayed_inside :
  assert property (@(posedge clk) disable iff (!rst_n) delayed_offset <= rsb_count);

  // a pending result keeps its singles allocated
  prompt_result_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    prompt_result_valid |-> 5'(prompt_result_base - free_pointer) < rsb_count)
  else $error("prompt result names slot %0d outside the buffer", prompt_result_base);

  delayed_result_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    delayed_result_valid |-> 5'(delayed_result_base - free_pointer) <= rsb_count)
  else $error("delayed result names slot %0d outside the buffer", delayed_result_base);

  // a pair never reads the row written in the cycle before
  prompt_follower_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    take ##1 prompt_result_valid |-> prompt_follower_index != $past(
      write_pointer[3:0]
  ));

  delayed_follower_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    take ##1 delayed_result_valid |-> delayed_follower_index != $past(
      write_pointer[3:0]
  ));

  // A row is readable from the second cycle after its write.
  function automatic logic row_readable(input logic [3:0] row);
    return !(taken_before && (row == 4'(write_pointer - 5'd1)));
  endfunction

  function automatic logic row_buffered(input logic [3:0] row);
    return 5'(5'(row) - free_pointer[3:0]) < rsb_count;
  endfunction

  // the narrow copy follows the buffered rows
  for (genvar row = 0; row < 16; row++) begin : g_narrow
    narrow_matches_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      row_buffered(4'(row)) && row_readable(4'(row)) |->
        narrow_times[row*16+:16] == rsb_rows[row*57+25+:16] &&
        narrow_modules[row*5+:5] == rsb_rows[row*57+20+:5])
    else $error("narrow copy of row %0d differs from the buffer", row);
  end

  // the delayed side's full time is that of the single at its pointer
  delayed_time_matches_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    delayed_pointer != write_pointer && row_readable(delayed_pointer[3:0]) |->
      delayed_pointer_time == rsb_rows[32'(delayed_pointer[3:0])*57+25+:TIME_W])
  else $error("delayed pointer time %08x differs from row %0d", delayed_pointer_time,
              delayed_pointer[3:0]);

  // one energy tournament, for the window pushed in the cycle before
  richest_one_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(prompt_richest_request && delayed_richest_request));

  prompt_fix_after_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    prompt_richest_fix |-> $past(prompt_push && prompt_richest_request) && !delayed_richest_fix);

  delayed_fix_after_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    delayed_richest_fix |-> $past(delayed_push && delayed_richest_request));

  // delay buffer
  delay_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) delay_push |-> !delay_full);

  delay_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    delay_pop != 2'd0 |-> delay_head_valid && !delay_empty);

  delay_pop_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    delay_pop == 2'd2 |-> delay_next_valid);

  delay_pop_range :
  assert property (@(posedge clk) disable iff (!rst_n) delay_pop != 2'd3);

  delay_head_implies_entries :
  assert property (@(posedge clk) disable iff (!rst_n) delay_head_valid |-> !delay_empty);

  // output handshake
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_token
  ));

  // key order of pairs and marks
  keys_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_load && last_key_seen_reg && !idle_state |-> !earlier(
      load_key, last_key_reg
  ))
  else $error("token key %08x after key %08x", load_key, last_key_reg);

  one_token_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mark_take, delayed_take, prompt_take}
  ));

  // The drain ends on idle, which must stay low while a gate word is held or
  // offered.
  idle_nothing_held :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> gate_held == 4'd0 && !m_valid)
  else $error("idle with gate words held on inputs %b", gate_held);

  // A gate word is only held for an edge seen once the run is old enough for
  // the edge to have been sampled after RUN = 1.
  logic [3:0] gate_held_last_reg;
  logic       gate_armed_last_reg;

  always_ff @(posedge clk) begin
    gate_held_last_reg  <= gate_held;
    gate_armed_last_reg <= gate_armed;
  end

  gate_held_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gate_held & ~gate_held_last_reg) != 4'd0 |-> gate_armed_last_reg)
  else $error("gate word held on inputs %b before the run had armed the gate unit", gate_held);

  // input order
  input_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_valid && s_ready && last_single_seen_reg && !idle_state |->
      !earlier(
      single_time, last_single_time_reg
  ))
  else $error("single at %08x after %08x", single_time, last_single_time_reg);

endmodule

bind bcp_coinc bcp_coinc_checker coinc_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .run_state             (run_state),
    .s_valid               (s_valid),
    .s_ready               (s_ready),
    .s_single              (s_single),
    .s_bound               (s_bound),
    .s_bound_valid         (s_bound_valid),
    .m_valid               (m_valid),
    .m_ready               (m_ready),
    .m_token               (m_token),
    .write_pointer         (write_pointer_reg),
    .free_pointer          (free_pointer_reg),
    .prompt_pointer        (prompt_pointer),
    .delayed_pointer       (delayed_pointer),
    .take                  (take),
    .delay_push            (delay_push),
    .delay_pop             (delay_pop),
    .delay_full            (delay_full),
    .delay_empty           (delay_empty),
    .delay_head_valid      (delay_head_valid),
    .delay_next_valid      (delay_next_valid),
    .mark_take             (mark_take),
    .delayed_take          (delayed_take),
    .prompt_take           (prompt_take),
    .mark_key              (mark_key),
    .delayed_key           (delayed_result_key),
    .prompt_key            (prompt_result_key),
    .prompt_result_valid   (prompt_result_valid),
    .prompt_result_base    (prompt_result_base),
    .prompt_follower_index (prompt_follower_index),
    .delayed_result_valid  (delayed_result_valid),
    .delayed_result_base   (delayed_result_base),
    .delayed_follower_index(delayed_follower_index),
    .gate_held             (tokens.gates.held_reg),
    .gate_armed            (tokens.gates.armed),
    .idle                  (idle),
    .taken_before          (taken_before_reg),
    .rsb_rows              (rsb_rows),
    .narrow_times          (narrow_times),
    .narrow_modules        (narrow_modules),
    .delayed_pointer_time  (delayed_side.pointer_time_reg),
    .prompt_push           (prompt_decide && |prompt_emit),
    .delayed_push          (delayed_decide && |delayed_emit),
    .prompt_richest_request(prompt_richest_request),
    .delayed_richest_request(delayed_richest_request),
    .prompt_richest_fix    (prompt_richest_fix),
    .delayed_richest_fix   (delayed_richest_fix)
);
