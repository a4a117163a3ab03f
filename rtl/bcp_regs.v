`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs (
    input                         clk,
    input                         rst_n,
    input                         s_apb_psel,
    input                         s_apb_penable,
    input                         s_apb_pwrite,
    // bits 1..0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ `BCP_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [                31:0] s_apb_pwdata,
    output [                31:0] s_apb_prdata,
    output                        s_apb_pready,
    output                        s_apb_pslverr,
    output [`BCP_RUN_STATE_W-1:0] run_state,
    output                        us_tick,
    output                        list_en,
    output                        hist_en,
    output                        delay_mode,
    output [    `BCP_NUM_MOD-1:0] module_en,
    output [  `BCP_TIMEOUT_W-1:0] link_timeout,
    output [      `BCP_WIN_W-1:0] coinc_win,
    output [`BCP_DELAY_OFS_W-1:0] delay_ofs,
    output [   `BCP_POLICY_W-1:0] policy,
    output [      `BCP_SEP_W-1:0] min_mod_sep,
    output [   `BCP_ENERGY_W-1:0] e_lo,
    output [   `BCP_ENERGY_W-1:0] e_hi,
    output [     `BCP_ADDR_W-1:0] hist_base,
    output [   `BCP_RADIAL_W-1:0] radial_bins,
    output [ `BCP_TOF_BINS_W-1:0] tof_bins,
    output [`BCP_TOF_BIN_W_W-1:0] tof_bin_w,
    output [   `BCP_PLANES_W-1:0] num_planes,
    output [     `BCP_ADDR_W-1:0] list_base,
    output [     `BCP_ADDR_W-1:0] list_size,
    output [     `BCP_ADDR_W-1:0] list_tail,
    output [     `BCP_ADDR_W-1:0] list_irq_level,
    output                        cal_request,
    output                        cal_write,
    output [    `BCP_GXTAL_W-1:0] cal_addr,
    output [ `BCP_CAL_DATA_W-1:0] cal_wdata,
    input                         cal_done,
    input  [ `BCP_CAL_DATA_W-1:0] cal_rdata,
    output                        lut_request,
    output                        lut_write,
    output [ `BCP_LUT_ADDR_W-1:0] lut_addr,
    output [ `BCP_LUT_DATA_W-1:0] lut_wdata,
    input                         lut_done,
    input  [ `BCP_LUT_DATA_W-1:0] lut_rdata,
    input  [     `BCP_ADDR_W-1:0] list_head,
    input  [    `BCP_NUM_MOD-1:0] single_in,
    input  [    `BCP_NUM_MOD-1:0] drop,
    input  [    `BCP_NUM_MOD-1:0] overflow,
    input  [    `BCP_NUM_MOD-1:0] timeout,
    input  [    `BCP_NUM_MOD-1:0] link_error,
    input                         accepted,
    input                         rejected,
    input                         resort_drop,
    input                         prompt_pair,
    input                         delayed_pair,
    input                         prompt_multiple,
    input                         delayed_multiple,
    input                         prompt_truncated,
    input                         delayed_truncated,
    input                         delay_overflow,
    input                         out_of_range,
    input  [                 7:0] saturated,
    input                         list_lost,
    input                         bus_error_write,
    input                         bus_error_read,
    input                         merge_closed,
    input                         coinc_idle,
    input                         list_idle,
    input                         hist_idle,
    input                         axi_idle,
    output                        irq
);

  localparam DATA_W = 32;
  localparam APB_ADDR_W = `BCP_APB_ADDR_W;
  localparam ADDR_W = `BCP_ADDR_W;
  localparam STATE_W = `BCP_RUN_STATE_W;
  localparam LANES = `BCP_NUM_MOD;
  localparam IRQ_W = `BCP_IRQ_W;
  localparam TIMEOUT_W = `BCP_TIMEOUT_W;
  localparam WIN_W = `BCP_WIN_W;
  localparam DELAY_OFS_W = `BCP_DELAY_OFS_W;
  localparam POLICY_W = `BCP_POLICY_W;
  localparam SEP_W = `BCP_SEP_W;
  localparam ENERGY_W = `BCP_ENERGY_W;
  localparam RADIAL_W = `BCP_RADIAL_W;
  localparam TOF_BINS_W = `BCP_TOF_BINS_W;
  localparam TOF_BIN_W_W = `BCP_TOF_BIN_W_W;
  localparam PLANES_W = `BCP_PLANES_W;
  localparam HIST_ALIGN_W = `BCP_HIST_ALIGN_W;
  localparam LIST_ALIGN_W = `BCP_LIST_ALIGN_W;
  localparam TAIL_ALIGN_W = `BCP_TAIL_ALIGN_W;
  localparam CAL_ADDR_W = `BCP_GXTAL_W;
  localparam CAL_DATA_W = `BCP_CAL_DATA_W;
  localparam LUT_ADDR_W = `BCP_LUT_ADDR_W;
  localparam LUT_DATA_W = `BCP_LUT_DATA_W;

  localparam STATE_IDLE = `BCP_STATE_IDLE;
  localparam STATE_RUNNING = `BCP_STATE_RUNNING;
  localparam STATE_DRAINING = `BCP_STATE_DRAINING;

  // counters in address order
  localparam COUNT_SINGLES_IN = 0;
  localparam COUNT_ACCEPTED = 1;
  localparam COUNT_REJECTED = 2;
  localparam COUNT_DROPPED = 3;
  localparam COUNT_SORTER_OVERFLOWS = 4;
  localparam COUNT_PROMPTS = 5;
  localparam COUNT_DELAYS = 6;
  localparam COUNT_PROMPT_MULTIPLES = 7;
  localparam COUNT_DELAYED_MULTIPLES = 8;
  localparam COUNT_PROMPT_TRUNCATED = 9;
  localparam COUNT_DELAYED_TRUNCATED = 10;
  localparam COUNT_DELAY_OVERFLOWS = 11;
  localparam COUNT_OUT_OF_RANGE = 12;
  localparam COUNT_SATURATED = 13;
  localparam COUNT_LIST_LOST = 14;
  localparam COUNT_BUS_ERRORS = 15;
  localparam COUNTERS = 16;
  localparam COUNTER_W = 32;

  // scalar event pulses
  localparam EVENT_ACCEPTED = 0;
  localparam EVENT_REJECTED = 1;
  localparam EVENT_RESORT_DROP = 2;
  localparam EVENT_PROMPT_PAIR = 3;
  localparam EVENT_DELAYED_PAIR = 4;
  localparam EVENT_PROMPT_MULTIPLE = 5;
  localparam EVENT_DELAYED_MULTIPLE = 6;
  localparam EVENT_PROMPT_TRUNCATED = 7;
  localparam EVENT_DELAYED_TRUNCATED = 8;
  localparam EVENT_DELAY_OVERFLOW = 9;
  localparam EVENT_OUT_OF_RANGE = 10;
  localparam EVENT_LIST_LOST = 11;
  localparam EVENT_BUS_ERROR_WRITE = 12;
  localparam EVENT_BUS_ERROR_READ = 13;
  localparam EVENTS = 14;
  localparam SATURATED_W = 8;

  // lane popcount tree
  localparam GROUP_W = 6;
  localparam GROUPS = LANES / GROUP_W;
  localparam GROUP_SUM_W = 3;
  localparam INCREMENT_W = 8;

  localparam PRESCALE_W = 6;

  localparam [2:0] CONFIG_RESET = `BCP_CONFIG_RESET;
  localparam [ADDR_W-1:0] LIST_SIZE_RESET = `BCP_LIST_SIZE_RESET;
  localparam [DATA_W-1:0] CAL_ADDR_MAX = `BCP_CAL_ADDR_MAX;

  // apb capture
  reg     [          APB_ADDR_W-1:0] apb_address_reg;
  reg                                apb_write_reg;
  reg     [              DATA_W-1:0] apb_wdata_reg;
  reg     [              DATA_W-1:0] apb_rdata_reg;
  reg                                apb_unmapped_reg;
  reg                                apb_read_only_reg;
  reg                                apb_idle_only_reg;
  reg                                apb_range_error_reg;
  wire    [          APB_ADDR_W-1:0] apb_address;
  reg     [              DATA_W-1:0] read_value;
  reg                                decode_unmapped;
  reg                                decode_read_only;
  reg                                decode_idle_only;
  reg                                decode_range_error;
  wire    [                ADDR_W:0] list_end;
  wire    [              ADDR_W-1:0] list_other;
  wire                               list_beyond;
  wire                               apb_access;
  wire                               apb_run_refused;
  wire                               apb_error;
  wire                               apb_complete;
  wire                               write_accept;

  // table windows
  reg     [          CAL_ADDR_W-1:0] cal_address_reg;
  reg     [          CAL_ADDR_W-1:0] cal_address_next;
  reg     [          LUT_ADDR_W-1:0] lut_address_reg;
  reg     [          LUT_ADDR_W-1:0] lut_address_next;
  reg                                table_request_reg;
  reg                                table_request_next;
  reg                                table_read_reg;
  reg                                table_read_next;
  reg                                table_lut_reg;
  reg                                table_lut_next;
  reg                                table_write_reg;
  reg                                table_write_next;
  reg     [          CAL_ADDR_W-1:0] table_address_reg;
  reg     [          CAL_ADDR_W-1:0] table_address_next;
  reg     [          CAL_DATA_W-1:0] table_wdata_reg;
  reg     [          CAL_DATA_W-1:0] table_wdata_next;
  wire                               apb_table;
  wire                               apb_table_lut;
  wire                               apb_table_refused;
  wire                               table_access;
  wire                               table_done;
  wire                               table_free;
  wire                               table_start;
  wire                               table_hold;
  wire    [              DATA_W-1:0] table_rdata;

  // run control
  reg     [             STATE_W-1:0] state_reg;
  reg     [             STATE_W-1:0] state_next;
  reg                                idle_reg;
  reg                                running_reg;
  reg                                draining_reg;
  reg                                run_start;
  reg                                drain_end;
  wire                               run_write;
  wire                               units_idle;
  wire                               all_idle_next;
  reg                                all_idle_reg;
  reg                                all_idle_last_reg;
  reg     [          PRESCALE_W-1:0] prescale_reg;
  reg                                us_tick_reg;

  // configuration
  reg                                list_en_reg;
  reg                                list_en_next;
  reg                                hist_en_reg;
  reg                                hist_en_next;
  reg                                delay_mode_reg;
  reg                                delay_mode_next;
  reg     [               LANES-1:0] module_en_reg;
  reg     [               LANES-1:0] module_en_next;
  reg     [           TIMEOUT_W-1:0] link_timeout_reg;
  reg     [           TIMEOUT_W-1:0] link_timeout_next;
  reg     [               WIN_W-1:0] coinc_win_reg;
  reg     [               WIN_W-1:0] coinc_win_next;
  reg     [         DELAY_OFS_W-1:0] delay_ofs_reg;
  reg     [         DELAY_OFS_W-1:0] delay_ofs_next;
  reg     [            POLICY_W-1:0] policy_reg;
  reg     [            POLICY_W-1:0] policy_next;
  reg     [               SEP_W-1:0] min_mod_sep_reg;
  reg     [               SEP_W-1:0] min_mod_sep_next;
  reg     [            ENERGY_W-1:0] e_lo_reg;
  reg     [            ENERGY_W-1:0] e_lo_next;
  reg     [            ENERGY_W-1:0] e_hi_reg;
  reg     [            ENERGY_W-1:0] e_hi_next;
  reg     [   ADDR_W-1:HIST_ALIGN_W] hist_base_reg;
  reg     [   ADDR_W-1:HIST_ALIGN_W] hist_base_next;
  reg     [            RADIAL_W-1:0] radial_bins_reg;
  reg     [            RADIAL_W-1:0] radial_bins_next;
  reg     [          TOF_BINS_W-1:0] tof_bins_reg;
  reg     [          TOF_BINS_W-1:0] tof_bins_next;
  reg     [         TOF_BIN_W_W-1:0] tof_bin_w_reg;
  reg     [         TOF_BIN_W_W-1:0] tof_bin_w_next;
  reg     [            PLANES_W-1:0] num_planes_reg;
  reg     [            PLANES_W-1:0] num_planes_next;
  reg     [   ADDR_W-1:LIST_ALIGN_W] list_base_reg;
  reg     [   ADDR_W-1:LIST_ALIGN_W] list_base_next;
  reg     [   ADDR_W-1:LIST_ALIGN_W] list_size_reg;
  reg     [   ADDR_W-1:LIST_ALIGN_W] list_size_next;
  reg     [   ADDR_W-1:TAIL_ALIGN_W] list_tail_reg;
  reg     [   ADDR_W-1:TAIL_ALIGN_W] list_tail_next;
  reg     [              ADDR_W-1:0] list_irq_level_reg;
  reg     [              ADDR_W-1:0] list_irq_level_next;
  reg     [               IRQ_W-1:0] irq_en_reg;
  reg     [               IRQ_W-1:0] irq_en_next;
  wire    [              ADDR_W-1:0] hist_base_value;
  wire    [              ADDR_W-1:0] list_base_value;
  wire    [              ADDR_W-1:0] list_size_value;
  wire    [              ADDR_W-1:0] list_tail_value;

  // status and interrupts
  reg                                done_reg;
  reg                                done_next;
  reg                                bus_error_reg;
  reg                                bus_error_next;
  reg     [               LANES-1:0] timeout_status_reg;
  reg     [               LANES-1:0] timeout_status_next;
  reg     [               LANES-1:0] link_error_status_reg;
  reg     [               LANES-1:0] link_error_status_next;
  reg     [               LANES-1:0] drop_status_reg;
  reg     [               LANES-1:0] drop_status_next;
  reg     [               IRQ_W-1:0] irq_status_reg;
  reg     [               IRQ_W-1:0] irq_status_next;
  reg     [               IRQ_W-1:0] irq_set;
  reg     [               IRQ_W-1:0] irq_clear;
  reg                                irq_reg;
  wire    [              ADDR_W-1:0] list_fill;
  wire                               list_level_hit;
  wire                               bus_error_event;

  // event pipeline
  reg     [               LANES-1:0] lane_single_reg;
  reg     [               LANES-1:0] lane_drop_reg;
  reg     [               LANES-1:0] lane_overflow_reg;
  reg     [               LANES-1:0] lane_timeout_reg;
  reg     [               LANES-1:0] lane_link_error_reg;
  reg     [              EVENTS-1:0] event_reg;
  reg     [         SATURATED_W-1:0] saturated_reg;
  reg     [  GROUPS*GROUP_SUM_W-1:0] single_group_reg;
  reg     [  GROUPS*GROUP_SUM_W-1:0] single_group_next;
  reg     [  GROUPS*GROUP_SUM_W-1:0] drop_group_reg;
  reg     [  GROUPS*GROUP_SUM_W-1:0] drop_group_next;
  reg     [  GROUPS*GROUP_SUM_W-1:0] overflow_group_reg;
  reg     [  GROUPS*GROUP_SUM_W-1:0] overflow_group_next;
  reg     [              EVENTS-1:0] event_delay_reg;
  reg     [         SATURATED_W-1:0] saturated_delay_reg;
  reg     [COUNTERS*INCREMENT_W-1:0] increment_reg;
  reg     [COUNTERS*INCREMENT_W-1:0] increment_next;
  reg     [  COUNTERS*COUNTER_W-1:0] counter_reg;
  reg     [  COUNTERS*COUNTER_W-1:0] counter_next;
  wire                               event_pending;
  integer                            group;
  integer                            counter;

  function [GROUP_SUM_W-1:0] count_group;
    input [GROUP_W-1:0] bits;
    integer bit_index;
    begin
      count_group = {GROUP_SUM_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP_W; bit_index = bit_index + 1) begin
        count_group = count_group + {{(GROUP_SUM_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  function [INCREMENT_W-1:0] add_groups;
    input [GROUPS*GROUP_SUM_W-1:0] sums;
    integer group_index;
    begin
      add_groups = {INCREMENT_W{1'b0}};
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        add_groups = add_groups +
            {{(INCREMENT_W - GROUP_SUM_W) {1'b0}}, sums[GROUP_SUM_W*group_index+:GROUP_SUM_W]};
      end
    end
  endfunction

  function [INCREMENT_W-1:0] one_event;
    input pulse;
    begin
      one_event = {{(INCREMENT_W - 1) {1'b0}}, pulse};
    end
  endfunction

  assign hist_base_value = {hist_base_reg, {HIST_ALIGN_W{1'b0}}};
  assign list_base_value = {list_base_reg, {LIST_ALIGN_W{1'b0}}};
  assign list_size_value = {list_size_reg, {LIST_ALIGN_W{1'b0}}};
  assign list_tail_value = {list_tail_reg, {TAIL_ALIGN_W{1'b0}}};

  // read mux
  assign apb_address = {s_apb_paddr[APB_ADDR_W-1:2], 2'b00};

  always @* begin
    read_value      = {DATA_W{1'b0}};
    decode_unmapped = 1'b0;

    case (apb_address)
      `BCP_REG_ID: read_value = `BCP_ID_VALUE;
      `BCP_REG_RUN: read_value[`BCP_RUN_RUN] = running_reg;
      `BCP_REG_CONFIG: begin
        read_value[`BCP_CONFIG_LIST_EN]    = list_en_reg;
        read_value[`BCP_CONFIG_HIST_EN]    = hist_en_reg;
        read_value[`BCP_CONFIG_DELAY_MODE] = delay_mode_reg;
      end
      `BCP_REG_STATUS: begin
        read_value[`BCP_STATUS_STATE]     = state_reg;
        read_value[`BCP_STATUS_DONE]      = done_reg;
        read_value[`BCP_STATUS_BUS_ERROR] = bus_error_reg;
      end
      `BCP_REG_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status_reg;
      `BCP_REG_IRQ_EN: read_value[IRQ_W-1:0] = irq_en_reg;
      `BCP_REG_MODULE_EN: read_value[LANES-1:0] = module_en_reg;
      `BCP_REG_LINK_TIMEOUT: read_value[TIMEOUT_W-1:0] = link_timeout_reg;
      `BCP_REG_COINC_WIN: read_value[WIN_W-1:0] = coinc_win_reg;
      `BCP_REG_DELAY_OFS: read_value[DELAY_OFS_W-1:0] = delay_ofs_reg;
      `BCP_REG_POLICY: read_value[POLICY_W-1:0] = policy_reg;
      `BCP_REG_MIN_MOD_SEP: read_value[SEP_W-1:0] = min_mod_sep_reg;
      `BCP_REG_E_LO: read_value[ENERGY_W-1:0] = e_lo_reg;
      `BCP_REG_E_HI: read_value[ENERGY_W-1:0] = e_hi_reg;
      `BCP_REG_CAL_ADDR: read_value[CAL_ADDR_W-1:0] = cal_address_reg;
      `BCP_REG_CAL_DATA, `BCP_REG_LUT_DATA: ;
      `BCP_REG_HIST_BASE: read_value = hist_base_value;
      `BCP_REG_RADIAL_BINS: read_value[RADIAL_W-1:0] = radial_bins_reg;
      `BCP_REG_TOF_BINS: read_value[TOF_BINS_W-1:0] = tof_bins_reg;
      `BCP_REG_TOF_BIN_W: read_value[TOF_BIN_W_W-1:0] = tof_bin_w_reg;
      `BCP_REG_NUM_PLANES: read_value[PLANES_W-1:0] = num_planes_reg;
      `BCP_REG_LUT_ADDR: read_value[LUT_ADDR_W-1:0] = lut_address_reg;
      `BCP_REG_LIST_BASE: read_value = list_base_value;
      `BCP_REG_LIST_SIZE: read_value = list_size_value;
      `BCP_REG_LIST_TAIL: read_value = list_tail_value;
      `BCP_REG_LIST_HEAD: read_value = list_head;
      `BCP_REG_LIST_IRQ_LEVEL: read_value = list_irq_level_reg;
      `BCP_REG_TIMEOUT_STATUS: read_value[LANES-1:0] = timeout_status_reg;
      `BCP_REG_LINK_ERROR_STATUS: read_value[LANES-1:0] = link_error_status_reg;
      `BCP_REG_DROP_STATUS: read_value[LANES-1:0] = drop_status_reg;
      `BCP_REG_SINGLES_IN: read_value = counter_reg[COUNTER_W*COUNT_SINGLES_IN+:COUNTER_W];
      `BCP_REG_ACCEPTED: read_value = counter_reg[COUNTER_W*COUNT_ACCEPTED+:COUNTER_W];
      `BCP_REG_REJECTED: read_value = counter_reg[COUNTER_W*COUNT_REJECTED+:COUNTER_W];
      `BCP_REG_DROPPED: read_value = counter_reg[COUNTER_W*COUNT_DROPPED+:COUNTER_W];
      `BCP_REG_SORTER_OVERFLOWS:
      read_value = counter_reg[COUNTER_W*COUNT_SORTER_OVERFLOWS+:COUNTER_W];
      `BCP_REG_PROMPTS: read_value = counter_reg[COUNTER_W*COUNT_PROMPTS+:COUNTER_W];
      `BCP_REG_DELAYS: read_value = counter_reg[COUNTER_W*COUNT_DELAYS+:COUNTER_W];
      `BCP_REG_PROMPT_MULTIPLES:
      read_value = counter_reg[COUNTER_W*COUNT_PROMPT_MULTIPLES+:COUNTER_W];
      `BCP_REG_DELAYED_MULTIPLES:
      read_value = counter_reg[COUNTER_W*COUNT_DELAYED_MULTIPLES+:COUNTER_W];
      `BCP_REG_PROMPT_TRUNCATED:
      read_value = counter_reg[COUNTER_W*COUNT_PROMPT_TRUNCATED+:COUNTER_W];
      `BCP_REG_DELAYED_TRUNCATED:
      read_value = counter_reg[COUNTER_W*COUNT_DELAYED_TRUNCATED+:COUNTER_W];
      `BCP_REG_DELAY_OVERFLOWS:
      read_value = counter_reg[COUNTER_W*COUNT_DELAY_OVERFLOWS+:COUNTER_W];
      `BCP_REG_OUT_OF_RANGE: read_value = counter_reg[COUNTER_W*COUNT_OUT_OF_RANGE+:COUNTER_W];
      `BCP_REG_SATURATED: read_value = counter_reg[COUNTER_W*COUNT_SATURATED+:COUNTER_W];
      `BCP_REG_LIST_LOST: read_value = counter_reg[COUNTER_W*COUNT_LIST_LOST+:COUNTER_W];
      `BCP_REG_BUS_ERRORS: read_value = counter_reg[COUNTER_W*COUNT_BUS_ERRORS+:COUNTER_W];
      default: decode_unmapped = 1'b1;
    endcase
  end

  // A LIST_BASE or LIST_SIZE write is refused when the ring would pass 2^32,
  // checked against the other register. Ending exactly at 2^32 is allowed.
  assign list_other = (apb_address == `BCP_REG_LIST_BASE) ? list_size_value : list_base_value;
  assign list_end = {1'b0, list_other} + {1'b0, s_apb_pwdata};
  assign list_beyond = list_end[ADDR_W] & (|list_end[ADDR_W-1:0]);

  // write rules
  always @* begin
    decode_read_only   = 1'b0;
    decode_idle_only   = 1'b0;
    decode_range_error = 1'b0;

    case (apb_address)
      `BCP_REG_ID, `BCP_REG_STATUS, `BCP_REG_LIST_HEAD, `BCP_REG_TIMEOUT_STATUS,
      `BCP_REG_LINK_ERROR_STATUS, `BCP_REG_DROP_STATUS, `BCP_REG_SINGLES_IN,
      `BCP_REG_ACCEPTED, `BCP_REG_REJECTED, `BCP_REG_DROPPED, `BCP_REG_SORTER_OVERFLOWS,
      `BCP_REG_PROMPTS, `BCP_REG_DELAYS, `BCP_REG_PROMPT_MULTIPLES,
      `BCP_REG_DELAYED_MULTIPLES, `BCP_REG_PROMPT_TRUNCATED, `BCP_REG_DELAYED_TRUNCATED,
      `BCP_REG_DELAY_OVERFLOWS, `BCP_REG_OUT_OF_RANGE, `BCP_REG_SATURATED,
      `BCP_REG_LIST_LOST, `BCP_REG_BUS_ERRORS:
      decode_read_only = 1'b1;
      `BCP_REG_CONFIG, `BCP_REG_MODULE_EN: decode_idle_only = 1'b1;
      `BCP_REG_LINK_TIMEOUT: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (s_apb_pwdata > `BCP_LINK_TIMEOUT_MAX);
      end
      `BCP_REG_COINC_WIN: begin
        decode_idle_only = 1'b1;
        decode_range_error = (s_apb_pwdata < `BCP_COINC_WIN_MIN) |
            (s_apb_pwdata > `BCP_COINC_WIN_MAX);
      end
      `BCP_REG_DELAY_OFS: begin
        decode_idle_only = 1'b1;
        decode_range_error = (s_apb_pwdata < `BCP_DELAY_OFS_MIN) |
            (s_apb_pwdata > `BCP_DELAY_OFS_MAX);
      end
      `BCP_REG_POLICY: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (s_apb_pwdata > `BCP_POLICY_MAX);
      end
      `BCP_REG_MIN_MOD_SEP: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (s_apb_pwdata > `BCP_MIN_MOD_SEP_MAX);
      end
      `BCP_REG_E_LO, `BCP_REG_E_HI: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (s_apb_pwdata > `BCP_ENERGY_MAX);
      end
      `BCP_REG_CAL_ADDR: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (s_apb_pwdata > `BCP_CAL_ADDR_MAX);
      end
      `BCP_REG_LUT_ADDR: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (s_apb_pwdata > `BCP_LUT_ADDR_MAX);
      end
      `BCP_REG_CAL_DATA, `BCP_REG_LUT_DATA: decode_idle_only = 1'b1;
      `BCP_REG_HIST_BASE: begin
        decode_idle_only   = 1'b1;
        decode_range_error = |s_apb_pwdata[HIST_ALIGN_W-1:0];
      end
      `BCP_REG_RADIAL_BINS: begin
        decode_idle_only = 1'b1;
        decode_range_error = (s_apb_pwdata < `BCP_RADIAL_BINS_MIN) |
            (s_apb_pwdata > `BCP_RADIAL_BINS_MAX);
      end
      `BCP_REG_TOF_BINS: begin
        decode_idle_only = 1'b1;
        decode_range_error = (s_apb_pwdata < `BCP_TOF_BINS_MIN) |
            (s_apb_pwdata > `BCP_TOF_BINS_MAX);
      end
      `BCP_REG_TOF_BIN_W: begin
        decode_idle_only = 1'b1;
        decode_range_error = (s_apb_pwdata < `BCP_TOF_BIN_W_MIN) |
            (s_apb_pwdata > `BCP_TOF_BIN_W_MAX);
      end
      `BCP_REG_NUM_PLANES: begin
        decode_idle_only = 1'b1;
        decode_range_error = (s_apb_pwdata < `BCP_NUM_PLANES_MIN) |
            (s_apb_pwdata > `BCP_NUM_PLANES_MAX);
      end
      `BCP_REG_LIST_BASE: begin
        decode_idle_only   = 1'b1;
        decode_range_error = (|s_apb_pwdata[LIST_ALIGN_W-1:0]) | list_beyond;
      end
      `BCP_REG_LIST_SIZE: begin
        decode_idle_only = 1'b1;
        decode_range_error = (|s_apb_pwdata[LIST_ALIGN_W-1:0]) |
            (s_apb_pwdata < `BCP_LIST_SIZE_MIN) | (s_apb_pwdata <= list_tail_value) | list_beyond;
      end
      `BCP_REG_LIST_TAIL: begin
        decode_range_error = (|s_apb_pwdata[TAIL_ALIGN_W-1:0]) | (s_apb_pwdata >= list_size_value);
      end
      default: ;
    endcase
  end

  // The decode is captured in every selected cycle and used in the access
  // phase, so prdata and pslverr come from flops. A setup phase held in reset
  // still decodes, because these flops have no reset.
  always @(posedge clk) begin
    if (s_apb_psel) begin
      apb_address_reg     <= apb_address;
      apb_write_reg       <= s_apb_pwrite;
      apb_wdata_reg       <= s_apb_pwdata;
      apb_rdata_reg       <= read_value;
      apb_unmapped_reg    <= decode_unmapped;
      apb_read_only_reg   <= decode_read_only;
      apb_idle_only_reg   <= decode_idle_only;
      apb_range_error_reg <= decode_range_error;
    end
  end

  // access phase
  assign apb_access = s_apb_psel & s_apb_penable;
  assign apb_run_refused = (apb_address_reg == `BCP_REG_RUN) & apb_wdata_reg[`BCP_RUN_RUN] &
      draining_reg;
  assign apb_table_lut = (apb_address_reg == `BCP_REG_LUT_DATA);
  assign apb_table = (apb_address_reg == `BCP_REG_CAL_DATA) | apb_table_lut;
  assign apb_table_refused = apb_table & ~idle_reg;
  assign apb_error = apb_unmapped_reg | apb_table_refused | (apb_write_reg & (apb_read_only_reg |
      apb_range_error_reg | (apb_idle_only_reg & ~idle_reg) | apb_run_refused));
  assign apb_complete = apb_access & ~table_hold;
  assign write_accept = apb_complete & apb_write_reg & ~apb_error;

  assign s_apb_prdata = apb_table ? table_rdata : apb_rdata_reg;
  assign s_apb_pready = ~table_hold;
  assign s_apb_pslverr = apb_access & apb_error;

  // Table writes are posted and complete without wait states. The next
  // access comes two cycles later at the earliest, by when a write has its
  // done, so a back-to-back window access starts in the done cycle and the
  // request stays high into the new operation. A read waits for its data.
  assign table_access = apb_access & apb_table & ~apb_error;
  assign table_done = table_lut_reg ? lut_done : cal_done;
  assign table_free = ~table_request_reg | table_done;
  assign table_start = table_access & ~table_read_reg & table_free;
  assign table_hold = table_access & ~(apb_write_reg ? table_free : (table_read_reg & table_done));
  assign table_rdata = table_lut_reg ? {{(DATA_W - LUT_DATA_W) {1'b0}}, lut_rdata} :
      {{(DATA_W - CAL_DATA_W) {1'b0}}, cal_rdata};

  always @* begin
    table_request_next = table_request_reg & ~table_done;
    table_read_next    = table_read_reg & ~table_done;
    table_lut_next     = table_lut_reg;
    table_write_next   = table_write_reg;
    table_address_next = table_address_reg;
    table_wdata_next   = table_wdata_reg;
    cal_address_next   = cal_address_reg;
    lut_address_next   = lut_address_reg;

    if (table_start) begin
      table_request_next = 1'b1;
      table_read_next    = ~apb_write_reg;
      table_lut_next     = apb_table_lut;
      table_write_next   = apb_write_reg;
      table_wdata_next   = apb_wdata_reg[CAL_DATA_W-1:0];
      if (apb_table_lut) begin
        table_address_next = {{(CAL_ADDR_W - LUT_ADDR_W) {1'b0}}, lut_address_reg};
        lut_address_next   = lut_address_reg + 1'b1;
      end else begin
        table_address_next = cal_address_reg;
        cal_address_next = (cal_address_reg == CAL_ADDR_MAX[CAL_ADDR_W-1:0]) ?
            {CAL_ADDR_W{1'b0}} : cal_address_reg + 1'b1;
      end
    end

    if (write_accept && apb_address_reg == `BCP_REG_CAL_ADDR) begin
      cal_address_next = apb_wdata_reg[CAL_ADDR_W-1:0];
    end
    if (write_accept && apb_address_reg == `BCP_REG_LUT_ADDR) begin
      lut_address_next = apb_wdata_reg[LUT_ADDR_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_request_reg <= 1'b0;
      table_read_reg    <= 1'b0;
      cal_address_reg   <= {CAL_ADDR_W{1'b0}};
      lut_address_reg   <= {LUT_ADDR_W{1'b0}};
    end else begin
      table_request_reg <= table_request_next;
      table_read_reg    <= table_read_next;
      cal_address_reg   <= cal_address_next;
      lut_address_reg   <= lut_address_next;
    end
  end

  always @(posedge clk) begin
    table_lut_reg     <= table_lut_next;
    table_write_reg   <= table_write_next;
    table_address_reg <= table_address_next;
    table_wdata_reg   <= table_wdata_next;
  end

  // run state
  assign run_write = write_accept & (apb_address_reg == `BCP_REG_RUN);

  always @* begin
    state_next = state_reg;
    run_start  = idle_reg & run_write & apb_wdata_reg[`BCP_RUN_RUN];
    drain_end  = draining_reg & all_idle_reg & all_idle_last_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (run_start) state_next = STATE_RUNNING;
      end
      STATE_RUNNING: begin
        if (run_write & ~apb_wdata_reg[`BCP_RUN_RUN]) state_next = STATE_DRAINING;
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
  // event still in the counter pipeline holds it off, so every event of the
  // run is counted before DONE.
  assign units_idle = merge_closed & coinc_idle & list_idle & hist_idle & axi_idle;
  assign all_idle_next = draining_reg & units_idle & ~event_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      all_idle_reg      <= 1'b0;
      all_idle_last_reg <= 1'b0;
      prescale_reg      <= {PRESCALE_W{1'b0}};
      us_tick_reg       <= 1'b0;
    end else begin
      state_reg         <= state_next;
      all_idle_reg      <= all_idle_next;
      all_idle_last_reg <= all_idle_reg;
      prescale_reg      <= prescale_reg + 1'b1;
      us_tick_reg       <= &prescale_reg;
    end
  end

  // configuration
  always @* begin
    list_en_next        = list_en_reg;
    hist_en_next        = hist_en_reg;
    delay_mode_next     = delay_mode_reg;
    module_en_next      = module_en_reg;
    link_timeout_next   = link_timeout_reg;
    coinc_win_next      = coinc_win_reg;
    delay_ofs_next      = delay_ofs_reg;
    policy_next         = policy_reg;
    min_mod_sep_next    = min_mod_sep_reg;
    e_lo_next           = e_lo_reg;
    e_hi_next           = e_hi_reg;
    hist_base_next      = hist_base_reg;
    radial_bins_next    = radial_bins_reg;
    tof_bins_next       = tof_bins_reg;
    tof_bin_w_next      = tof_bin_w_reg;
    num_planes_next     = num_planes_reg;
    list_base_next      = list_base_reg;
    list_size_next      = list_size_reg;
    list_tail_next      = list_tail_reg;
    list_irq_level_next = list_irq_level_reg;
    irq_en_next         = irq_en_reg;

    if (write_accept) begin
      case (apb_address_reg)
        `BCP_REG_CONFIG: begin
          list_en_next    = apb_wdata_reg[`BCP_CONFIG_LIST_EN];
          hist_en_next    = apb_wdata_reg[`BCP_CONFIG_HIST_EN];
          delay_mode_next = apb_wdata_reg[`BCP_CONFIG_DELAY_MODE];
        end
        `BCP_REG_IRQ_EN: irq_en_next = apb_wdata_reg[IRQ_W-1:0];
        `BCP_REG_MODULE_EN: module_en_next = apb_wdata_reg[LANES-1:0];
        `BCP_REG_LINK_TIMEOUT: link_timeout_next = apb_wdata_reg[TIMEOUT_W-1:0];
        `BCP_REG_COINC_WIN: coinc_win_next = apb_wdata_reg[WIN_W-1:0];
        `BCP_REG_DELAY_OFS: delay_ofs_next = apb_wdata_reg[DELAY_OFS_W-1:0];
        `BCP_REG_POLICY: policy_next = apb_wdata_reg[POLICY_W-1:0];
        `BCP_REG_MIN_MOD_SEP: min_mod_sep_next = apb_wdata_reg[SEP_W-1:0];
        `BCP_REG_E_LO: e_lo_next = apb_wdata_reg[ENERGY_W-1:0];
        `BCP_REG_E_HI: e_hi_next = apb_wdata_reg[ENERGY_W-1:0];
        `BCP_REG_HIST_BASE: hist_base_next = apb_wdata_reg[ADDR_W-1:HIST_ALIGN_W];
        `BCP_REG_RADIAL_BINS: radial_bins_next = apb_wdata_reg[RADIAL_W-1:0];
        `BCP_REG_TOF_BINS: tof_bins_next = apb_wdata_reg[TOF_BINS_W-1:0];
        `BCP_REG_TOF_BIN_W: tof_bin_w_next = apb_wdata_reg[TOF_BIN_W_W-1:0];
        `BCP_REG_NUM_PLANES: num_planes_next = apb_wdata_reg[PLANES_W-1:0];
        `BCP_REG_LIST_BASE: list_base_next = apb_wdata_reg[ADDR_W-1:LIST_ALIGN_W];
        `BCP_REG_LIST_SIZE: list_size_next = apb_wdata_reg[ADDR_W-1:LIST_ALIGN_W];
        `BCP_REG_LIST_TAIL: list_tail_next = apb_wdata_reg[ADDR_W-1:TAIL_ALIGN_W];
        `BCP_REG_LIST_IRQ_LEVEL: list_irq_level_next = apb_wdata_reg;
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      list_en_reg        <= CONFIG_RESET[`BCP_CONFIG_LIST_EN];
      hist_en_reg        <= CONFIG_RESET[`BCP_CONFIG_HIST_EN];
      delay_mode_reg     <= CONFIG_RESET[`BCP_CONFIG_DELAY_MODE];
      module_en_reg      <= `BCP_MODULE_EN_RESET;
      link_timeout_reg   <= `BCP_LINK_TIMEOUT_RESET;
      coinc_win_reg      <= `BCP_COINC_WIN_RESET;
      delay_ofs_reg      <= `BCP_DELAY_OFS_RESET;
      policy_reg         <= `BCP_POLICY_TAKE_ALL_GOODS;
      min_mod_sep_reg    <= `BCP_MIN_MOD_SEP_RESET;
      e_lo_reg           <= `BCP_E_LO_RESET;
      e_hi_reg           <= `BCP_E_HI_RESET;
      hist_base_reg      <= {(ADDR_W - HIST_ALIGN_W) {1'b0}};
      radial_bins_reg    <= `BCP_RADIAL_BINS_RESET;
      tof_bins_reg       <= `BCP_TOF_BINS_RESET;
      tof_bin_w_reg      <= `BCP_TOF_BIN_W_RESET;
      num_planes_reg     <= `BCP_NUM_PLANES_RESET;
      list_base_reg      <= {(ADDR_W - LIST_ALIGN_W) {1'b0}};
      list_size_reg      <= LIST_SIZE_RESET[ADDR_W-1:LIST_ALIGN_W];
      list_tail_reg      <= {(ADDR_W - TAIL_ALIGN_W) {1'b0}};
      list_irq_level_reg <= {ADDR_W{1'b0}};
      irq_en_reg         <= {IRQ_W{1'b0}};
    end else begin
      list_en_reg        <= list_en_next;
      hist_en_reg        <= hist_en_next;
      delay_mode_reg     <= delay_mode_next;
      module_en_reg      <= module_en_next;
      link_timeout_reg   <= link_timeout_next;
      coinc_win_reg      <= coinc_win_next;
      delay_ofs_reg      <= delay_ofs_next;
      policy_reg         <= policy_next;
      min_mod_sep_reg    <= min_mod_sep_next;
      e_lo_reg           <= e_lo_next;
      e_hi_reg           <= e_hi_next;
      hist_base_reg      <= hist_base_next;
      radial_bins_reg    <= radial_bins_next;
      tof_bins_reg       <= tof_bins_next;
      tof_bin_w_reg      <= tof_bin_w_next;
      num_planes_reg     <= num_planes_next;
      list_base_reg      <= list_base_next;
      list_size_reg      <= list_size_next;
      list_tail_reg      <= list_tail_next;
      list_irq_level_reg <= list_irq_level_next;
      irq_en_reg         <= irq_en_next;
    end
  end

  // event capture
  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      lane_single_reg     <= {LANES{1'b0}};
      lane_drop_reg       <= {LANES{1'b0}};
      lane_overflow_reg   <= {LANES{1'b0}};
      lane_timeout_reg    <= {LANES{1'b0}};
      lane_link_error_reg <= {LANES{1'b0}};
      event_reg           <= {EVENTS{1'b0}};
      saturated_reg       <= {SATURATED_W{1'b0}};
    end else begin
      lane_single_reg                    <= single_in;
      lane_drop_reg                      <= drop;
      lane_overflow_reg                  <= overflow;
      lane_timeout_reg                   <= timeout;
      lane_link_error_reg                <= link_error;
      event_reg[EVENT_ACCEPTED]          <= accepted;
      event_reg[EVENT_REJECTED]          <= rejected;
      event_reg[EVENT_RESORT_DROP]       <= resort_drop;
      event_reg[EVENT_PROMPT_PAIR]       <= prompt_pair;
      event_reg[EVENT_DELAYED_PAIR]      <= delayed_pair;
      event_reg[EVENT_PROMPT_MULTIPLE]   <= prompt_multiple;
      event_reg[EVENT_DELAYED_MULTIPLE]  <= delayed_multiple;
      event_reg[EVENT_PROMPT_TRUNCATED]  <= prompt_truncated;
      event_reg[EVENT_DELAYED_TRUNCATED] <= delayed_truncated;
      event_reg[EVENT_DELAY_OVERFLOW]    <= delay_overflow;
      event_reg[EVENT_OUT_OF_RANGE]      <= out_of_range;
      event_reg[EVENT_LIST_LOST]         <= list_lost;
      event_reg[EVENT_BUS_ERROR_WRITE]   <= bus_error_write;
      event_reg[EVENT_BUS_ERROR_READ]    <= bus_error_read;
      saturated_reg                      <= saturated;
    end
  end

  // lane group sums
  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      single_group_next[GROUP_SUM_W*group+:GROUP_SUM_W] =
          count_group(lane_single_reg[GROUP_W*group+:GROUP_W]);
      drop_group_next[GROUP_SUM_W*group+:GROUP_SUM_W] =
          count_group(lane_drop_reg[GROUP_W*group+:GROUP_W]);
      overflow_group_next[GROUP_SUM_W*group+:GROUP_SUM_W] =
          count_group(lane_overflow_reg[GROUP_W*group+:GROUP_W]);
    end
  end

  // increments
  always @* begin
    increment_next = {(COUNTERS * INCREMENT_W) {1'b0}};

    increment_next[INCREMENT_W*COUNT_SINGLES_IN+:INCREMENT_W] = add_groups(single_group_reg);
    increment_next[INCREMENT_W*COUNT_ACCEPTED] = event_delay_reg[EVENT_ACCEPTED];
    increment_next[INCREMENT_W*COUNT_REJECTED] = event_delay_reg[EVENT_REJECTED];
    increment_next[INCREMENT_W*COUNT_DROPPED+:INCREMENT_W] = add_groups(drop_group_reg) +
        one_event(event_delay_reg[EVENT_RESORT_DROP]);
    increment_next[INCREMENT_W*COUNT_SORTER_OVERFLOWS+:INCREMENT_W] =
        add_groups(overflow_group_reg);
    increment_next[INCREMENT_W*COUNT_PROMPTS] = event_delay_reg[EVENT_PROMPT_PAIR];
    increment_next[INCREMENT_W*COUNT_DELAYS] = event_delay_reg[EVENT_DELAYED_PAIR];
    increment_next[INCREMENT_W*COUNT_PROMPT_MULTIPLES] = event_delay_reg[EVENT_PROMPT_MULTIPLE];
    increment_next[INCREMENT_W*COUNT_DELAYED_MULTIPLES] = event_delay_reg[EVENT_DELAYED_MULTIPLE];
    increment_next[INCREMENT_W*COUNT_PROMPT_TRUNCATED] = event_delay_reg[EVENT_PROMPT_TRUNCATED];
    increment_next[INCREMENT_W*COUNT_DELAYED_TRUNCATED] = event_delay_reg[EVENT_DELAYED_TRUNCATED];
    increment_next[INCREMENT_W*COUNT_DELAY_OVERFLOWS] = event_delay_reg[EVENT_DELAY_OVERFLOW];
    increment_next[INCREMENT_W*COUNT_OUT_OF_RANGE] = event_delay_reg[EVENT_OUT_OF_RANGE];
    increment_next[INCREMENT_W*COUNT_SATURATED+:SATURATED_W] = saturated_delay_reg;
    increment_next[INCREMENT_W*COUNT_LIST_LOST] = event_delay_reg[EVENT_LIST_LOST];
    increment_next[INCREMENT_W*COUNT_BUS_ERRORS+:INCREMENT_W] = one_event(
        event_delay_reg[EVENT_BUS_ERROR_WRITE]) + one_event(event_delay_reg[EVENT_BUS_ERROR_READ]);
  end

  // counters
  always @* begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      counter_next[COUNTER_W*counter+:COUNTER_W] = counter_reg[COUNTER_W*counter+:COUNTER_W] +
          {{(COUNTER_W - INCREMENT_W) {1'b0}}, increment_reg[INCREMENT_W*counter+:INCREMENT_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      single_group_reg    <= {(GROUPS * GROUP_SUM_W) {1'b0}};
      drop_group_reg      <= {(GROUPS * GROUP_SUM_W) {1'b0}};
      overflow_group_reg  <= {(GROUPS * GROUP_SUM_W) {1'b0}};
      event_delay_reg     <= {EVENTS{1'b0}};
      saturated_delay_reg <= {SATURATED_W{1'b0}};
      increment_reg       <= {(COUNTERS * INCREMENT_W) {1'b0}};
      counter_reg         <= {(COUNTERS * COUNTER_W) {1'b0}};
    end else begin
      single_group_reg    <= single_group_next;
      drop_group_reg      <= drop_group_next;
      overflow_group_reg  <= overflow_group_next;
      event_delay_reg     <= event_reg;
      saturated_delay_reg <= saturated_reg;
      increment_reg       <= increment_next;
      counter_reg         <= counter_next;
    end
  end

  assign event_pending = (|lane_single_reg) | (|lane_drop_reg) | (|lane_overflow_reg) |
      (|lane_timeout_reg) | (|lane_link_error_reg) | (|event_reg) | (|saturated_reg) |
      (|single_group_reg) | (|drop_group_reg) | (|overflow_group_reg) | (|event_delay_reg) |
      (|saturated_delay_reg) | (|increment_reg);

  // list level
  assign list_fill = (list_head >= list_tail_value) ? list_head - list_tail_value :
      list_head - list_tail_value + list_size_value;
  assign list_level_hit = (list_irq_level_reg != {ADDR_W{1'b0}}) &
      (list_fill >= list_irq_level_reg);

  // status and interrupts
  assign bus_error_event = event_reg[EVENT_BUS_ERROR_WRITE] | event_reg[EVENT_BUS_ERROR_READ];

  always @* begin
    irq_set                      = {IRQ_W{1'b0}};
    irq_set[`BCP_IRQ_DONE]       = drain_end;
    irq_set[`BCP_IRQ_LIST_LEVEL] = list_level_hit;
    irq_set[`BCP_IRQ_LIST_LOSS]  = event_reg[EVENT_LIST_LOST];
    irq_set[`BCP_IRQ_LINK]       = (|lane_timeout_reg) | (|lane_link_error_reg);
    irq_set[`BCP_IRQ_DROP]       = |lane_drop_reg;
    irq_set[`BCP_IRQ_BUS_ERROR]  = bus_error_event;

    irq_clear                    = {IRQ_W{1'b0}};
    if (write_accept && apb_address_reg == `BCP_REG_IRQ_STATUS) begin
      irq_clear = apb_wdata_reg[IRQ_W-1:0];
    end

    // a source that fires in the clearing cycle keeps its bit
    irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;

    done_next = done_reg;
    bus_error_next = bus_error_reg | bus_error_event;
    timeout_status_next = timeout_status_reg | lane_timeout_reg;
    link_error_status_next = link_error_status_reg | lane_link_error_reg;
    drop_status_next = drop_status_reg | lane_drop_reg;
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
      irq_reg               <= |(irq_status_reg & irq_en_reg);
    end
  end

  // outputs
  assign run_state      = state_reg;
  assign us_tick        = us_tick_reg;
  assign list_en        = list_en_reg;
  assign hist_en        = hist_en_reg;
  assign delay_mode     = delay_mode_reg;
  assign module_en      = module_en_reg;
  assign link_timeout   = link_timeout_reg;
  assign coinc_win      = coinc_win_reg;
  assign delay_ofs      = delay_ofs_reg;
  assign policy         = policy_reg;
  assign min_mod_sep    = min_mod_sep_reg;
  assign e_lo           = e_lo_reg;
  assign e_hi           = e_hi_reg;
  assign hist_base      = hist_base_value;
  assign radial_bins    = radial_bins_reg;
  assign tof_bins       = tof_bins_reg;
  assign tof_bin_w      = tof_bin_w_reg;
  assign num_planes     = num_planes_reg;
  assign list_base      = list_base_value;
  assign list_size      = list_size_value;
  assign list_tail      = list_tail_value;
  assign list_irq_level = list_irq_level_reg;
  assign cal_request    = table_request_reg & ~table_lut_reg;
  assign cal_write      = table_write_reg;
  assign cal_addr       = table_address_reg;
  assign cal_wdata      = table_wdata_reg;
  assign lut_request    = table_request_reg & table_lut_reg;
  assign lut_write      = table_write_reg;
  assign lut_addr       = table_address_reg[LUT_ADDR_W-1:0];
  assign lut_wdata      = table_wdata_reg[LUT_DATA_W-1:0];
  assign irq            = irq_reg;

endmodule
