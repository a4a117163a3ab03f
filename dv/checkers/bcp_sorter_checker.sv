module bcp_sorter_checker #(
    parameter int DEPTH = 8,
    parameter int KEY_W = 18
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       insert_valid,
    input logic [          KEY_W-1:0] insert_key,
    input logic                       pop,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       empty,
    input logic                       full,
    input logic [          DEPTH-1:0] valid_reg,
    input logic [  $clog2(DEPTH)-1:0] rank_reg    [DEPTH],
    input logic                       write,
    input logic [  $clog2(DEPTH)-1:0] insert_slot
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // own copy of every stored key and its arrival number
  logic   [KEY_W-1:0] key_copy [DEPTH];
  longint             arrival  [DEPTH];
  longint             arrivals;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= 0;
    end else if (write) begin
      key_copy[insert_slot] <= insert_key;
      arrival[insert_slot]  <= arrivals;
      arrivals              <= arrivals + 1;
    end
  end

  function automatic logic earlier(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [KEY_W-1:0] distance;
    distance = b - a;
    return (distance != '0) && !distance[KEY_W-1];
  endfunction

  function automatic logic ranks_complete(
      logic [DEPTH-1:0] valid, logic [$clog2(DEPTH)-1:0] rank[DEPTH], logic [COUNT_W-1:0] entries);
    logic [DEPTH:0] seen;
    seen = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (valid[slot]) begin
        if (seen[int'(rank[slot])]) return 1'b0;
        seen[int'(rank[slot])] = 1'b1;
      end
    end
    return seen == ((DEPTH + 1)'(1) << entries) - 1'b1;
  endfunction

  // rank a before rank b must not be later, and ties keep arrival order
  function automatic logic ranks_in_order(logic [DEPTH-1:0] valid,
                                          logic [$clog2(DEPTH)-1:0] rank[DEPTH],
                                          logic [KEY_W-1:0] key[DEPTH], longint order[DEPTH]);
    for (int a = 0; a < DEPTH; a++) begin
      for (int b = 0; b < DEPTH; b++) begin
        if (valid[a] && valid[b] && rank[a] < rank[b]) begin
          if (earlier(key[b], key[a])) return 1'b0;
          if (key[a] == key[b] && order[a] > order[b]) return 1'b0;
        end
      end
    end
    return 1'b1;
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

  count_matches_valid :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'($countones(valid_reg)))
  else $error("count %0d with valid bits %b", count, valid_reg);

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

  // order
  ranks_are_a_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_complete(valid_reg, rank_reg, count))
  else $error("ranks of the valid slots are not 0 to %0d", count - 1);

  ranks_follow_keys :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_in_order(
      valid_reg, rank_reg, key_copy, arrival
  ))
  else $error("rank order disagrees with the keys or the arrival order");

endmodule

bind bcp_sorter bcp_sorter_checker #(
    .DEPTH(DEPTH),
    .KEY_W(KEY_W)
) checks (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .insert_valid(insert_valid),
    .insert_key  (insert_key),
    .pop         (pop),
    .count       (count),
    .empty       (empty),
    .full        (full),
    .valid_reg   (valid_reg),
    .rank_reg    (rank_reg),
    .write       (write),
    .insert_slot (insert_slot)
);
