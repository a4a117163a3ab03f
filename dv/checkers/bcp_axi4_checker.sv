module bcp_axi4_checker #(
    parameter int LIST_BURSTS = 4,
    parameter int HIST_WRITES = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 3:0] bid,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [ 3:0] arid,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic        arvalid,
    input logic        arready,
    input logic [ 3:0] rid,
    input logic [63:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready
);

  logic [12:0] aw_end;

  assign aw_end = {1'b0, awaddr[11:0]} + {2'b0, awlen + 8'd1, 3'b0};

  // reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready);

  // master handshakes
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid);

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid);

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  // fixed fields
  aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awsize == 3'd3 && awburst == 2'd1 && awlen <= 8'd15 && awaddr[2:0] == 3'd0 &&
      awid <= 4'd1);

  hist_write_single :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && awid == 4'd1 |-> awlen == 8'd0);

  aw_inside_4k :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_end <= 13'd4096);

  w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 8'hFF);

  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == 4'd1 && arlen == 8'd0 && arsize == 3'd3 && arburst == 2'd1 &&
      araddr[2:0] == 3'd0);

  // slave handshakes
  b_held :
  assume property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid);

  b_stable :
  assume property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}));

  r_held :
  assume property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid);

  r_stable :
  assume property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ));

  // W bursts pair with AW requests in order, and a W burst may start before
  // its AW. aw_lens holds AWs without their W burst, w_counts W bursts
  // without their AW; at most one of them is non-empty.
  int aw_lens[$];
  int w_counts[$];
  int beats;
  int writes_open[16];
  int reads_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_counts.delete();
      beats = 0;
      foreach (writes_open[i]) writes_open[i] = 0;
      reads_open = 0;
    end else begin
      if (awvalid && awready) begin
        writes_open[awid]++;
        if (w_counts.size() != 0) begin
          w_beats_match_awlen :
          assert (w_counts[0] == int'(awlen) + 1)
          else $error("W burst of %0d beats for AWLEN %0d", w_counts[0], awlen);
          void'(w_counts.pop_front());
        end else aw_lens.push_back(int'(awlen));
      end

      if (wvalid && wready) begin
        beats++;
        if (w_counts.size() == 0 && aw_lens.size() != 0) begin
          wlast_on_last_beat :
          assert (wlast == (beats == aw_lens[0] + 1))
          else $error("beat %0d of a burst with AWLEN %0d has WLAST %0d", beats, aw_lens[0], wlast);
        end
        if (wlast) begin
          if (w_counts.size() == 0 && aw_lens.size() != 0) void'(aw_lens.pop_front());
          else w_counts.push_back(beats);
          beats = 0;
        end
      end

      if (bvalid && bready) begin
        b_for_open_write :
        assume (writes_open[bid] > 0)
        else $error("B response with BID %0d and no write open", bid);
        writes_open[bid]--;
      end

      if (arvalid && arready) reads_open++;
      if (rvalid && rready) begin
        r_for_open_read :
        assume (reads_open > 0)
        else $error("R beat with no read open");
        reads_open--;
      end

      list_bursts_in_flight :
      assert (writes_open[0] <= LIST_BURSTS)
      else $error("%0d list bursts in flight", writes_open[0]);

      hist_writes_in_flight :
      assert (writes_open[1] <= HIST_WRITES)
      else $error("%0d histogram writes in flight", writes_open[1]);
    end
  end

endmodule
