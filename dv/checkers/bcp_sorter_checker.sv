module bcp_sorter_checker #(
    parameter int DEPTH = 8,
    parameter int KEY_W = 18
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       insert_valid,
    input logic                       pop,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       empty,
    input logic                       full,
    input logic [          DEPTH-1:0] valid_reg,
    input logic [          KEY_W-1:0] key_reg     [DEPTH]
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  function automatic logic earlier(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [KEY_W-1:0] distance;
    distance = b - a;
    return (distance != '0) && !distance[KEY_W-1];
  endfunction

  // caller rules
  insert_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid && full |-> pop)
  else $error("insert while full without pop");

  pop_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop while empty");

  // occupancy
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (count == '0)) && (full == (count == COUNT_W'(DEPTH))));

  valid_is_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg == DEPTH'((DEPTH + 1)'(1) << count) - DEPTH'(1));

  count_tracks_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && (insert_valid != (pop && !empty)) |=>
      count == ($past(
      insert_valid
  ) ? $past(
      count
  ) + 1'b1 : $past(
      count
  ) - 1'b1));

  cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty);

  // adjacent valid entries stay in order
  for (genvar slot = 0; slot < DEPTH - 1; slot++) begin : g_order
    sorted :
    assert property (@(posedge clk) disable iff (!rst_n) valid_reg[slot+1] |-> !earlier(
        key_reg[slot+1], key_reg[slot]
    ))
    else $error("slot %0d is earlier than slot %0d", slot + 1, slot);
  end

endmodule

bind bcp_sorter bcp_sorter_checker #(
    .DEPTH(DEPTH),
    .KEY_W(KEY_W)
) checks (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .insert_valid(insert_valid),
    .pop         (pop),
    .count       (count),
    .empty       (empty),
    .full        (full),
    .valid_reg   (valid_reg),
    .key_reg     (key_reg)
);
