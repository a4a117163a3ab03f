module bcp_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic push;
  logic pull;

  assign push = s_valid && s_ready;
  assign pull = m_valid && m_ready;

  // occupancy
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (count != COUNT_W'(DEPTH)));

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (count != '0));

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && push && !pull |=> count == $past(
      count
  ) + 1'b1);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && pull && !push |=> count == $past(
      count
  ) - 1'b1);

  count_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && (push == pull) |=> count == $past(
      count
  ));

  cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

  // a stalled head stays put
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

endmodule

bind bcp_fifo bcp_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) checks (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
