`include "bcp_defs.vh"

module tb_bcp_ingress;

  parameter int ROUNDS = 24;
  parameter int TRAFFIC_ROUNDS = 4;

  localparam int LINKS = 4;
  localparam int TIMER_W = `BCP_TIMEOUT_W;
  localparam int SINGLE_W = `BCP_MERGE_SINGLE_W;
  localparam int MERGE_TIME_W = `BCP_MERGE_TIME_W;
  localparam int STATE_W = `BCP_RUN_STATE_W;
  localparam int DISORDER = `BCP_DISORDER;

  logic                          clk;
  logic                          rst_n;
  logic [          64*LINKS-1:0] s_axis_tdata;
  logic [           8*LINKS-1:0] s_axis_tuser;
  logic [             LINKS-1:0] s_axis_tvalid;
  logic [             LINKS-1:0] s_axis_tready;
  logic [           STATE_W-1:0] run_state;
  logic [             LINKS-1:0] module_en;
  logic [           TIMER_W-1:0] link_timeout;
  logic                          us_tick;
  logic [       `BCP_TIME_W-1:0] run_clock;
  logic                          run_clock_valid;
  logic                          seed_turn;
  logic [             LINKS-1:0] seed_link;
  logic [             LINKS-1:0] m_valid;
  logic [    LINKS*SINGLE_W-1:0] m_single;
  logic [             LINKS-1:0] m_ready;
  logic [LINKS*MERGE_TIME_W-1:0] m_bound;
  logic [             LINKS-1:0] m_bound_valid;
  logic [             LINKS-1:0] m_closed;
  logic                          single_in;
  logic                          drop;
  logic                          overflow;
  logic                          link_error;
  logic [                   1:0] event_link;
  logic [             LINKS-1:0] timeout;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bcp_ingress dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .run_state      ({LINKS{run_state}}),
      .module_en      (module_en),
      .link_timeout   (link_timeout),
      .us_tick        (us_tick),
      .run_clock      (run_clock),
      .run_clock_valid(run_clock_valid),
      .seed_turn      (seed_turn),
      .seed_link      (seed_link),
      .m_valid        (m_valid),
      .m_single       (m_single),
      .m_ready        (m_ready),
      .m_bound        (m_bound),
      .m_bound_valid  (m_bound_valid),
      .m_closed       (m_closed),
      .single_in      (single_in),
      .drop           (drop),
      .overflow       (overflow),
      .link_error     (link_error),
      .event_link     (event_link),
      .timeout        (timeout)
  );

  int ticks;
  int timeouts[LINKS];
  int ticks_at_timeout[LINKS];
  int singles_taken[LINKS];
  int singles_counted[LINKS];
  int drops[LINKS];
  int errors_taken[LINKS];
  int errors_counted[LINKS];
  int pops[LINKS];
  int overflows;
  bit ready_random;
  bit clear_counts;
  bit clock_load;
  logic [`BCP_TIME_W-1:0] clock_start;

  // transfers, events and pops as the group's neighbours see them
  always @(posedge clk) begin
    if (clear_counts) begin
      ticks <= 0;
      overflows <= 0;
      for (int link = 0; link < LINKS; link++) begin
        timeouts[link] <= 0;
        singles_taken[link] <= 0;
        singles_counted[link] <= 0;
        drops[link] <= 0;
        errors_taken[link] <= 0;
        errors_counted[link] <= 0;
        pops[link] <= 0;
      end
    end else begin
      if (us_tick) ticks <= ticks + 1;
      for (int link = 0; link < LINKS; link++) begin
        if (timeout[link]) begin
          timeouts[link] <= timeouts[link] + 1;
          ticks_at_timeout[link] <= ticks;
        end
        if (rst_n && s_axis_tvalid[link] && s_axis_tready[link] && run_state == `BCP_STATE_RUNNING &&
          module_en[link]) begin
          if (s_axis_tuser[8*link+6+:2] == 2'b00) singles_taken[link] <= singles_taken[link] + 1;
          if (s_axis_tuser[8*link+7]) errors_taken[link] <= errors_taken[link] + 1;
        end
        if (m_valid[link] && m_ready[link]) pops[link] <= pops[link] + 1;
      end
      if (single_in) singles_counted[event_link] <= singles_counted[event_link] + 1;
      if (drop) drops[event_link] <= drops[event_link] + 1;
      if (link_error) errors_counted[event_link] <= errors_counted[event_link] + 1;
      if (overflow) overflows <= overflows + 1;
    end
    run_clock <= clock_load ? clock_start : run_clock + 32'd1024;
  end

  // merge leaves, ready only with a head as the merge does
  always @(negedge clk) begin
    for (int link = 0; link < LINKS; link++)
    m_ready[link] = m_valid[link] && (!ready_random || $urandom_range(3, 0) != 0);
  end

  // One link model each. Singles come at most DISORDER out of order and a
  // heartbeat now and then promises the time of the oldest single still to
  // come. A few link errors and long pauses are mixed in.
  for (genvar link = 0; link < LINKS; link++) begin : g_source
    longint unsigned now;
    longint unsigned promised;

    task automatic send(logic [71:0] word);
      s_axis_tdata[64*link+:64] = word[63:0];
      s_axis_tuser[8*link+:8] = word[71:64];
      s_axis_tvalid[link] = 1'b1;
      do @(posedge clk); while (!s_axis_tready[link]);
      #1;
      s_axis_tvalid[link] = 1'b0;
      s_axis_tdata[64*link+:64] = 64'hx;
    endtask

    task automatic run_source(longint unsigned start, int words);
      now = start;
      promised = start;
      for (int word = 0; word < words; word++) begin
        int choice;
        longint unsigned time_value;
        choice = $urandom_range(99, 0);
        now += 64'($urandom_range(3000, 0));
        if (choice < 10) begin
          send({2'b01, 20'h0, 50'(now - DISORDER)});
        end else if (choice < 12) begin
          send({2'b10, 70'($urandom)});
        end else begin
          time_value = now - 64'($urandom_range(DISORDER, 0));
          send({2'b00, 12'($urandom), 8'($urandom), 50'(time_value)});
        end
        if (choice == 50) repeat ($urandom_range(40, 1)) @(posedge clk);
      end
    endtask
  end

  // A silent link must time out after exactly link_timeout ticks, counted
  // from reset release or from the run start, whichever came last. A link
  // that offers a link error word in every cycle is taken in every second
  // cycle and must time out alike.
  task automatic silent_round(bit from_reset, int limit, bit errors);
    if (from_reset) begin
      rst_n = 1'b0;
      run_state = `BCP_STATE_RUNNING;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      run_state = `BCP_STATE_IDLE;
      repeat ($urandom_range(6, 2)) @(negedge clk);
      run_state = `BCP_STATE_RUNNING;
    end
    link_timeout = TIMER_W'(limit);
    s_axis_tuser[7:6] = 2'b10;
    s_axis_tvalid[0] = errors;
    clear_counts = 1'b1;
    @(negedge clk);
    clear_counts = 1'b0;

    while (timeouts[0] == 0 && ticks <= limit + 2) begin
      us_tick = 1'b1;
      @(negedge clk);
      us_tick = 1'b0;
      repeat ($urandom_range(6, 2)) @(negedge clk);
    end
    if (errors) begin
      do @(posedge clk); while (!s_axis_tready[0]);
      #1;
    end
    s_axis_tvalid[0] = 1'b0;
    s_axis_tuser[7:6] = 2'b00;

    for (int link = 0; link < LINKS; link++) begin
      if (timeouts[link] != 1)
        $fatal(
            1,
            "link %0d: %0d timeouts after %0d ticks, limit %0d",
            link,
            timeouts[link],
            ticks,
            limit
        );
      if (ticks_at_timeout[link] != limit)
        $fatal(
            1,
            "link %0d: timeout after %0d ticks, limit %0d, %s",
            link,
            ticks_at_timeout[link],
            limit,
            from_reset ? "from reset" : "from run start"
        );
      if (!m_closed[link]) $fatal(1, "link %0d: timed-out lane not closed", link);
    end
  endtask

  // Four links at full rate against a merge that stalls at random. Every
  // single taken must be counted once, and leave the lane or be dropped.
  task automatic traffic_round(int round);
    longint unsigned start;
    rst_n = 1'b0;
    run_state = `BCP_STATE_IDLE;
    run_clock_valid = 1'b0;
    module_en = round == 3 ? 4'b1011 : 4'b1111;
    link_timeout = '0;
    ready_random = round != 0;
    clear_counts = 1'b1;
    repeat (3) @(negedge clk);
    clear_counts = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    run_state = `BCP_STATE_RUNNING;
    start = 64'h3_0000_0000 + 64'($urandom);
    repeat (2) @(negedge clk);
    clock_start = 32'(start);
    clock_load  = 1'b1;
    @(negedge clk);
    clock_load = 1'b0;
    run_clock_valid = 1'b1;

    fork
      g_source[0].run_source(start, 400);
      g_source[1].run_source(start + 2000, 400);
      g_source[2].run_source(start + 4000, 400);
      g_source[3].run_source(start + 100, 400);
    join

    run_state = `BCP_STATE_DRAINING;
    repeat (200) @(negedge clk);
    if (m_closed != 4'b1111) $fatal(1, "lanes not closed after the drain: %b", m_closed);
    run_state = `BCP_STATE_IDLE;
    @(negedge clk);

    for (int link = 0; link < LINKS; link++) begin
      if (!module_en[link]) begin
        if (singles_counted[link] != 0) $fatal(1, "disabled link %0d counted singles", link);
        continue;
      end
      if (singles_counted[link] != singles_taken[link])
        $fatal(
            1,
            "link %0d: %0d singles taken, %0d counted",
            link,
            singles_taken[link],
            singles_counted[link]
        );
      if (pops[link] + drops[link] != singles_counted[link])
        $fatal(
            1,
            "link %0d: %0d released and %0d dropped of %0d singles",
            link,
            pops[link],
            drops[link],
            singles_counted[link]
        );
      if (errors_counted[link] != errors_taken[link])
        $fatal(
            1,
            "link %0d: %0d link errors taken, %0d flagged",
            link,
            errors_taken[link],
            errors_counted[link]
        );
    end
    $display("traffic round %0d: singles %0d %0d %0d %0d, drops %0d, overflows %0d", round,
             singles_counted[0], singles_counted[1], singles_counted[2], singles_counted[3],
             drops[0] + drops[1] + drops[2] + drops[3], overflows);
  endtask

  initial begin
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_ingress";
    process::self().srandom(seed);

    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tvalid = '0;
    module_en = '1;
    us_tick = 1'b0;
    clock_start = '0;
    clock_load = 1'b1;
    clear_counts = 1'b0;
    run_clock_valid = 1'b0;
    seed_turn = 1'b0;
    seed_link = '0;
    link_timeout = '0;
    ready_random = 1'b0;

    for (int round = 0; round < ROUNDS; round++)
    silent_round(round % 2 == 0, $urandom_range(round < 4 ? 3 : 127, 1), round % 4 >= 2);

    for (int round = 0; round < TRAFFIC_ROUNDS; round++) traffic_round(round);

    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
