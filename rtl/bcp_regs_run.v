`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs_run (
    input                                              clk,
    input                                              rst_n,
    input                                              write_accept,
    input      [                  `BCP_APB_ADDR_W-1:0] write_address,
    input      [                       `BCP_IRQ_W-1:0] write_data,
    input      [                      `BCP_ADDR_W-1:0] list_head,
    input      [                      `BCP_ADDR_W-1:0] list_tail,
    input      [                      `BCP_ADDR_W-1:0] list_size,
    input      [                      `BCP_ADDR_W-1:0] list_irq_level,
    input      [                       `BCP_IRQ_W-1:0] irq_en,
    input      [                     `BCP_NUM_MOD-1:0] drop,
    input      [                     `BCP_NUM_MOD-1:0] timeout,
    input      [                     `BCP_NUM_MOD-1:0] link_error,
    input                                              list_lost,
    input                                              bus_error_write,
    input                                              bus_error_read,
    input                                              event_pending,
    input                                              merge_closed,
    input                                              coinc_idle,
    input                                              list_idle,
    input                                              hist_idle,
    input                                              axi_idle,
    output     [                 `BCP_RUN_STATE_W-1:0] run_state,
    output     [    `BCP_NUM_MOD*`BCP_RUN_STATE_W-1:0] lane_run_state,
    output     [`BCP_UNIT_COPIES*`BCP_RUN_STATE_W-1:0] unit_run_state,
    output                                             idle,
    output                                             running,
    output                                             draining,
    output reg                                         run_start,
    output                                             us_tick,
    output                                             done,
    output                                             bus_error,
    output     [                     `BCP_NUM_MOD-1:0] timeout_status,
    output     [                     `BCP_NUM_MOD-1:0] link_error_status,
    output     [                     `BCP_NUM_MOD-1:0] drop_status,
    output     [                       `BCP_IRQ_W-1:0] irq_status,
    output                                             irq
);

  localparam ADDR_W = `BCP_ADDR_W;
  localparam STATE_W = `BCP_RUN_STATE_W;
  localparam LANES = `BCP_NUM_MOD;
  localparam UNITS = `BCP_UNIT_COPIES;
  localparam IRQ_W = `BCP_IRQ_W;
  localparam PRESCALE_W = 6;

  localparam STATE_IDLE = `BCP_STATE_IDLE;
  localparam STATE_RUNNING = `BCP_STATE_RUNNING;
  localparam STATE_DRAINING = `BCP_STATE_DRAINING;

  reg  [              STATE_W-1:0] state_reg;
  reg  [              STATE_W-1:0] state_next;
  reg                              idle_reg;
  reg                              running_reg;
  reg                              draining_reg;
  reg                              drain_end;
  wire                             run_write;
  wire                             units_idle;
  wire                             all_idle_next;
  reg                              all_idle_reg;
  reg                              all_idle_last_reg;
  reg  [           PRESCALE_W-1:0] prescale_reg;
  reg                              us_tick_reg;


  reg                              done_reg;
  reg                              done_next;
  reg                              bus_error_reg;
  reg                              bus_error_next;
  reg  [                LANES-1:0] timeout_status_reg;
  reg  [                LANES-1:0] timeout_status_next;
  reg  [                LANES-1:0] link_error_status_reg;
  reg  [                LANES-1:0] link_error_status_next;
  reg  [                LANES-1:0] drop_status_reg;
  reg  [                LANES-1:0] drop_status_next;
  reg  [                IRQ_W-1:0] irq_status_reg;
  reg  [                IRQ_W-1:0] irq_status_next;
  reg  [                IRQ_W-1:0] irq_set;
  reg  [                IRQ_W-1:0] irq_clear;
  reg                              irq_reg;
  wire [               ADDR_W-1:0] list_fill;
  wire                             list_level_hit;
  reg                              list_level_armed_reg;
  wire                             bus_error_event;
  wire                             lane_event;
  wire [(LANES+UNITS)*STATE_W-1:0] state_copies;
  genvar copy;

  // run state
  assign run_write = write_accept & (write_address == `BCP_REG_RUN);

  always @* begin
    state_next = state_reg;
    run_start  = idle_reg & run_write & write_data[`BCP_RUN_RUN];
    drain_end  = draining_reg & all_idle_reg & all_idle_last_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (run_start) state_next = STATE_RUNNING;
      end
      STATE_RUNNING: begin
        if (run_write & ~write_data[`BCP_RUN_RUN]) state_next = STATE_DRAINING;
      end
      STATE_DRAINING: begin
        if (drain_end) state_next = STATE_IDLE;
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  // Decoded copies of the state, registered with state_reg, drive the APB,
  // table and counter logic. This keeps the state flop, which fans out to
  // every unit, off the pready and register-write paths.
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg     <= 1'b1;
      running_reg  <= 1'b0;
      draining_reg <= 1'b0;
    end else begin
      idle_reg     <= (state_next == STATE_IDLE);
      running_reg  <= (state_next == STATE_RUNNING);
      draining_reg <= (state_next == STATE_DRAINING);
    end
  end

  // Only cycles spent draining count towards the end of the drain, and an
  // event still on its way to a counter or status bit holds it off, so every
  // event of the run is counted before DONE.
  assign lane_event = (|drop) | (|timeout) | (|link_error);
  assign units_idle = merge_closed & coinc_idle & list_idle & hist_idle & axi_idle;
  assign all_idle_next = draining_reg & units_idle & ~event_pending & ~lane_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      all_idle_reg      <= 1'b0;
      all_idle_last_reg <= 1'b0;
      prescale_reg      <= {PRESCALE_W{1'b0}};
      us_tick_reg       <= 1'b0;
    end else begin
      all_idle_reg      <= all_idle_next;
      all_idle_last_reg <= all_idle_reg;
      prescale_reg      <= prescale_reg + 1'b1;
      us_tick_reg       <= &prescale_reg;
    end
  end

  // state and its copies
  // Every lane and unit takes its own copy, so that no single net carries the
  // state across the chip. The keep stops synthesis from merging the copies.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) state_reg <= STATE_IDLE;
    else state_reg <= state_next;
  end

  for (copy = 0; copy < LANES + UNITS; copy = copy + 1) begin : g_copy
    reg [STATE_W-1:0] state_copy_reg;

    (* keep *)
    always @(posedge clk) begin
      if (!rst_n) state_copy_reg <= STATE_IDLE;
      else state_copy_reg <= state_next;
    end

    assign state_copies[STATE_W*copy+:STATE_W] = state_copy_reg;
  end

  // list level
  // The level counts only from the second cycle of a run to the end of the
  // drain. LIST_HEAD keeps the last run's value in IDLE and takes LIST_TAIL in
  // the first cycle of a run, so a fill computed outside that span is stale.
  always @(posedge clk) begin
    if (!rst_n) list_level_armed_reg <= 1'b0;
    else list_level_armed_reg <= running_reg | draining_reg;
  end

  assign list_fill = (list_head >= list_tail) ? list_head - list_tail :
      list_head - list_tail + list_size;
  assign list_level_hit = list_level_armed_reg & ~idle_reg &
      (list_irq_level != {ADDR_W{1'b0}}) & (list_fill >= list_irq_level);

  // status and interrupts
  assign bus_error_event = bus_error_write | bus_error_read;

  always @* begin
    irq_set                      = {IRQ_W{1'b0}};
    irq_set[`BCP_IRQ_DONE]       = drain_end;
    irq_set[`BCP_IRQ_LIST_LEVEL] = list_level_hit;
    irq_set[`BCP_IRQ_LIST_LOSS]  = list_lost;
    irq_set[`BCP_IRQ_LINK]       = (|timeout) | (|link_error);
    irq_set[`BCP_IRQ_DROP]       = |drop;
    irq_set[`BCP_IRQ_BUS_ERROR]  = bus_error_event;

    irq_clear                    = {IRQ_W{1'b0}};
    if (write_accept && write_address == `BCP_REG_IRQ_STATUS) begin
      irq_clear = write_data[IRQ_W-1:0];
    end

    // a source that fires in the clearing cycle keeps its bit
    irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;

    done_next = done_reg;
    bus_error_next = bus_error_reg | bus_error_event;
    timeout_status_next = timeout_status_reg | timeout;
    link_error_status_next = link_error_status_reg | link_error;
    drop_status_next = drop_status_reg | drop;
    if (drain_end) done_next = 1'b1;
    if (run_start) begin
      done_next              = 1'b0;
      bus_error_next         = 1'b0;
      timeout_status_next    = {LANES{1'b0}};
      link_error_status_next = {LANES{1'b0}};
      drop_status_next       = {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg              <= 1'b0;
      bus_error_reg         <= 1'b0;
      timeout_status_reg    <= {LANES{1'b0}};
      link_error_status_reg <= {LANES{1'b0}};
      drop_status_reg       <= {LANES{1'b0}};
      irq_status_reg        <= {IRQ_W{1'b0}};
      irq_reg               <= 1'b0;
    end else begin
      done_reg              <= done_next;
      bus_error_reg         <= bus_error_next;
      timeout_status_reg    <= timeout_status_next;
      link_error_status_reg <= link_error_status_next;
      drop_status_reg       <= drop_status_next;
      irq_status_reg        <= irq_status_next;
      irq_reg               <= |(irq_status_reg & irq_en);
    end
  end

  assign run_state         = state_reg;
  assign lane_run_state    = state_copies[0+:LANES*STATE_W];
  assign unit_run_state    = state_copies[LANES*STATE_W+:UNITS*STATE_W];
  assign idle              = idle_reg;
  assign running           = running_reg;
  assign draining          = draining_reg;
  assign us_tick           = us_tick_reg;
  assign done              = done_reg;
  assign bus_error         = bus_error_reg;
  assign timeout_status    = timeout_status_reg;
  assign link_error_status = link_error_status_reg;
  assign drop_status       = drop_status_reg;
  assign irq_status        = irq_status_reg;
  assign irq               = irq_reg;

endmodule
