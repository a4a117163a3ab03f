module bcp_skid_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // The model holds four entries although the slice holds two, so an extra
  // accepted transfer shows up as an occupancy above two.
  localparam int MODEL_DEPTH = 4;
  localparam int POINTER_W = 2;
  localparam int OCCUPANCY_W = 3;
  localparam logic [OCCUPANCY_W-1:0] SLICE_DEPTH = 3'd2;

  logic                   push;
  logic                   pull;
  logic [      WIDTH-1:0] model_reg         [0:MODEL_DEPTH-1];
  logic [  POINTER_W-1:0] write_pointer_reg;
  logic [  POINTER_W-1:0] read_pointer_reg;
  logic [OCCUPANCY_W-1:0] occupancy_reg;

  assign push = s_valid && s_ready;
  assign pull = m_valid && m_ready;

  // reference queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= '0;
      read_pointer_reg  <= '0;
      occupancy_reg     <= '0;
    end else begin
      if (push) write_pointer_reg <= write_pointer_reg + 1'b1;
      if (pull) read_pointer_reg <= read_pointer_reg + 1'b1;
      if (push && !pull) occupancy_reg <= occupancy_reg + 1'b1;
      if (!push && pull) occupancy_reg <= occupancy_reg - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) model_reg[write_pointer_reg] <= s_data;
  end

  // occupancy
  occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_reg <= SLICE_DEPTH);

  valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (occupancy_reg != '0));

  // throughput
  ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (occupancy_reg < SLICE_DEPTH));

  // data and order
  head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_data == model_reg[read_pointer_reg]);

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

endmodule

bind bcp_skid bcp_skid_checker #(
    .WIDTH(WIDTH)
) checks (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
