`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs_apb (
    input                                     clk,
    input                                     rst_n,
    input                                     s_apb_psel,
    input                                     s_apb_penable,
    input                                     s_apb_pwrite,
    // bits 1..0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  [             `BCP_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [                            31:0] s_apb_pwdata,
    output [                            31:0] s_apb_prdata,
    output                                    s_apb_pready,
    output                                    s_apb_pslverr,
    input                                     idle,
    input                                     running,
    input                                     draining,
    input  [            `BCP_RUN_STATE_W-1:0] state,
    input                                     done,
    input                                     bus_error,
    input  [                  `BCP_IRQ_W-1:0] irq_status,
    input  [                `BCP_NUM_MOD-1:0] timeout_status,
    input  [                `BCP_NUM_MOD-1:0] link_error_status,
    input  [                `BCP_NUM_MOD-1:0] drop_status,
    input  [`BCP_COUNTERS*`BCP_COUNTER_W-1:0] counters,
    input  [                 `BCP_ADDR_W-1:0] list_head,
    input  [                `BCP_GXTAL_W-1:0] cal_address,
    input  [             `BCP_LUT_ADDR_W-1:0] lut_address,
    input                                     table_hold,
    input  [                            31:0] table_rdata,
    output                                    apb_access,
    output                                    apb_write,
    output                                    apb_table,
    output                                    apb_table_lut,
    output                                    apb_error,
    output                                    write_accept,
    output [             `BCP_APB_ADDR_W-1:0] write_address,
    output [             `BCP_CAL_DATA_W-1:0] write_data,
    output                                    list_en,
    output                                    hist_en,
    output                                    delay_mode,
    output [                `BCP_NUM_MOD-1:0] module_en,
    output [              `BCP_TIMEOUT_W-1:0] link_timeout,
    output [                  `BCP_WIN_W-1:0] coinc_win,
    output [            `BCP_DELAY_OFS_W-1:0] delay_ofs,
    output [               `BCP_POLICY_W-1:0] policy,
    output [                  `BCP_SEP_W-1:0] min_mod_sep,
    output [               `BCP_ENERGY_W-1:0] e_lo,
    output [               `BCP_ENERGY_W-1:0] e_hi,
    output [                 `BCP_ADDR_W-1:0] hist_base,
    output [               `BCP_RADIAL_W-1:0] radial_bins,
    output [             `BCP_TOF_BINS_W-1:0] tof_bins,
    output [            `BCP_TOF_BIN_W_W-1:0] tof_bin_w,
    output [               `BCP_PLANES_W-1:0] num_planes,
    output [                 `BCP_ADDR_W-1:0] list_base,
    output [                 `BCP_ADDR_W-1:0] list_size,
    output [                 `BCP_ADDR_W-1:0] list_tail,
    output [                 `BCP_ADDR_W-1:0] list_irq_level,
    output [                  `BCP_IRQ_W-1:0] irq_en
);

  localparam DATA_W = 32;
  localparam APB_ADDR_W = `BCP_APB_ADDR_W;
  localparam ADDR_W = `BCP_ADDR_W;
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
  localparam LUT_ADDR_W = `BCP_LUT_ADDR_W;
  localparam COUNTER_W = `BCP_COUNTER_W;
  localparam COUNTER_INDEX_W = 4;
  localparam COUNTER_BASE_W = APB_ADDR_W - COUNTER_INDEX_W - 2;

  localparam [2:0] CONFIG_RESET = `BCP_CONFIG_RESET;
  localparam [ADDR_W-1:0] LIST_SIZE_RESET = `BCP_LIST_SIZE_RESET;
  localparam [APB_ADDR_W-1:0] COUNTER_FIRST = `BCP_REG_SINGLES_IN;

  // apb capture
  reg  [       APB_ADDR_W-1:0] apb_address_reg;
  reg                          apb_write_reg;
  reg  [           DATA_W-1:0] apb_rdata_reg;
  reg                          apb_unmapped_reg;
  reg                          apb_read_only_reg;
  reg                          apb_idle_only_reg;
  reg                          apb_range_error_reg;
  reg                          apb_run_start_reg;
  wire [       APB_ADDR_W-1:0] apb_address;
  wire [        COUNTER_W-1:0] counter_value;
  wire                         counter_hit;
  wire [  COUNTER_INDEX_W-1:0] counter_index;
  reg  [           DATA_W-1:0] read_value;
  reg                          decode_unmapped;
  reg                          decode_read_only;
  reg                          decode_idle_only;
  reg                          decode_range_error;
  wire [             ADDR_W:0] base_end;
  wire [             ADDR_W:0] size_end;
  wire                         base_beyond;
  wire                         size_beyond;
  wire                         timeout_error;
  wire                         coinc_win_error;
  wire                         delay_ofs_error;
  wire                         policy_error;
  wire                         min_mod_sep_error;
  wire                         energy_error;
  wire                         cal_address_error;
  wire                         lut_address_error;
  wire                         hist_base_error;
  wire                         radial_bins_error;
  wire                         tof_bins_error;
  wire                         tof_bin_w_error;
  wire                         num_planes_error;
  wire                         list_base_error;
  wire                         list_size_error;
  wire                         list_tail_error;
  wire                         apb_run_refused;
  wire                         apb_table_refused;
  wire                         apb_complete;

  // configuration
  reg                          list_en_reg;
  reg                          list_en_next;
  reg                          hist_en_reg;
  reg                          hist_en_next;
  reg                          delay_mode_reg;
  reg                          delay_mode_next;
  reg  [            LANES-1:0] module_en_reg;
  reg  [            LANES-1:0] module_en_next;
  reg  [        TIMEOUT_W-1:0] link_timeout_reg;
  reg  [        TIMEOUT_W-1:0] link_timeout_next;
  reg  [            WIN_W-1:0] coinc_win_reg;
  reg  [            WIN_W-1:0] coinc_win_next;
  reg  [      DELAY_OFS_W-1:0] delay_ofs_reg;
  reg  [      DELAY_OFS_W-1:0] delay_ofs_next;
  reg  [         POLICY_W-1:0] policy_reg;
  reg  [         POLICY_W-1:0] policy_next;
  reg  [            SEP_W-1:0] min_mod_sep_reg;
  reg  [            SEP_W-1:0] min_mod_sep_next;
  reg  [         ENERGY_W-1:0] e_lo_reg;
  reg  [         ENERGY_W-1:0] e_lo_next;
  reg  [         ENERGY_W-1:0] e_hi_reg;
  reg  [         ENERGY_W-1:0] e_hi_next;
  reg  [ADDR_W-1:HIST_ALIGN_W] hist_base_reg;
  reg  [ADDR_W-1:HIST_ALIGN_W] hist_base_next;
  reg  [         RADIAL_W-1:0] radial_bins_reg;
  reg  [         RADIAL_W-1:0] radial_bins_next;
  reg  [       TOF_BINS_W-1:0] tof_bins_reg;
  reg  [       TOF_BINS_W-1:0] tof_bins_next;
  reg  [      TOF_BIN_W_W-1:0] tof_bin_w_reg;
  reg  [      TOF_BIN_W_W-1:0] tof_bin_w_next;
  reg  [         PLANES_W-1:0] num_planes_reg;
  reg  [         PLANES_W-1:0] num_planes_next;
  reg  [ADDR_W-1:LIST_ALIGN_W] list_base_reg;
  reg  [ADDR_W-1:LIST_ALIGN_W] list_base_next;
  reg  [ADDR_W-1:LIST_ALIGN_W] list_size_reg;
  reg  [ADDR_W-1:LIST_ALIGN_W] list_size_next;
  reg  [ADDR_W-1:TAIL_ALIGN_W] list_tail_reg;
  reg  [ADDR_W-1:TAIL_ALIGN_W] list_tail_next;
  reg  [           ADDR_W-1:0] list_irq_level_reg;
  reg  [           ADDR_W-1:0] list_irq_level_next;
  reg  [            IRQ_W-1:0] irq_en_reg;
  reg  [            IRQ_W-1:0] irq_en_next;
  wire [           ADDR_W-1:0] hist_base_value;
  wire [           ADDR_W-1:0] list_base_value;
  wire [           ADDR_W-1:0] list_size_value;
  wire [           ADDR_W-1:0] list_tail_value;

  assign hist_base_value = {hist_base_reg, {HIST_ALIGN_W{1'b0}}};
  assign list_base_value = {list_base_reg, {LIST_ALIGN_W{1'b0}}};
  assign list_size_value = {list_size_reg, {LIST_ALIGN_W{1'b0}}};
  assign list_tail_value = {list_tail_reg, {TAIL_ALIGN_W{1'b0}}};

  // read mux
  assign apb_address = {s_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign counter_hit = (apb_address[APB_ADDR_W-1:APB_ADDR_W-COUNTER_BASE_W] ==
                        COUNTER_FIRST[APB_ADDR_W-1:APB_ADDR_W-COUNTER_BASE_W]);
  assign counter_index = apb_address[2+:COUNTER_INDEX_W];
  assign counter_value = counters[{counter_index, 5'd0}+:COUNTER_W];

  always @* begin
    read_value      = {DATA_W{1'b0}};
    decode_unmapped = 1'b0;

    case (apb_address)
      `BCP_REG_ID:                          read_value = `BCP_ID_VALUE;
      `BCP_REG_RUN:                         read_value[`BCP_RUN_RUN] = running;
      `BCP_REG_CONFIG: begin
        read_value[`BCP_CONFIG_LIST_EN]    = list_en_reg;
        read_value[`BCP_CONFIG_HIST_EN]    = hist_en_reg;
        read_value[`BCP_CONFIG_DELAY_MODE] = delay_mode_reg;
      end
      `BCP_REG_STATUS: begin
        read_value[`BCP_STATUS_STATE]     = state;
        read_value[`BCP_STATUS_DONE]      = done;
        read_value[`BCP_STATUS_BUS_ERROR] = bus_error;
      end
      `BCP_REG_IRQ_STATUS:                  read_value[IRQ_W-1:0] = irq_status;
      `BCP_REG_IRQ_EN:                      read_value[IRQ_W-1:0] = irq_en_reg;
      `BCP_REG_MODULE_EN:                   read_value[LANES-1:0] = module_en_reg;
      `BCP_REG_LINK_TIMEOUT:                read_value[TIMEOUT_W-1:0] = link_timeout_reg;
      `BCP_REG_COINC_WIN:                   read_value[WIN_W-1:0] = coinc_win_reg;
      `BCP_REG_DELAY_OFS:                   read_value[DELAY_OFS_W-1:0] = delay_ofs_reg;
      `BCP_REG_POLICY:                      read_value[POLICY_W-1:0] = policy_reg;
      `BCP_REG_MIN_MOD_SEP:                 read_value[SEP_W-1:0] = min_mod_sep_reg;
      `BCP_REG_E_LO:                        read_value[ENERGY_W-1:0] = e_lo_reg;
      `BCP_REG_E_HI:                        read_value[ENERGY_W-1:0] = e_hi_reg;
      `BCP_REG_CAL_ADDR:                    read_value[CAL_ADDR_W-1:0] = cal_address;
      `BCP_REG_CAL_DATA, `BCP_REG_LUT_DATA: ;
      `BCP_REG_HIST_BASE:                   read_value = hist_base_value;
      `BCP_REG_RADIAL_BINS:                 read_value[RADIAL_W-1:0] = radial_bins_reg;
      `BCP_REG_TOF_BINS:                    read_value[TOF_BINS_W-1:0] = tof_bins_reg;
      `BCP_REG_TOF_BIN_W:                   read_value[TOF_BIN_W_W-1:0] = tof_bin_w_reg;
      `BCP_REG_NUM_PLANES:                  read_value[PLANES_W-1:0] = num_planes_reg;
      `BCP_REG_LUT_ADDR:                    read_value[LUT_ADDR_W-1:0] = lut_address;
      `BCP_REG_LIST_BASE:                   read_value = list_base_value;
      `BCP_REG_LIST_SIZE:                   read_value = list_size_value;
      `BCP_REG_LIST_TAIL:                   read_value = list_tail_value;
      `BCP_REG_LIST_HEAD:                   read_value = list_head;
      `BCP_REG_LIST_IRQ_LEVEL:              read_value = list_irq_level_reg;
      `BCP_REG_TIMEOUT_STATUS:              read_value[LANES-1:0] = timeout_status;
      `BCP_REG_LINK_ERROR_STATUS:           read_value[LANES-1:0] = link_error_status;
      `BCP_REG_DROP_STATUS:                 read_value[LANES-1:0] = drop_status;
      default: begin
        if (counter_hit) read_value = counter_value;
        else decode_unmapped = 1'b1;
      end
    endcase
  end

  // A LIST_BASE or LIST_SIZE write is refused when the ring would pass 2^32,
  // checked against the other register. Ending exactly at 2^32 is allowed.
  assign base_end = {1'b0, list_size_value} + {1'b0, s_apb_pwdata};
  assign size_end = {1'b0, list_base_value} + {1'b0, s_apb_pwdata};
  assign base_beyond = base_end[ADDR_W] & (|base_end[ADDR_W-1:0]);
  assign size_beyond = size_end[ADDR_W] & (|size_end[ADDR_W-1:0]);

  // Every limit is checked on the write data alone, and the address only
  // picks one result. This keeps the address decode off the adders.
  assign timeout_error = (s_apb_pwdata > `BCP_LINK_TIMEOUT_MAX);
  assign coinc_win_error = (s_apb_pwdata < `BCP_COINC_WIN_MIN) |
      (s_apb_pwdata > `BCP_COINC_WIN_MAX);
  assign delay_ofs_error = (s_apb_pwdata < `BCP_DELAY_OFS_MIN) |
      (s_apb_pwdata > `BCP_DELAY_OFS_MAX);
  assign policy_error = (s_apb_pwdata > `BCP_POLICY_MAX);
  assign min_mod_sep_error = (s_apb_pwdata > `BCP_MIN_MOD_SEP_MAX);
  assign energy_error = (s_apb_pwdata > `BCP_ENERGY_MAX);
  assign cal_address_error = (s_apb_pwdata > `BCP_CAL_ADDR_MAX);
  assign lut_address_error = (s_apb_pwdata > `BCP_LUT_ADDR_MAX);
  assign hist_base_error = |s_apb_pwdata[HIST_ALIGN_W-1:0];
  assign radial_bins_error = (s_apb_pwdata < `BCP_RADIAL_BINS_MIN) |
      (s_apb_pwdata > `BCP_RADIAL_BINS_MAX);
  assign tof_bins_error = (s_apb_pwdata < `BCP_TOF_BINS_MIN) | (s_apb_pwdata > `BCP_TOF_BINS_MAX);
  assign tof_bin_w_error = (s_apb_pwdata < `BCP_TOF_BIN_W_MIN) |
      (s_apb_pwdata > `BCP_TOF_BIN_W_MAX);
  assign num_planes_error = (s_apb_pwdata < `BCP_NUM_PLANES_MIN) |
      (s_apb_pwdata > `BCP_NUM_PLANES_MAX);
  assign list_base_error = (|s_apb_pwdata[LIST_ALIGN_W-1:0]) | base_beyond;
  assign list_size_error = (|s_apb_pwdata[LIST_ALIGN_W-1:0]) |
      (s_apb_pwdata < `BCP_LIST_SIZE_MIN) | (s_apb_pwdata <= list_tail_value) | size_beyond;
  assign list_tail_error = (|s_apb_pwdata[TAIL_ALIGN_W-1:0]) | (s_apb_pwdata >= list_size_value);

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
        decode_range_error = timeout_error;
      end
      `BCP_REG_COINC_WIN: begin
        decode_idle_only   = 1'b1;
        decode_range_error = coinc_win_error;
      end
      `BCP_REG_DELAY_OFS: begin
        decode_idle_only   = 1'b1;
        decode_range_error = delay_ofs_error;
      end
      `BCP_REG_POLICY: begin
        decode_idle_only   = 1'b1;
        decode_range_error = policy_error;
      end
      `BCP_REG_MIN_MOD_SEP: begin
        decode_idle_only   = 1'b1;
        decode_range_error = min_mod_sep_error;
      end
      `BCP_REG_E_LO, `BCP_REG_E_HI: begin
        decode_idle_only   = 1'b1;
        decode_range_error = energy_error;
      end
      `BCP_REG_CAL_ADDR: begin
        decode_idle_only   = 1'b1;
        decode_range_error = cal_address_error;
      end
      `BCP_REG_LUT_ADDR: begin
        decode_idle_only   = 1'b1;
        decode_range_error = lut_address_error;
      end
      `BCP_REG_CAL_DATA, `BCP_REG_LUT_DATA: decode_idle_only = 1'b1;
      `BCP_REG_HIST_BASE: begin
        decode_idle_only   = 1'b1;
        decode_range_error = hist_base_error;
      end
      `BCP_REG_RADIAL_BINS: begin
        decode_idle_only   = 1'b1;
        decode_range_error = radial_bins_error;
      end
      `BCP_REG_TOF_BINS: begin
        decode_idle_only   = 1'b1;
        decode_range_error = tof_bins_error;
      end
      `BCP_REG_TOF_BIN_W: begin
        decode_idle_only   = 1'b1;
        decode_range_error = tof_bin_w_error;
      end
      `BCP_REG_NUM_PLANES: begin
        decode_idle_only   = 1'b1;
        decode_range_error = num_planes_error;
      end
      `BCP_REG_LIST_BASE: begin
        decode_idle_only   = 1'b1;
        decode_range_error = list_base_error;
      end
      `BCP_REG_LIST_SIZE: begin
        decode_idle_only   = 1'b1;
        decode_range_error = list_size_error;
      end
      `BCP_REG_LIST_TAIL: decode_range_error = list_tail_error;
      default: ;
    endcase
  end

  // The decode is captured in every cycle and the value taken in the setup
  // phase is used in the access phase, so prdata and pslverr come from flops.
  // Write data is taken from the bus in the access phase, where APB holds it
  // stable. The range checks and the RUN bit of a write are taken in the setup
  // phase, where the data is already valid, to keep the data off the write
  // enables. A setup phase held in reset still decodes, because these flops
  // have no reset.
  always @(posedge clk) begin
    apb_address_reg     <= apb_address;
    apb_write_reg       <= s_apb_pwrite;
    apb_rdata_reg       <= read_value;
    apb_unmapped_reg    <= decode_unmapped;
    apb_read_only_reg   <= decode_read_only;
    apb_idle_only_reg   <= decode_idle_only;
    apb_range_error_reg <= decode_range_error;
    apb_run_start_reg   <= (apb_address == `BCP_REG_RUN) & s_apb_pwdata[`BCP_RUN_RUN];
  end


  // access phase
  assign apb_access = s_apb_psel & s_apb_penable;
  assign apb_run_refused = apb_run_start_reg & draining;
  assign apb_table_lut = (apb_address_reg == `BCP_REG_LUT_DATA);
  assign apb_table = (apb_address_reg == `BCP_REG_CAL_DATA) | apb_table_lut;
  assign apb_table_refused = apb_table & ~idle;
  assign apb_error = apb_unmapped_reg | apb_table_refused | (apb_write_reg & (apb_read_only_reg |
      apb_range_error_reg | (apb_idle_only_reg & ~idle) | apb_run_refused));
  assign apb_complete = apb_access & ~table_hold;
  assign write_accept = apb_complete & apb_write_reg & ~apb_error;

  assign s_apb_prdata = apb_table ? table_rdata : apb_rdata_reg;
  assign s_apb_pready = ~table_hold;
  assign s_apb_pslverr = apb_access & apb_error;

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
          list_en_next    = s_apb_pwdata[`BCP_CONFIG_LIST_EN];
          hist_en_next    = s_apb_pwdata[`BCP_CONFIG_HIST_EN];
          delay_mode_next = s_apb_pwdata[`BCP_CONFIG_DELAY_MODE];
        end
        `BCP_REG_IRQ_EN: irq_en_next = s_apb_pwdata[IRQ_W-1:0];
        `BCP_REG_MODULE_EN: module_en_next = s_apb_pwdata[LANES-1:0];
        `BCP_REG_LINK_TIMEOUT: link_timeout_next = s_apb_pwdata[TIMEOUT_W-1:0];
        `BCP_REG_COINC_WIN: coinc_win_next = s_apb_pwdata[WIN_W-1:0];
        `BCP_REG_DELAY_OFS: delay_ofs_next = s_apb_pwdata[DELAY_OFS_W-1:0];
        `BCP_REG_POLICY: policy_next = s_apb_pwdata[POLICY_W-1:0];
        `BCP_REG_MIN_MOD_SEP: min_mod_sep_next = s_apb_pwdata[SEP_W-1:0];
        `BCP_REG_E_LO: e_lo_next = s_apb_pwdata[ENERGY_W-1:0];
        `BCP_REG_E_HI: e_hi_next = s_apb_pwdata[ENERGY_W-1:0];
        `BCP_REG_HIST_BASE: hist_base_next = s_apb_pwdata[ADDR_W-1:HIST_ALIGN_W];
        `BCP_REG_RADIAL_BINS: radial_bins_next = s_apb_pwdata[RADIAL_W-1:0];
        `BCP_REG_TOF_BINS: tof_bins_next = s_apb_pwdata[TOF_BINS_W-1:0];
        `BCP_REG_TOF_BIN_W: tof_bin_w_next = s_apb_pwdata[TOF_BIN_W_W-1:0];
        `BCP_REG_NUM_PLANES: num_planes_next = s_apb_pwdata[PLANES_W-1:0];
        `BCP_REG_LIST_BASE: list_base_next = s_apb_pwdata[ADDR_W-1:LIST_ALIGN_W];
        `BCP_REG_LIST_SIZE: list_size_next = s_apb_pwdata[ADDR_W-1:LIST_ALIGN_W];
        `BCP_REG_LIST_TAIL: list_tail_next = s_apb_pwdata[ADDR_W-1:TAIL_ALIGN_W];
        `BCP_REG_LIST_IRQ_LEVEL: list_irq_level_next = s_apb_pwdata;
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

  assign apb_write      = apb_write_reg;
  assign write_address  = apb_address_reg;
  assign write_data     = s_apb_pwdata[`BCP_CAL_DATA_W-1:0];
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
  assign irq_en         = irq_en_reg;

endmodule
