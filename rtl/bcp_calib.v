`include "bcp_defs.vh"
`include "bcp_build.vh"

module bcp_calib (
    input                         clk,
    input                         rst_n,
    input  [`BCP_RUN_STATE_W-1:0] run_state,
    input  [   `BCP_ENERGY_W-1:0] e_lo,
    input  [   `BCP_ENERGY_W-1:0] e_hi,
    input                         s_valid,
    input  [   `BCP_SINGLE_W-1:0] s_single,
    output                        s_ready,
    input  [     `BCP_TIME_W-1:0] s_bound,
    input                         s_bound_valid,
    input                         s_closed,
    output                        m_valid,
    output [   `BCP_SINGLE_W-1:0] m_single,
    input                         m_ready,
    output [     `BCP_TIME_W-1:0] m_bound,
    output                        m_bound_valid,
    output                        m_closed,
    input                         cal_request,
    input                         cal_write,
    input  [    `BCP_GXTAL_W-1:0] cal_addr,
    input  [                25:0] cal_wdata,
    output                        cal_done,
    output [                25:0] cal_rdata,
    output                        accepted,
    output                        rejected,
    output                        resort_drop
);

  localparam TIME_W = `BCP_TIME_W;
  localparam [TIME_W-1:0] AGE_LIMIT = 32'h4000_0000;
  localparam SINGLE_W = `BCP_SINGLE_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam GXTAL_W = `BCP_GXTAL_W;

  // calibration entry, bits 15..0 gain and bits 25..16 offset
  localparam TABLE_DEPTH = 6144;
  localparam TABLE_W = 26;
  localparam GAIN_W = 16;
  localparam OFFSET_W = 10;

  // The wrapper maps 6144 x 32 to macros but not 6144 x 26, so the top six
  // bits are stored as zero.
  localparam RAM_W = 32;

  localparam PRODUCT_W = ENERGY_W + GAIN_W;
  localparam GAIN_SHIFT = 14;
  localparam SCALED_W = PRODUCT_W - GAIN_SHIFT;
  localparam SORT_DEPTH = 8;
  localparam SORT_DATA_W = GXTAL_W + ENERGY_W;
  localparam COUNT_W = $clog2(SORT_DEPTH + 1);

  // The most negative offset is -512, so no single can be calibrated to more
  // than 512 LSB before the bound that travelled with it.
  localparam [TIME_W-1:0] RESORT_MARGIN = 32'd512;
  localparam [ENERGY_W-1:0] ENERGY_MAX = {ENERGY_W{1'b1}};

  // run state
  wire                     run_idle;

  // table port
  wire                     cal_issue;
  reg                      cal_busy_reg;
  reg                      cal_busy_next;
  reg                      cal_read_reg;
  reg                      cal_read_next;
  reg                      cal_done_reg;
  reg                      cal_done_next;

  // table memory
  wire                     ram_enable;
  wire                     ram_write;
  wire [      GXTAL_W-1:0] ram_addr;
  wire [        RAM_W-1:0] ram_wdata;
  wire [        RAM_W-1:0] ram_rdata;
  wire [      TABLE_W-1:0] ram_table;
  (* maybe_unused *)
  wire [RAM_W-TABLE_W-1:0] unused_ram_bits;

  // input and pipeline flow
  wire                     take;
  wire                     advance;
  wire [       TIME_W-1:0] input_bound;
  wire                     input_bound_valid;

  // table data arrival, two cycles after the read
  reg                      take_early_reg;
  reg                      take_late_reg;
  wire                     table_arrival;
  wire                     lookup_claims;
  wire                     read_claims;

  // read stage, the table read is in flight
  reg                      read_valid_reg;
  reg                      read_valid_next;
  reg  [     SINGLE_W-1:0] read_single_reg;
  reg                      read_bound_valid_reg;
  reg                      read_bound_valid_next;
  reg                      read_closed_reg;
  reg                      read_closed_next;
  reg                      read_arrived_reg;
  reg                      read_arrived_next;

  // lookup stage, the table data arrives
  reg                      lookup_valid_reg;
  reg                      lookup_valid_next;
  reg  [     SINGLE_W-1:0] lookup_single_reg;
  reg                      lookup_bound_valid_reg;
  reg                      lookup_bound_valid_next;
  reg                      lookup_closed_reg;
  reg                      lookup_closed_next;
  reg                      lookup_arrived_reg;
  reg                      lookup_arrived_next;
  reg  [      TABLE_W-1:0] lookup_table_reg;
  wire [      TABLE_W-1:0] lookup_table;

  // factor stage, multiplier inputs
  reg                      factor_valid_reg;
  reg                      factor_valid_next;
  reg  [       TIME_W-1:0] factor_time_reg;
  reg  [      GXTAL_W-1:0] factor_gxtal_reg;
  reg  [     ENERGY_W-1:0] factor_raw_reg;
  reg  [       GAIN_W-1:0] factor_gain_reg;
  reg  [     OFFSET_W-1:0] factor_offset_reg;
  reg                      factor_bound_valid_reg;
  reg                      factor_bound_valid_next;
  reg                      factor_closed_reg;
  reg                      factor_closed_next;

  // product stage
  reg                      product_valid_reg;
  reg                      product_valid_next;
  reg  [     SCALED_W-1:0] product_reg;
  reg  [     OFFSET_W-1:0] product_offset_reg;
  reg  [      GXTAL_W-1:0] product_gxtal_reg;
  reg  [       TIME_W-1:0] product_bound_reg;
  reg                      product_bound_valid_reg;
  reg                      product_bound_valid_next;
  reg                      product_closed_reg;
  reg                      product_closed_next;
  wire [    PRODUCT_W-1:0] factor_product;
  (* maybe_unused *)
  wire [   GAIN_SHIFT-1:0] unused_product_fraction;
  wire [       TIME_W-1:0] product_offset_time;
  wire [     ENERGY_W-1:0] product_energy;
  wire                     energy_pass;
  wire                     energy_reject;

  // wait stage, the single waits to enter the re-sort
  reg                      wait_valid_reg;
  reg                      wait_valid_next;
  reg  [       TIME_W-1:0] wait_time_reg;
  reg  [      GXTAL_W-1:0] wait_gxtal_reg;
  reg  [     ENERGY_W-1:0] wait_energy_reg;
  reg  [       TIME_W-1:0] resort_bound_reg;
  reg                      resort_bound_valid_reg;
  reg                      resort_bound_valid_next;
  reg                      wait_closed_reg;
  reg                      wait_closed_next;

  // re-sort
  wire                     sorter_insert;
  wire                     sorter_pop;
  wire [       TIME_W-1:0] head_time;
  wire [  SORT_DATA_W-1:0] head_data;
  wire                     sorter_empty;
  wire                     sorter_full;
  (* maybe_unused *)
  wire [      COUNT_W-1:0] unused_sorter_count;
  wire [       TIME_W-1:0] head_margin;
  wire                     head_due;
  wire                     head_forced;
  wire                     release_head;
  wire                     wait_leaves;
  wire [       TIME_W-1:0] head_distance;
  wire [       TIME_W-1:0] last_distance;
  wire [       TIME_W-1:0] last_age;
  wire                     last_expired;
  wire                     wait_before_head;
  wire                     wait_before_last;
  wire                     wait_drop;
  reg                      last_valid_reg;
  reg                      last_valid_next;
  reg  [       TIME_W-1:0] last_time_reg;

  // output register
  reg                      output_valid_reg;
  reg                      output_valid_next;
  reg  [     SINGLE_W-1:0] output_single_reg;
  wire                     output_hold;

  // output bound
  reg  [       TIME_W-1:0] m_bound_reg;
  reg  [       TIME_W-1:0] m_bound_next;
  reg                      m_bound_valid_reg;
  reg                      m_bound_valid_next;

  // events
  reg                      accepted_reg;
  reg                      rejected_reg;
  reg                      resort_drop_reg;

  assign run_idle  = (run_state == `BCP_STATE_IDLE);

  // table port, only served in IDLE
  assign cal_issue = run_idle & cal_request & ~cal_busy_reg;

  // A request stays busy through its done cycle, because the register block
  // drops cal_request only in the cycle after cal_done.
  always @* begin
    cal_busy_next = (cal_busy_reg | cal_issue) & ~cal_done_reg;
    cal_read_next = cal_issue & ~cal_write;
    cal_done_next = (cal_issue & cal_write) | cal_read_reg;
  end

  // table memory, shared by the table port and the pipeline
  assign ram_enable = run_idle ? cal_issue : take;
  assign ram_write  = run_idle & cal_write;
  assign ram_addr   = run_idle ? cal_addr : s_single[`BCP_SINGLE_GXTAL];
  assign ram_wdata  = {{(RAM_W - TABLE_W) {1'b0}}, cal_wdata};

  bcp_ram_1p #(
      .DEPTH    (TABLE_DEPTH),
      .WIDTH    (RAM_W),
      .USE_MACRO(`BCP_MACRO_DEFAULT)
  ) table_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ram_table = ram_rdata[TABLE_W-1:0];
  assign unused_ram_bits = ram_rdata[RAM_W-1:TABLE_W];

  // The pipeline stops only when the re-sort is full and its head stays.
  // s_ready leaves out the pop to keep m_ready off the merge tree path, so a
  // single is taken only in a cycle in which the pipeline moves.
  assign s_ready = ~run_idle & ~(wait_valid_reg & sorter_full);
  assign take = s_valid & s_ready;
  assign wait_leaves = ~sorter_full | sorter_pop;
  assign advance = ~wait_valid_reg | wait_leaves;
  assign input_bound = s_valid ? s_single[`BCP_SINGLE_TIME] : s_bound;
  assign input_bound_valid = s_valid | s_bound_valid;

  // Table data comes a fixed two cycles after the read, but the single can
  // be held in the read or lookup stage by then. The data belongs to the
  // lookup stage when that stage still waits for its own, otherwise to the
  // read stage, and the wrapper holds it until the next read returns.
  assign table_arrival = take_late_reg;
  assign lookup_claims = table_arrival & lookup_valid_reg & ~lookup_arrived_reg;
  assign read_claims = table_arrival & ~lookup_claims;
  assign lookup_table = lookup_arrived_reg ? lookup_table_reg : ram_table;

  // multiply and offset
  assign factor_product = {{GAIN_W{1'b0}}, factor_raw_reg} * {{ENERGY_W{1'b0}}, factor_gain_reg};
  assign unused_product_fraction = factor_product[GAIN_SHIFT-1:0];
  assign product_offset_time = {
    {(TIME_W - OFFSET_W) {product_offset_reg[OFFSET_W-1]}}, product_offset_reg
  };

  // energy window
  assign product_energy = (|product_reg[SCALED_W-1:ENERGY_W]) ? ENERGY_MAX : product_reg[ENERGY_W-1:0];
  assign energy_pass = (product_energy >= e_lo) & (product_energy <= e_hi);
  assign energy_reject = ~run_idle & advance & product_valid_reg & ~energy_pass;

  // stage control
  always @* begin
    read_valid_next          = read_valid_reg;
    read_bound_valid_next    = read_bound_valid_reg;
    read_closed_next         = read_closed_reg;
    read_arrived_next        = read_arrived_reg | read_claims;
    lookup_valid_next        = lookup_valid_reg;
    lookup_bound_valid_next  = lookup_bound_valid_reg;
    lookup_closed_next       = lookup_closed_reg;
    lookup_arrived_next      = lookup_arrived_reg | lookup_claims;
    factor_valid_next        = factor_valid_reg;
    factor_bound_valid_next  = factor_bound_valid_reg;
    factor_closed_next       = factor_closed_reg;
    product_valid_next       = product_valid_reg;
    product_bound_valid_next = product_bound_valid_reg;
    product_closed_next      = product_closed_reg;
    wait_valid_next          = wait_valid_reg;
    resort_bound_valid_next  = resort_bound_valid_reg;
    wait_closed_next         = wait_closed_reg;

    if (run_idle) begin
      read_valid_next          = 1'b0;
      read_bound_valid_next    = 1'b0;
      read_closed_next         = 1'b0;
      read_arrived_next        = 1'b0;
      lookup_valid_next        = 1'b0;
      lookup_bound_valid_next  = 1'b0;
      lookup_closed_next       = 1'b0;
      lookup_arrived_next      = 1'b0;
      factor_valid_next        = 1'b0;
      factor_bound_valid_next  = 1'b0;
      factor_closed_next       = 1'b0;
      product_valid_next       = 1'b0;
      product_bound_valid_next = 1'b0;
      product_closed_next      = 1'b0;
      wait_valid_next          = 1'b0;
      resort_bound_valid_next  = 1'b0;
      wait_closed_next         = 1'b0;
    end else if (advance) begin
      read_valid_next          = take;
      read_bound_valid_next    = input_bound_valid;
      read_closed_next         = s_closed;
      read_arrived_next        = 1'b0;
      lookup_valid_next        = read_valid_reg;
      lookup_bound_valid_next  = read_bound_valid_reg;
      lookup_closed_next       = read_closed_reg;
      lookup_arrived_next      = read_arrived_reg | read_claims;
      factor_valid_next        = lookup_valid_reg;
      factor_bound_valid_next  = lookup_bound_valid_reg;
      factor_closed_next       = lookup_closed_reg;
      product_valid_next       = factor_valid_reg;
      product_bound_valid_next = factor_bound_valid_reg;
      product_closed_next      = factor_closed_reg;
      wait_valid_next          = product_valid_reg & energy_pass;
      resort_bound_valid_next  = product_bound_valid_reg;
      wait_closed_next         = product_closed_reg;
    end
  end

  // Every stage takes the bound of the stage before it whenever the
  // pipeline moves, so no bound overtakes a single that was taken before the
  // bound was current. A single's bound is its own time, so up to the
  // product stage the time field carries the bound and a stage without a
  // single carries the merge bound there. The offset is added after the
  // product stage, where the bound is still needed.
  always @(posedge clk) begin
    if (advance) begin
      read_single_reg    <= {input_bound, s_single[SINGLE_W-TIME_W-1:0]};
      lookup_single_reg  <= read_single_reg;
      factor_time_reg    <= lookup_single_reg[`BCP_SINGLE_TIME];
      factor_gxtal_reg   <= lookup_single_reg[`BCP_SINGLE_GXTAL];
      factor_raw_reg     <= lookup_single_reg[`BCP_SINGLE_ENERGY];
      factor_gain_reg    <= lookup_table[GAIN_W-1:0];
      factor_offset_reg  <= lookup_table[GAIN_W+:OFFSET_W];
      product_reg        <= factor_product[PRODUCT_W-1:GAIN_SHIFT];
      product_offset_reg <= factor_offset_reg;
      product_gxtal_reg  <= factor_gxtal_reg;
      product_bound_reg  <= factor_time_reg;
      wait_time_reg      <= product_bound_reg + product_offset_time;
      wait_gxtal_reg     <= product_gxtal_reg;
      wait_energy_reg    <= product_energy;
      resort_bound_reg   <= product_bound_reg - RESORT_MARGIN;
    end
    if (advance | lookup_claims) lookup_table_reg <= ram_table;
  end

  // release
  assign head_margin = resort_bound_reg - head_time;
  assign head_due = resort_bound_valid_reg & ~head_margin[TIME_W-1];
  assign head_forced = sorter_full & wait_valid_reg;
  assign release_head = ~run_idle & ~sorter_empty & (head_due | head_forced | wait_closed_reg);
  assign output_hold = output_valid_reg & ~m_ready;
  assign sorter_pop = release_head & ~output_hold;

  // A waiting single earlier than a released one is dropped. The head that
  // leaves in this cycle is never earlier than the last released time, so
  // it is the tighter check when there is a pop.
  assign head_distance = head_time - wait_time_reg;
  assign last_distance = last_time_reg - wait_time_reg;
  assign wait_before_head = (|head_distance) & ~head_distance[TIME_W-1];
  assign wait_before_last = last_valid_reg & (|last_distance) & ~last_distance[TIME_W-1];
  assign wait_drop = ~run_idle & wait_valid_reg & wait_leaves &
                     (sorter_pop ? wait_before_head : wait_before_last);
  assign sorter_insert = ~run_idle & wait_valid_reg & wait_leaves & ~wait_drop;

  bcp_sorter #(
      .DEPTH (SORT_DEPTH),
      .KEY_W (TIME_W),
      .DATA_W(SORT_DATA_W)
  ) resort (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (run_idle),
      .insert_valid(sorter_insert),
      .insert_key  (wait_time_reg),
      .insert_data ({wait_gxtal_reg, wait_energy_reg}),
      .pop         (sorter_pop),
      .head_key    (head_time),
      .head_data   (head_data),
      .count       (unused_sorter_count),
      .empty       (sorter_empty),
      .full        (sorter_full)
  );

  // The last released time stops counting once the re-sort bound is 2^30 LSB
  // past it. Without that a gap of more than 2^31 LSB between singles would
  // alias it forward and drop the next single. The bound runs ahead of a
  // single in the pipeline by one heartbeat step at most, far below 2^30.
  assign last_age = resort_bound_reg - last_time_reg;
  assign last_expired = resort_bound_valid_reg & (last_age >= AGE_LIMIT) & ~last_age[TIME_W-1];

  always @* begin
    last_valid_next = last_valid_reg;
    if (sorter_pop) last_valid_next = 1'b1;
    else if (last_expired) last_valid_next = 1'b0;
    if (run_idle) last_valid_next = 1'b0;
  end

  // The released head waits in the output register, so m_valid leaves from a
  // flop instead of the head's rank, key and release subtraction.
  always @* begin
    output_valid_next = output_valid_reg;
    if (run_idle) output_valid_next = 1'b0;
    else if (~output_hold) output_valid_next = release_head;
  end

  // The output bound is the earlier of the re-sort bound and the head, or
  // the head alone once the input has closed. It lags by a cycle, which is
  // safe because no single is inserted below the re-sort bound of its cycle.
  // It stays while the output register holds a single, which is never later
  // than the head behind it.
  always @* begin
    m_bound_next       = m_bound_reg;
    m_bound_valid_next = m_bound_valid_reg;

    if (run_idle) begin
      m_bound_valid_next = 1'b0;
    end else if (~output_hold & ~sorter_empty & (head_due | wait_closed_reg)) begin
      m_bound_next       = head_time;
      m_bound_valid_next = 1'b1;
    end else if (~output_hold & resort_bound_valid_reg & ~wait_closed_reg) begin
      m_bound_next       = resort_bound_reg;
      m_bound_valid_next = 1'b1;
    end
  end

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      cal_busy_reg            <= 1'b0;
      cal_read_reg            <= 1'b0;
      cal_done_reg            <= 1'b0;
      take_early_reg          <= 1'b0;
      take_late_reg           <= 1'b0;
      read_valid_reg          <= 1'b0;
      read_bound_valid_reg    <= 1'b0;
      read_closed_reg         <= 1'b0;
      read_arrived_reg        <= 1'b0;
      lookup_valid_reg        <= 1'b0;
      lookup_bound_valid_reg  <= 1'b0;
      lookup_closed_reg       <= 1'b0;
      lookup_arrived_reg      <= 1'b0;
      factor_valid_reg        <= 1'b0;
      factor_bound_valid_reg  <= 1'b0;
      factor_closed_reg       <= 1'b0;
      product_valid_reg       <= 1'b0;
      product_bound_valid_reg <= 1'b0;
      product_closed_reg      <= 1'b0;
      wait_valid_reg          <= 1'b0;
      resort_bound_valid_reg  <= 1'b0;
      wait_closed_reg         <= 1'b0;
      last_valid_reg          <= 1'b0;
      output_valid_reg        <= 1'b0;
      m_bound_valid_reg       <= 1'b0;
      accepted_reg            <= 1'b0;
      rejected_reg            <= 1'b0;
      resort_drop_reg         <= 1'b0;
    end else begin
      cal_busy_reg            <= cal_busy_next;
      cal_read_reg            <= cal_read_next;
      cal_done_reg            <= cal_done_next;
      take_early_reg          <= take;
      take_late_reg           <= take_early_reg;
      read_valid_reg          <= read_valid_next;
      read_bound_valid_reg    <= read_bound_valid_next;
      read_closed_reg         <= read_closed_next;
      read_arrived_reg        <= read_arrived_next;
      lookup_valid_reg        <= lookup_valid_next;
      lookup_bound_valid_reg  <= lookup_bound_valid_next;
      lookup_closed_reg       <= lookup_closed_next;
      lookup_arrived_reg      <= lookup_arrived_next;
      factor_valid_reg        <= factor_valid_next;
      factor_bound_valid_reg  <= factor_bound_valid_next;
      factor_closed_reg       <= factor_closed_next;
      product_valid_reg       <= product_valid_next;
      product_bound_valid_reg <= product_bound_valid_next;
      product_closed_reg      <= product_closed_next;
      wait_valid_reg          <= wait_valid_next;
      resort_bound_valid_reg  <= resort_bound_valid_next;
      wait_closed_reg         <= wait_closed_next;
      last_valid_reg          <= last_valid_next;
      output_valid_reg        <= output_valid_next;
      m_bound_valid_reg       <= m_bound_valid_next;
      accepted_reg            <= sorter_pop;
      rejected_reg            <= energy_reject;
      resort_drop_reg         <= wait_drop;
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (sorter_pop) begin
      last_time_reg     <= head_time;
      output_single_reg <= {head_time, head_data};
    end
    m_bound_reg <= m_bound_next;
  end

  assign m_valid       = output_valid_reg;
  assign m_single      = output_single_reg;
  assign m_bound       = m_bound_reg;
  assign m_bound_valid = m_bound_valid_reg;
  assign m_closed      = ~run_idle & wait_closed_reg & sorter_empty & ~output_valid_reg;
  assign cal_done      = cal_done_reg;
  assign cal_rdata     = ram_table;
  assign accepted      = accepted_reg;
  assign rejected      = rejected_reg;
  assign resort_drop   = resort_drop_reg;

endmodule
