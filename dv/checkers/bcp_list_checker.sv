`include "bcp_defs.vh"

module bcp_list_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`BCP_RUN_STATE_W-1:0] run_state,
    input logic [`BCP_RUN_STATE_W-1:0] previous_state,
    input logic [     `BCP_ADDR_W-1:0] list_base,
    input logic [     `BCP_ADDR_W-1:0] list_size,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [     `BCP_ADDR_W-1:0] m_axi_awaddr,
    input logic [                 7:0] m_axi_awlen,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic [     `BCP_DATA_W-1:0] m_axi_wdata,
    input logic                        m_axi_wlast,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic [                 6:0] fifo_count,
    input logic                        fifo_write,
    input logic                        ram_read,
    input logic [                 6:0] read_pointer,
    input logic [                 6:0] write_pointer,
    input logic [                 2:0] prefetch_count,
    input logic                        prefetch_push,
    input logic [                28:0] size_words,
    input logic [                28:0] issue_sum,
    input logic [                28:0] head_sum,
    input logic [                28:0] issue_pointer,
    input logic [                28:0] head_pointer,
    input logic                        marker_pending,
    input logic [                 2:0] burst_count
);

  localparam int FIFO_DEPTH = 64;
  localparam int PREFETCH_DEPTH = 4;
  localparam int BURSTS_MAX = 4;
  localparam int BOUNDARY = 128;

  logic                   aw_handshake;
  logic                   w_handshake;
  logic                   b_handshake;
  logic [            8:0] burst_bytes;
  logic [`BCP_ADDR_W-1:0] ring_offset;

  assign aw_handshake = m_axi_awvalid && m_axi_awready;
  assign w_handshake  = m_axi_wvalid && m_axi_wready;
  assign b_handshake  = m_axi_bvalid && m_axi_bready;
  assign burst_bytes  = ({1'b0, m_axi_awlen} + 9'd1) << 3;
  assign ring_offset  = m_axi_awaddr - list_base;

  // Bursts are recorded when their AW first appears, because the writer may
  // send W beats of a burst while its AW waits for ready.
  logic       aw_held;
  logic [3:0] presented_length [0:7];
  logic [3:0] presented_count;
  logic [3:0] data_count;
  logic [3:0] beat;
  logic [3:0] accepted_count;
  logic [3:0] response_count;

  logic       aw_new;
  logic       data_burst_known;
  logic [3:0] data_length;
  logic [3:0] bursts_in_flight;
  logic [3:0] bursts_written;
  logic [3:0] bursts_presented;

  assign aw_new = m_axi_awvalid && !aw_held;
  assign data_burst_known = (presented_count != data_count) || aw_new;
  assign bursts_in_flight = accepted_count - response_count;
  assign bursts_written = data_count - response_count;
  assign bursts_presented = presented_count - response_count;

  assign data_length = (presented_count != data_count) ? presented_length[data_count[2:0]] :
      m_axi_awlen[3:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held         <= 1'b0;
      presented_count <= 4'd0;
      data_count      <= 4'd0;
      beat            <= 4'd0;
      accepted_count  <= 4'd0;
      response_count  <= 4'd0;
    end else begin
      aw_held <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        presented_length[presented_count[2:0]] <= m_axi_awlen[3:0];
        presented_count <= presented_count + 4'd1;
      end
      if (w_handshake) begin
        if (m_axi_wlast) begin
          data_count <= data_count + 4'd1;
          beat       <= 4'd0;
        end else begin
          beat <= beat + 4'd1;
        end
      end
      if (aw_handshake) accepted_count <= accepted_count + 4'd1;
      if (b_handshake) response_count <= response_count + 4'd1;
    end
  end

  // address channel
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));

  aw_length :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'd16);

  aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0);

  aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {2'b00, m_axi_awaddr[6:0]} + burst_bytes <= BOUNDARY);

  aw_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr >= list_base && ring_offset < list_size &&
      ring_offset + {23'd0, burst_bytes} <= list_size);

  // write data
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));

  w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> data_burst_known);

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_handshake |-> m_axi_wlast == (beat == data_length));

  // word fifo and prefetch
  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_DEPTH);

  fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write |-> fifo_count < FIFO_DEPTH);

  fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) w_handshake |-> fifo_count != 7'd0);

  ram_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> read_pointer != write_pointer);

  prefetch_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_push |-> prefetch_count < PREFETCH_DEPTH);

  // A burst ends at LIST_SIZE at the most, so the pointers wrap only by
  // reaching it exactly.
  issue_end_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) aw_handshake |-> issue_sum <= size_words)
  else
    $error(
        "burst from word %0d ends at %0d, past the ring of %0d",
        issue_pointer,
        issue_sum,
        size_words
    );

  head_end_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) b_handshake |-> head_sum <= size_words)
  else $error("head %0d advances to %0d, past the ring of %0d", head_pointer, head_sum, size_words);

  // bursts in flight
  bursts_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_in_flight <= BURSTS_MAX);

  presented_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_presented <= BURSTS_MAX);

  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> bursts_in_flight != 4'd0 && bursts_written != 4'd0);

  // A drain may end only once every word taken in the run has reached the
  // ring, because the FIFO is emptied in IDLE and a word left there is lost.
  drain_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_state == `BCP_STATE_IDLE && previous_state != `BCP_STATE_IDLE |->
      fifo_count == 7'd0 && !marker_pending && burst_count == 3'd0)
  else
    $error(
        "run ends with %0d words in the fifo, marker pending %0b, %0d bursts in flight",
        fifo_count,
        marker_pending,
        burst_count
    );

endmodule

bind bcp_list bcp_list_checker list_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .run_state     (run_state),
    .previous_state(run_state_reg),
    .list_base     (list_base),
    .list_size     (list_size),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .fifo_count    (fifo_count),
    .fifo_write    (fifo_write),
    .ram_read      (ram_read),
    .read_pointer  (read_pointer_reg),
    .write_pointer (write_pointer_reg),
    .prefetch_count(prefetch_count),
    .prefetch_push (prefetch_push),
    .size_words    (size_words),
    .issue_sum     (issue_sum),
    .head_sum      (head_sum),
    .issue_pointer (issue_pointer_reg),
    .head_pointer  (head_reg),
    .marker_pending(marker_pending_reg),
    .burst_count   (bursts_in_flight)
);
