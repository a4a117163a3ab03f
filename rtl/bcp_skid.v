module bcp_skid #(
    parameter WIDTH = 32
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg              out_valid_reg;
  reg              out_valid_next;
  reg  [WIDTH-1:0] out_data_reg;
  reg  [WIDTH-1:0] out_data_next;
  reg              spare_valid_reg;
  reg              spare_valid_next;
  reg  [WIDTH-1:0] spare_data_reg;
  reg  [WIDTH-1:0] spare_data_next;
  wire             push;

  assign s_ready = !spare_valid_reg;
  assign push    = s_valid && s_ready;

  // The spare takes the transfer that arrives while the output stalls, so
  // s_ready comes from a flop and the rate stays one a cycle. The spare only
  // fills behind a valid output and drains into it first.
  always @* begin
    out_valid_next   = out_valid_reg;
    out_data_next    = out_data_reg;
    spare_valid_next = spare_valid_reg;
    spare_data_next  = spare_data_reg;

    if (!out_valid_reg || m_ready) begin
      if (spare_valid_reg) begin
        out_valid_next   = 1'b1;
        out_data_next    = spare_data_reg;
        spare_valid_next = 1'b0;
      end else begin
        out_valid_next = push;
        if (push) out_data_next = s_data;
      end
    end else if (push) begin
      spare_valid_next = 1'b1;
      spare_data_next  = s_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      out_valid_reg   <= out_valid_next;
      spare_valid_reg <= spare_valid_next;
    end
  end

  always @(posedge clk) begin
    out_data_reg   <= out_data_next;
    spare_data_reg <= spare_data_next;
  end

  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

endmodule
