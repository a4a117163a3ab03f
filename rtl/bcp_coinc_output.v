`include "bcp_defs.vh"

module bcp_coinc_output (
    input                      clk,
    input                      rst_n,
    input                      clear,
    input  [   `BCP_WIN_W-1:0] coinc_win,
    input  [  `BCP_TIME_W-1:0] delay_time,
    input                      seed_valid,
    input  [`BCP_COARSE_W-1:0] seed_coarse,
    input  [              3:0] gate_in,
    input                      bound_valid,
    input  [  `BCP_TIME_W-1:0] bound,
    input                      closed,
    input                      closed_late,
    input                      input_held,
    input                      prompt_present,
    input  [  `BCP_TIME_W-1:0] prompt_time,
    input                      delay_empty,
    input  [  `BCP_TIME_W-1:0] search_key,
    input                      prompt_result_valid,
    input                      prompt_result_ready,
    input  [  `BCP_TIME_W-1:0] prompt_result_key,
    input  [ `BCP_GXTAL_W-1:0] prompt_result_gxtal,
    input  [`BCP_ENERGY_W-1:0] prompt_result_energy,
    input  [ `BCP_GXTAL_W-1:0] prompt_follower_gxtal,
    input  [`BCP_ENERGY_W-1:0] prompt_follower_energy,
    input  [    `BCP_DT_W-1:0] prompt_follower_time,
    input                      delayed_result_valid,
    input                      delayed_result_ready,
    input  [  `BCP_TIME_W-1:0] delayed_result_key,
    input  [ `BCP_GXTAL_W-1:0] delayed_result_gxtal,
    input  [`BCP_ENERGY_W-1:0] delayed_result_energy,
    input  [ `BCP_GXTAL_W-1:0] delayed_follower_gxtal,
    input  [`BCP_ENERGY_W-1:0] delayed_follower_energy,
    input  [    `BCP_DT_W-1:0] delayed_follower_time,
    output                     prompt_take,
    output                     delayed_take,
    output                     mark_take,
    output [  `BCP_TIME_W-1:0] mark_key,
    output                     mark_due,
    output                     gate_pending,
    output                     m_valid,
    output [  `BCP_WORD_W-1:0] m_token,
    input                      m_ready
);

  localparam TIME_W = `BCP_TIME_W;
  localparam GXTAL_W = `BCP_GXTAL_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam WORD_W = `BCP_WORD_W;
  localparam COARSE_W = `BCP_COARSE_W;
  localparam FINE_W = `BCP_FINE_W;
  localparam DT_W = `BCP_DT_W;
  localparam ABSOLUTE_W = COARSE_W + FINE_W;
  localparam GATES = 4;
  localparam [COARSE_W-1:0] MARK_PERIOD = `BCP_MARK_PERIOD;

  function earlier;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    reg [TIME_W-1:0] distance;
    begin
      distance = second - first;
      earlier  = (distance != {TIME_W{1'b0}}) && !distance[TIME_W-1];
    end
  endfunction

  // list word of a pair, crystals in list order
  function [WORD_W-1:0] event_word;
    input delayed;
    input [GXTAL_W-1:0] opener_gxtal;
    input [ENERGY_W-1:0] opener_energy;
    input [DT_W-1:0] opener_time;
    input [GXTAL_W-1:0] follower_gxtal;
    input [ENERGY_W-1:0] follower_energy;
    input [DT_W-1:0] follower_time;
    reg [DT_W-1:0] dt;
    begin
      if (opener_gxtal < follower_gxtal) begin
        dt = follower_time - opener_time;
        event_word = {
          1'b0, delayed, opener_gxtal, follower_gxtal, dt, opener_energy, follower_energy
        };
      end else begin
        dt = opener_time - follower_time;
        event_word = {
          1'b0, delayed, follower_gxtal, opener_gxtal, dt, follower_energy, opener_energy
        };
      end
    end
  endfunction

  wire [WORD_W-1:0] prompt_word;
  wire [WORD_W-1:0] delayed_word;

  assign prompt_word = event_word(
      1'b0,
      prompt_result_gxtal,
      prompt_result_energy,
      prompt_result_key[DT_W-1:0],
      prompt_follower_gxtal,
      prompt_follower_energy,
      prompt_follower_time
  );
  assign delayed_word = event_word(
      1'b1,
      delayed_result_gxtal,
      delayed_result_energy,
      delayed_result_key[DT_W-1:0],
      delayed_follower_gxtal,
      delayed_follower_energy,
      delayed_follower_time
  );

  // seed, unwrapped stream time and marks
  reg                   seeded_reg;
  reg                   bound_seen_reg;
  reg  [ABSOLUTE_W-1:0] unwrapped_reg;
  reg  [    TIME_W-1:0] unwrapped_reference_reg;
  reg  [  COARSE_W-1:0] next_mark_reg;
  wire [    TIME_W-1:0] bound_step;
  wire [ABSOLUTE_W-1:0] mark_lead;
  wire                  mark_alive;
  wire [    WORD_W-1:0] mark_word;

  assign bound_step = bound - unwrapped_reference_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      seeded_reg     <= 1'b0;
      bound_seen_reg <= 1'b0;
    end else if (seed_valid) begin
      seeded_reg <= 1'b1;
    end else if (seeded_reg && bound_valid) begin
      bound_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (seed_valid) begin
      unwrapped_reg           <= {seed_coarse, {FINE_W{1'b0}}};
      unwrapped_reference_reg <= {seed_coarse[TIME_W-FINE_W-1:0], {FINE_W{1'b0}}};
    end else if (seeded_reg && bound_valid) begin
      unwrapped_reg <= unwrapped_reg + {{(ABSOLUTE_W - TIME_W) {bound_step[TIME_W-1]}}, bound_step};
      unwrapped_reference_reg <= bound;
    end
  end

  always @(posedge clk) begin
    if (seed_valid) next_mark_reg <= seed_coarse;
    else if (mark_take) next_mark_reg <= next_mark_reg + MARK_PERIOD;
  end

  assign mark_lead = unwrapped_reg - {next_mark_reg, {FINE_W{1'b0}}};
  assign mark_key = {next_mark_reg[TIME_W-FINE_W-1:0], {FINE_W{1'b0}}};
  assign mark_word = {`BCP_TYPE_MARK, {(WORD_W - 3 - COARSE_W) {1'b0}}, next_mark_reg};

  // A full buffer with a single waiting also makes the mark due. Otherwise
  // more than 16 singles within W of a mark key would wait for a bound that
  // cannot rise while the input is held.
  assign mark_due = seeded_reg && bound_seen_reg &&
      ((!mark_lead[ABSOLUTE_W-1] && ((|mark_lead[ABSOLUTE_W-2:WIN_W]) ||
                                     (mark_lead[WIN_W-1:0] > coinc_win))) ||
       input_held);

  // after the stream closes, a mark that is not due never will be
  assign mark_alive = seeded_reg && !(closed_late && !mark_due);

  // gate words
  wire              gate_valid;
  wire [WORD_W-1:0] gate_word;
  wire              gate_take;

  bcp_coinc_gate #(
      .INPUTS(GATES)
  ) gates (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .gate_in     (gate_in),
      .time_valid  (bound_seen_reg || (closed_late && seeded_reg)),
      .coarse_time (unwrapped_reg[ABSOLUTE_W-1:FINE_W]),
      .drop_untimed(closed_late && !seeded_reg),
      .take        (gate_take),
      .word_valid  (gate_valid),
      .word        (gate_word),
      .pending     (gate_pending)
  );

  // Lower bounds on the next key of each side. A side that can still produce
  // a key below the candidate's holds it back.
  wire              prompt_side_open;
  wire              prompt_side_known;
  wire [TIME_W-1:0] prompt_side_key;
  wire              delayed_side_open;
  wire              delayed_side_known;
  wire [TIME_W-1:0] delayed_side_key;
  wire              mark_go;
  wire              delayed_go;
  wire              prompt_go;
  wire              output_free;
  wire              load;
  reg               m_valid_reg;
  reg  [WORD_W-1:0] m_token_reg;

  assign prompt_side_open = prompt_result_valid || prompt_present || !closed;
  assign prompt_side_known = prompt_result_valid || prompt_present || bound_valid;
  assign prompt_side_key = prompt_result_valid ? prompt_result_key :
      prompt_present ? prompt_time : bound;

  assign delayed_side_open = delayed_result_valid || !delay_empty || !closed;
  assign delayed_side_known = delayed_result_valid || !delay_empty || bound_valid;
  assign delayed_side_key = delayed_result_valid ? delayed_result_key :
      !delay_empty ? search_key : bound + delay_time;

  assign mark_go = mark_due && !(prompt_side_open && (!prompt_side_known || earlier(
      prompt_side_key, mark_key
  ))) && !(delayed_side_open && (!delayed_side_known || earlier(
      delayed_side_key, mark_key
  )));

  assign delayed_go = delayed_result_ready && (!mark_alive || earlier(
      delayed_result_key, mark_key
  )) && !(prompt_side_open && (!prompt_side_known || earlier(
      prompt_side_key, delayed_result_key
  )));

  assign prompt_go = prompt_result_ready && (!mark_alive || earlier(
      prompt_result_key, mark_key
  )) && !(delayed_side_open && (!delayed_side_known || !earlier(
      prompt_result_key, delayed_side_key
  )));

  // output register, gate words first
  assign output_free = !m_valid_reg || m_ready;
  assign load = output_free && (gate_valid || mark_go || delayed_go || prompt_go);
  assign gate_take = output_free && gate_valid;
  assign mark_take = output_free && !gate_valid && mark_go;
  assign delayed_take = output_free && !gate_valid && !mark_go && delayed_go;
  assign prompt_take = output_free && !gate_valid && !mark_go && !delayed_go && prompt_go;

  always @(posedge clk) begin
    if (!rst_n || clear) m_valid_reg <= 1'b0;
    else if (output_free) m_valid_reg <= load;
  end

  always @(posedge clk) begin
    if (gate_take) m_token_reg <= gate_word;
    else if (mark_take) m_token_reg <= mark_word;
    else if (delayed_take) m_token_reg <= delayed_word;
    else if (prompt_take) m_token_reg <= prompt_word;
  end

  assign m_valid = m_valid_reg;
  assign m_token = m_token_reg;

endmodule
