`include "bcp_defs.vh"

module bcp_coinc_window (
    input  [`BCP_POLICY_W-1:0] policy,
    input                      bound_passed,
    input  [              8:0] examined_present,
    input  [              8:0] examined_in_range,
    input  [              7:0] examined_good,
    input  [              7:0] examined_repeat,
    input  [             63:0] examined_beats,
    output                     complete,
    output [              7:0] emit_mask,
    output                     multiple,
    output                     truncated
);

  localparam EXAMINED = 8;

  wire    [EXAMINED-1:0] followers;
  wire    [EXAMINED-1:0] good_followers;
  wire    [EXAMINED-1:0] beyond;
  wire    [EXAMINED-1:0] seen_before;
  wire                   several;
  reg     [EXAMINED-1:0] richest;
  reg     [EXAMINED-1:0] policy_mask;
  integer                position;
  integer                rival;

  assign followers = examined_present[EXAMINED-1:0] & examined_in_range[EXAMINED-1:0] &
      ~examined_repeat;
  assign good_followers = followers & examined_good;
  assign beyond = examined_present[EXAMINED-1:0] & ~examined_in_range[EXAMINED-1:0];
  assign truncated = examined_present[EXAMINED] & examined_in_range[EXAMINED];
  assign complete = bound_passed | examined_present[EXAMINED] | (|beyond);

  // two or more followers
  genvar slot;
  generate
    for (slot = 0; slot < EXAMINED; slot = slot + 1) begin : g_seen
      if (slot == 0) begin : g_first
        assign seen_before[slot] = 1'b0;
      end else begin : g_later
        assign seen_before[slot] = |followers[slot-1:0];
      end
    end
  endgenerate

  assign several  = |(followers & seen_before);
  assign multiple = several | truncated;

  // Bit i*8+j of the beats matrix is set when follower i wins against j. The
  // caller breaks ties towards the earlier follower.
  always @* begin
    for (position = 0; position < EXAMINED; position = position + 1) begin
      richest[position] = good_followers[position];
      for (rival = 0; rival < EXAMINED; rival = rival + 1) begin
        if (rival != position && good_followers[rival] && !examined_beats[position*EXAMINED+rival])
          richest[position] = 1'b0;
      end
    end
  end

  // policy outcome
  always @* begin
    case (policy)
      `BCP_POLICY_KILL_MULTIPLES: policy_mask = multiple ? {EXAMINED{1'b0}} : good_followers;
      `BCP_POLICY_MAX_ENERGY:     policy_mask = multiple ? richest : good_followers;
      default:                    policy_mask = good_followers;
    endcase
  end

  assign emit_mask = policy_mask;

endmodule
