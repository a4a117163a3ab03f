`include "bcp_defs.vh"

module tb_bcp_ingress;

  parameter int ROUNDS = 24;

  localparam int TIMER_W = `BCP_TIMEOUT_W;

  logic                           clk;
  logic                           rst_n;
  logic [                   63:0] s_axis_tdata;
  logic [                    7:0] s_axis_tuser;
  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic [   `BCP_RUN_STATE_W-1:0] run_state;
  logic                           module_en;
  logic [            TIMER_W-1:0] link_timeout;
  logic                           us_tick;
  logic [        `BCP_TIME_W-1:0] run_clock;
  logic                           run_clock_valid;
  logic                           m_valid;
  logic [`BCP_MERGE_SINGLE_W-1:0] m_single;
  logic                           m_ready;
  logic [  `BCP_MERGE_TIME_W-1:0] m_bound;
  logic                           m_bound_valid;
  logic                           m_closed;
  logic                           seed_request;
  logic [   `BCP_SEED_TIME_W-1:0] seed_time;
  logic                           single_in;
  logic                           drop;
  logic                           overflow;
  logic                           timeout;
  logic                           link_error;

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
      .run_state      (run_state),
      .module_en      (module_en),
      .link_timeout   (link_timeout),
      .us_tick        (us_tick),
      .run_clock      (run_clock),
      .run_clock_valid(run_clock_valid),
      .m_valid        (m_valid),
      .m_single       (m_single),
      .m_ready        (m_ready),
      .m_bound        (m_bound),
      .m_bound_valid  (m_bound_valid),
      .m_closed       (m_closed),
      .seed_request   (seed_request),
      .seed_time      (seed_time),
      .single_in      (single_in),
      .drop           (drop),
      .overflow       (overflow),
      .timeout        (timeout),
      .link_error     (link_error)
  );

  int ticks;
  int timeouts;
  int ticks_at_timeout;

  always @(posedge clk) begin
    if (us_tick) ticks <= ticks + 1;
    if (timeout) begin
      timeouts <= timeouts + 1;
      ticks_at_timeout <= ticks;
    end
  end

  // A silent link must time out after exactly link_timeout ticks, counted
  // from reset release or from the run start, whichever came last.
  task automatic silent_round(bit from_reset, int limit);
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
    ticks = 0;
    timeouts = 0;

    while (timeouts == 0 && ticks <= limit + 2) begin
      us_tick = 1'b1;
      @(negedge clk);
      us_tick = 1'b0;
      repeat ($urandom_range(6, 2)) @(negedge clk);
    end

    if (timeouts != 1) $fatal(1, "%0d timeouts after %0d ticks, limit %0d", timeouts, ticks, limit);
    if (ticks_at_timeout != limit)
      $fatal(
          1,
          "timeout after %0d ticks, limit %0d, %s",
          ticks_at_timeout,
          limit,
          from_reset ? "from reset" : "from run start"
      );
    if (!m_closed) $fatal(1, "timed-out lane not closed");
  endtask

  initial begin
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "bcp_ingress";
    process::self().srandom(seed);

    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tvalid = 1'b0;
    module_en = 1'b1;
    us_tick = 1'b0;
    run_clock = '0;
    run_clock_valid = 1'b0;
    m_ready = 1'b0;
    link_timeout = '0;

    for (int round = 0; round < ROUNDS; round++)
    silent_round(round % 2 == 0, $urandom_range(round < 4 ? 3 : 127, 1));

    $display("TEST %s PASSED", name);
    $finish;
  end

endmodule
