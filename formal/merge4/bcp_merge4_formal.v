module bcp_merge4_formal #(
    parameter TIME_W     = 8,
    parameter LANE_W     = 2,
    parameter SEQUENCE_W = 4,
    parameter SINGLE_W   = TIME_W + LANE_W + SEQUENCE_W
) (
    input                  clk,
    input [           3:0] lane_valid,
    input [4*SINGLE_W-1:0] lane_single,
    input [  4*TIME_W-1:0] lane_bound,
    input [           3:0] lane_bound_valid,
    input [           3:0] lane_closed,
    input                  m_ready,
    input                  run_change
);

  // a single is {time, lane, sequence number}
  localparam TIME_LOW = LANE_W + SEQUENCE_W;
  localparam LANE_LOW = SEQUENCE_W;
  localparam LANES = 4;
  localparam STREAMS = 7;
  localparam ROOT = 6;

  // Every time is BASE plus an offset below 2^WINDOW_W, so the modulo
  // compare is a total order. The node only sees differences of times, so
  // one base stands for all, and this one puts the wrap inside the window.
  // With a free base the solver has to prove adder identities, and yices
  // gave no answer within ten minutes.
  localparam WINDOW_W = TIME_W - 1;
  localparam [TIME_W-1:0] BASE = {2'b11, {(TIME_W - 2) {1'b0}}};

  // reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Runs follow one another as in the run register. A run starts after
  // reset, ends once the root has closed, and the next run may start after
  // one or more IDLE cycles.
  reg idle_reg;
  reg idle_last_reg;
  reg restarted_reg;
  wire root_closed;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg      <= 1'b0;
      idle_last_reg <= 1'b0;
      restarted_reg <= 1'b0;
    end else begin
      if (run_change && (idle_reg || root_closed)) idle_reg <= ~idle_reg;
      if (run_change && idle_reg) restarted_reg <= 1'b1;
      idle_last_reg <= idle_reg;
    end
  end

  wire quiet = !rst_n || idle_reg;
  wire idle_first = idle_reg && !idle_last_reg;

  function earlier;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    reg [TIME_W-1:0] distance;
    begin
      distance = second - first;
      earlier  = (distance != {TIME_W{1'b0}}) && !distance[TIME_W-1];
    end
  endfunction

  function [TIME_W-1:0] offset;
    input [TIME_W-1:0] time_value;
    begin
      offset = time_value - BASE;
    end
  endfunction

  function in_window;
    input [TIME_W-1:0] time_value;
    begin
      in_window = offset(time_value) < (1 << WINDOW_W);
    end
  endfunction

  function at_or_before;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    begin
      at_or_before = offset(first) <= offset(second);
    end
  endfunction

  function strictly_before;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    begin
      strictly_before = offset(first) < offset(second);
    end
  endfunction

  // Streams 0 to 3 are the lanes, 4 and 5 the leaf nodes and 6 the root.
  wire [STREAMS-1:0] stream_valid;
  wire [STREAMS*SINGLE_W-1:0] stream_single;
  wire [STREAMS-1:0] stream_ready;
  wire [STREAMS*TIME_W-1:0] stream_bound;
  wire [STREAMS-1:0] stream_bound_valid;
  wire [STREAMS-1:0] stream_closed;

  assign stream_valid[LANES-1:0] = lane_valid;
  assign stream_single[LANES*SINGLE_W-1:0] = lane_single;
  assign stream_bound[LANES*TIME_W-1:0] = lane_bound;
  assign stream_bound_valid[LANES-1:0] = lane_bound_valid;
  assign stream_closed[LANES-1:0] = lane_closed;
  assign stream_ready[ROOT] = m_ready;
  assign root_closed = stream_closed[ROOT];

  // stream fields
  wire [STREAMS*TIME_W-1:0] stream_time;
  wire [STREAMS*LANE_W-1:0] stream_lane;
  wire [STREAMS*SEQUENCE_W-1:0] stream_sequence;
  wire [STREAMS*TIME_W-1:0] stream_effective;
  wire [STREAMS-1:0] stream_present;
  wire [STREAMS-1:0] stream_open;

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : gen_stream
      wire [SINGLE_W-1:0] single = stream_single[stream*SINGLE_W+:SINGLE_W];
      assign stream_time[stream*TIME_W+:TIME_W] = single[TIME_LOW+:TIME_W];
      assign stream_lane[stream*LANE_W+:LANE_W] = single[LANE_LOW+:LANE_W];
      assign stream_sequence[stream*SEQUENCE_W+:SEQUENCE_W] = single[0+:SEQUENCE_W];
      assign stream_effective[stream*TIME_W+:TIME_W] = stream_valid[stream] ?
          single[TIME_LOW+:TIME_W] : stream_bound[stream*TIME_W+:TIME_W];
      assign stream_present[stream] = stream_valid[stream] | stream_bound_valid[stream];
      assign stream_open[stream] = ~stream_closed[stream];
    end
  endgenerate

  // tree
  genvar node;
  generate
    for (node = 0; node < 3; node = node + 1) begin : gen_node
      localparam LEFT = (node < 2) ? 2 * node : 4;
      localparam RIGHT = LEFT + 1;
      localparam OUTPUT = LANES + node;

      // the root takes two nodes, as every node above the leaves does
      bcp_merge_node #(
          .TIME_W         (TIME_W),
          .SINGLE_W       (SINGLE_W),
          .SIDES_ARE_NODES(node == 2 ? 1 : 0)
      ) merge_node (
          .clk                (clk),
          .rst_n              (rst_n),
          .clear              (idle_reg),
          .s_left_valid       (stream_valid[LEFT]),
          .s_left_single      (stream_single[LEFT*SINGLE_W+:SINGLE_W]),
          .s_left_ready       (stream_ready[LEFT]),
          .s_left_bound       (stream_bound[LEFT*TIME_W+:TIME_W]),
          .s_left_bound_valid (stream_bound_valid[LEFT]),
          .s_left_closed      (stream_closed[LEFT]),
          .s_right_valid      (stream_valid[RIGHT]),
          .s_right_single     (stream_single[RIGHT*SINGLE_W+:SINGLE_W]),
          .s_right_ready      (stream_ready[RIGHT]),
          .s_right_bound      (stream_bound[RIGHT*TIME_W+:TIME_W]),
          .s_right_bound_valid(stream_bound_valid[RIGHT]),
          .s_right_closed     (stream_closed[RIGHT]),
          .m_valid            (stream_valid[OUTPUT]),
          .m_single           (stream_single[OUTPUT*SINGLE_W+:SINGLE_W]),
          .m_ready            (stream_ready[OUTPUT]),
          .m_bound            (stream_bound[OUTPUT*TIME_W+:TIME_W]),
          .m_bound_valid      (stream_bound_valid[OUTPUT]),
          .m_closed           (stream_closed[OUTPUT])
      );
    end
  endgenerate

  // root output
  wire [SINGLE_W-1:0] output_single = stream_single[ROOT*SINGLE_W+:SINGLE_W];
  wire [TIME_W-1:0] output_time = stream_time[ROOT*TIME_W+:TIME_W];
  wire [LANE_W-1:0] output_lane = stream_lane[ROOT*LANE_W+:LANE_W];
  wire [SEQUENCE_W-1:0] output_sequence = stream_sequence[ROOT*SEQUENCE_W+:SEQUENCE_W];
  wire output_valid = stream_valid[ROOT];
  wire output_fire = output_valid & m_ready;

  reg output_seen_reg;
  reg [TIME_W-1:0] output_time_reg;
  reg [LANE_W-1:0] output_lane_reg;
  reg root_stall_reg;
  reg [SINGLE_W-1:0] root_single_reg;

  always @(posedge clk) begin
    if (quiet) output_seen_reg <= 1'b0;
    else if (output_fire) output_seen_reg <= 1'b1;
    if (output_fire) begin
      output_time_reg <= output_time;
      output_lane_reg <= output_lane;
    end
    root_stall_reg  <= rst_n & output_valid & ~m_ready;
    root_single_reg <= output_single;
  end

  // lanes
  reg [LANES*SEQUENCE_W-1:0] in_count_reg;
  reg [LANES*SEQUENCE_W-1:0] out_count_reg;
  reg [LANES-1:0] stall_reg;
  reg [LANES*SINGLE_W-1:0] stalled_single_reg;
  reg [LANES-1:0] closed_reg;
  reg [LANES-1:0] present_reg;
  reg [LANES*TIME_W-1:0] effective_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
      localparam LEAF = LANES + lane / 2;

      wire [SINGLE_W-1:0] single = lane_single[lane*SINGLE_W+:SINGLE_W];
      wire [TIME_W-1:0] effective = stream_effective[lane*TIME_W+:TIME_W];
      wire present = stream_present[lane];
      wire [SEQUENCE_W-1:0] in_count = in_count_reg[lane*SEQUENCE_W+:SEQUENCE_W];
      wire [SEQUENCE_W-1:0] out_count = out_count_reg[lane*SEQUENCE_W+:SEQUENCE_W];
      wire in_leaf = stream_valid[LEAF] && stream_lane[LEAF*LANE_W+:LANE_W] == lane;
      wire in_root = output_valid && output_lane == lane;
      wire [1:0] held = in_leaf + in_root;
      wire [TIME_W-1:0] leaf_time = stream_time[LEAF*TIME_W+:TIME_W];
      wire [SEQUENCE_W-1:0] leaf_sequence = stream_sequence[LEAF*SEQUENCE_W+:SEQUENCE_W];
      wire rising = at_or_before(effective_reg[lane*TIME_W+:TIME_W], effective);

      always @(posedge clk) begin
        if (!rst_n) begin
          in_count_reg[lane*SEQUENCE_W+:SEQUENCE_W]  <= {SEQUENCE_W{1'b0}};
          out_count_reg[lane*SEQUENCE_W+:SEQUENCE_W] <= {SEQUENCE_W{1'b0}};
          stall_reg[lane]                            <= 1'b0;
          closed_reg[lane]                           <= 1'b0;
          present_reg[lane]                          <= 1'b0;
        end else if (idle_reg) begin
          stall_reg[lane]   <= 1'b0;
          closed_reg[lane]  <= 1'b0;
          present_reg[lane] <= 1'b0;
        end else begin
          if (lane_valid[lane] && stream_ready[lane])
            in_count_reg[lane*SEQUENCE_W+:SEQUENCE_W] <= in_count + 1'b1;
          if (output_fire && output_lane == lane)
            out_count_reg[lane*SEQUENCE_W+:SEQUENCE_W] <= out_count + 1'b1;
          stall_reg[lane]   <= lane_valid[lane] & ~stream_ready[lane];
          closed_reg[lane]  <= lane_closed[lane];
          present_reg[lane] <= present & ~lane_closed[lane];
        end
        stalled_single_reg[lane*SINGLE_W+:SINGLE_W] <= single;
        effective_reg[lane*TIME_W+:TIME_W]          <= effective;
      end

      // well-formed lane, quiet in IDLE
      always @* begin
        if (quiet) begin
          assume (!lane_valid[lane] && !lane_bound_valid[lane] && !lane_closed[lane]);
        end else begin
          assume (!lane_closed[lane] || !lane_valid[lane]);
          assume (!closed_reg[lane] || lane_closed[lane]);
          assume (!stall_reg[lane] || (lane_valid[lane] &&
                  single == stalled_single_reg[lane*SINGLE_W+:SINGLE_W]));
          assume (!present_reg[lane] || present || lane_closed[lane]);
          assume (!(present_reg[lane] && present && !lane_closed[lane]) || rising);
          assume (!(present && !lane_closed[lane]) || in_window(effective));
          assume (!lane_valid[lane] || (single[LANE_LOW+:LANE_W] == lane &&
                  single[0+:SEQUENCE_W] == in_count));
        end
      end

      // nothing lost or duplicated
      always @* begin
        if (rst_n) begin
          assert (in_count == out_count + held);
          assert (!in_root || output_sequence == out_count);
          assert (!in_leaf || leaf_sequence == out_count + in_root);
        end
      end

      // Once a single of a higher lane has left, or waits in the root, every
      // single still to come from this lane must be strictly later.
      if (lane < LANES - 1) begin : gen_lane_order
        wire after_output = output_seen_reg && lane < output_lane_reg;
        wire after_root = output_valid && lane < output_lane;
        wire head_clear = strictly_before(output_time_reg, effective);
        wire leaf_clear = strictly_before(output_time_reg, leaf_time);
        wire root_clear = strictly_before(output_time_reg, output_time);
        wire head_clear_of_root = strictly_before(output_time, effective);
        wire leaf_clear_of_root = strictly_before(output_time, leaf_time);

        always @* begin
          if (rst_n) begin
            assert (!(after_output && stream_open[lane] && present) || head_clear);
            assert (!(after_output && in_leaf) || leaf_clear);
            assert (!(after_output && in_root) || root_clear);
            assert (!(after_root && stream_open[lane] && present) || head_clear_of_root);
            assert (!(after_root && in_leaf) || leaf_clear_of_root);
          end
        end
      end
    end
  endgenerate

  // root ordering and handshake
  always @* begin
    if (rst_n) begin
      assert (!(output_fire && output_seen_reg && earlier(output_time, output_time_reg)));
      assert (!(output_fire && output_seen_reg && output_time == output_time_reg &&
                output_lane < output_lane_reg));
      assert (!root_stall_reg || (output_valid && output_single == root_single_reg));
    end
  end

  // invariants of the last output
  genvar child;
  generate
    for (child = 4; child < 6; child = child + 1) begin : gen_child
      wire [TIME_W-1:0] effective = stream_effective[child*TIME_W+:TIME_W];

      always @* begin
        if (rst_n) begin
          assert (!(output_seen_reg && stream_open[child]) ||
                  (stream_present[child] && at_or_before(output_time_reg, effective)));
        end
      end
    end
  endgenerate

  always @* begin
    if (rst_n) begin
      assert (!output_seen_reg || (in_window(output_time_reg) && stream_bound_valid[ROOT]));
      assert (!(output_seen_reg && output_valid) || at_or_before(output_time_reg, output_time));
    end
  end

  // bounds, closed flags and node invariants
  reg [2:0] bound_seen_reg;
  reg [3*TIME_W-1:0] bound_reg;

  generate
    for (node = 0; node < 3; node = node + 1) begin : gen_check
      localparam LEFT = (node < 2) ? 2 * node : 4;
      localparam RIGHT = LEFT + 1;
      localparam OUTPUT = LANES + node;
      localparam FIRST_LANE = (node < 2) ? 2 * node : 0;
      localparam LAST_LANE = (node < 2) ? 2 * node + 1 : 3;
      localparam RIGHT_LANE = (node < 2) ? 2 * node + 1 : 2;

      wire valid = stream_valid[OUTPUT];
      wire [TIME_W-1:0] head_time = stream_time[OUTPUT*TIME_W+:TIME_W];
      wire [LANE_W-1:0] head_lane = stream_lane[OUTPUT*LANE_W+:LANE_W];
      wire [TIME_W-1:0] bound = stream_bound[OUTPUT*TIME_W+:TIME_W];
      wire bound_valid = stream_bound_valid[OUTPUT];
      wire [TIME_W-1:0] last_bound = bound_reg[node*TIME_W+:TIME_W];
      wire [TIME_W-1:0] left_effective = stream_effective[LEFT*TIME_W+:TIME_W];
      wire [TIME_W-1:0] right_effective = stream_effective[RIGHT*TIME_W+:TIME_W];
      wire head_before_left = strictly_before(head_time, left_effective);

      always @(posedge clk) begin
        if (quiet) bound_seen_reg[node] <= 1'b0;
        else if (bound_valid) bound_seen_reg[node] <= 1'b1;
        if (bound_valid) bound_reg[node*TIME_W+:TIME_W] <= bound;
      end

      // checker properties
      always @* begin
        if (rst_n) begin
          assert (!(bound_valid && bound_seen_reg[node] && earlier(bound, last_bound)));
          assert (!(valid && bound_valid && earlier(head_time, bound)));
          assert (!valid || bound_valid);
          assert (!stream_closed[OUTPUT] || !valid);
        end
      end

      // release rule, restated on offsets
      wire load = !valid || stream_ready[OUTPUT];
      wire left_not_after = at_or_before(left_effective, right_effective);
      wire right_before = strictly_before(right_effective, left_effective);
      wire left_allowed = stream_valid[LEFT] &&
          (stream_closed[RIGHT] || (stream_present[RIGHT] && left_not_after));
      wire right_allowed = stream_valid[RIGHT] &&
          (stream_closed[LEFT] || (stream_present[LEFT] && right_before));

      always @* begin
        if (rst_n) begin
          assert (stream_ready[LEFT] == (load && left_allowed));
          assert (stream_ready[RIGHT] == (load && right_allowed));
        end
      end

      // A node holds nothing in IDLE, and from the cycle after the first
      // IDLE cycle it shows no bound and is not closed. That covers the first
      // cycle of the next run too.
      always @* begin
        if (rst_n) begin
          assert (!idle_reg || !valid);
          assert (!idle_last_reg || (!valid && !bound_valid && !stream_closed[OUTPUT]));
        end
      end

      // Inductive strengthening. In the first IDLE cycle a node still shows
      // what it had when the run ended, against sides that have gone quiet.
      always @* begin
        if (rst_n && !idle_first) begin
          assert (!valid || in_window(head_time));
          assert (!valid || (head_lane >= FIRST_LANE && head_lane <= LAST_LANE));
          assert (!bound_valid || in_window(bound));
          assert (!bound_seen_reg[node] || (bound_valid && in_window(last_bound)));
          assert (!stream_closed[OUTPUT] || (stream_closed[LEFT] && stream_closed[RIGHT]));
          assert (!bound_valid || ((stream_closed[LEFT] || stream_present[LEFT]) &&
                                   (stream_closed[RIGHT] || stream_present[RIGHT])));
          assert (!(bound_valid && stream_open[LEFT]) || at_or_before(bound, left_effective));
          assert (!(bound_valid && stream_open[RIGHT]) || at_or_before(bound, right_effective));
          assert (!valid || at_or_before(bound, head_time));
          assert (!valid || bound == head_time);
          assert (!(valid && stream_open[LEFT]) || at_or_before(head_time, left_effective));
          assert (!(valid && stream_open[RIGHT]) || at_or_before(head_time, right_effective));
          assert (!(valid && head_lane >= RIGHT_LANE && stream_open[LEFT]) || head_before_left);
        end
      end
    end
  endgenerate

  // reachability
  reg [3:0] fire_count_reg;
  reg wrapped_reg;
  reg tie_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fire_count_reg <= 4'd0;
      wrapped_reg    <= 1'b0;
      tie_reg        <= 1'b0;
    end else if (output_fire) begin
      if (fire_count_reg != 4'hf) fire_count_reg <= fire_count_reg + 1'b1;
      if (output_seen_reg && output_time < output_time_reg) wrapped_reg <= 1'b1;
      if (output_seen_reg && output_time == output_time_reg && output_lane != output_lane_reg)
        tie_reg <= 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      cover (fire_count_reg >= 4'd6);
      cover (wrapped_reg && tie_reg);
      cover (stream_closed[ROOT] && fire_count_reg >= 4'd3);
      cover (restarted_reg && output_fire && output_seen_reg);
    end
  end

endmodule
