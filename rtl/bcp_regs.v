`include "bcp_defs.vh"
`include "bcp_regmap.vh"

module bcp_regs (
    input                                          clk,
    input                                          rst_n,
    input                                          s_apb_psel,
    input                                          s_apb_penable,
    input                                          s_apb_pwrite,
    input  [                  `BCP_APB_ADDR_W-1:0] s_apb_paddr,
    input  [                                 31:0] s_apb_pwdata,
    output [                                 31:0] s_apb_prdata,
    output                                         s_apb_pready,
    output                                         s_apb_pslverr,
    output [                 `BCP_RUN_STATE_W-1:0] run_state,
    output [    `BCP_NUM_MOD*`BCP_RUN_STATE_W-1:0] lane_run_state,
    output [`BCP_UNIT_COPIES*`BCP_RUN_STATE_W-1:0] unit_run_state,
    output                                         us_tick,
    output                                         list_en,
    output                                         hist_en,
    output                                         delay_mode,
    output [                     `BCP_NUM_MOD-1:0] module_en,
    output [                   `BCP_TIMEOUT_W-1:0] link_timeout,
    output [                       `BCP_WIN_W-1:0] coinc_win,
    output [                 `BCP_DELAY_OFS_W-1:0] delay_ofs,
    output [                    `BCP_POLICY_W-1:0] policy,
    output [                       `BCP_SEP_W-1:0] min_mod_sep,
    output [                    `BCP_ENERGY_W-1:0] e_lo,
    output [                    `BCP_ENERGY_W-1:0] e_hi,
    output [                      `BCP_ADDR_W-1:0] hist_base,
    output [                    `BCP_RADIAL_W-1:0] radial_bins,
    output [                  `BCP_TOF_BINS_W-1:0] tof_bins,
    output [                 `BCP_TOF_BIN_W_W-1:0] tof_bin_w,
    output [                    `BCP_PLANES_W-1:0] num_planes,
    output [                      `BCP_ADDR_W-1:0] list_base,
    output [                      `BCP_ADDR_W-1:0] list_size,
    output [                      `BCP_ADDR_W-1:0] list_tail,
    output [                      `BCP_ADDR_W-1:0] list_irq_level,
    output                                         cal_request,
    output                                         cal_write,
    output [                     `BCP_GXTAL_W-1:0] cal_addr,
    output [                  `BCP_CAL_DATA_W-1:0] cal_wdata,
    input                                          cal_done,
    input  [                  `BCP_CAL_DATA_W-1:0] cal_rdata,
    output                                         lut_request,
    output                                         lut_write,
    output [                  `BCP_LUT_ADDR_W-1:0] lut_addr,
    output [                  `BCP_LUT_DATA_W-1:0] lut_wdata,
    input                                          lut_done,
    input  [                  `BCP_LUT_DATA_W-1:0] lut_rdata,
    input  [                      `BCP_ADDR_W-1:0] list_head,
    input  [                      `BCP_GROUPS-1:0] single_in,
    input  [                      `BCP_GROUPS-1:0] drop,
    input  [                      `BCP_GROUPS-1:0] overflow,
    input  [                      `BCP_GROUPS-1:0] link_error,
    input  [                    2*`BCP_GROUPS-1:0] event_link,
    input  [                     `BCP_NUM_MOD-1:0] timeout,
    input                                          accepted,
    input                                          rejected,
    input                                          resort_drop,
    input                                          prompt_pair,
    input                                          delayed_pair,
    input                                          prompt_multiple,
    input                                          delayed_multiple,
    input                                          prompt_truncated,
    input                                          delayed_truncated,
    input                                          delay_overflow,
    input                                          out_of_range,
    input  [                                  7:0] saturated,
    input                                          list_lost,
    input                                          bus_error_write,
    input                                          bus_error_read,
    input                                          merge_closed,
    input                                          coinc_idle,
    input                                          list_idle,
    input                                          hist_idle,
    input                                          axi_idle,
    output                                         irq
);


  localparam LANES = `BCP_NUM_MOD;
  localparam GROUP_LINKS = `BCP_GROUP_LINKS;
  localparam IRQ_W = `BCP_IRQ_W;
  localparam COUNTERS = `BCP_COUNTERS;
  localparam COUNTER_W = `BCP_COUNTER_W;

  wire                          apb_access;
  wire                          apb_write;
  wire                          apb_table;
  wire                          apb_table_lut;
  wire                          apb_error;
  wire                          write_accept;
  wire [   `BCP_APB_ADDR_W-1:0] write_address;
  wire [   `BCP_CAL_DATA_W-1:0] write_data;
  wire                          table_hold;
  wire [                  31:0] table_rdata;
  wire [      `BCP_GXTAL_W-1:0] cal_address;
  wire [   `BCP_LUT_ADDR_W-1:0] lut_address;
  wire [             IRQ_W-1:0] irq_en;
  wire                          idle;
  wire                          running;
  wire                          draining;
  wire                          run_start;
  wire                          done;
  wire                          bus_error;
  wire [             LANES-1:0] timeout_status;
  wire [             LANES-1:0] link_error_status;
  wire [             LANES-1:0] drop_status;
  wire [             IRQ_W-1:0] irq_status;
  wire [COUNTERS*COUNTER_W-1:0] counters;
  wire                          event_pending;
  wire [             LANES-1:0] lane_drop;
  wire [             LANES-1:0] lane_link_error;

  // group events back to their links for the status masks
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_event
      localparam GROUP = lane / GROUP_LINKS;
      localparam integer LINK = lane % GROUP_LINKS;
      wire own_link;

      assign own_link              = (event_link[2*GROUP+:2] == LINK[1:0]);
      assign lane_drop[lane]       = drop[GROUP] & own_link;
      assign lane_link_error[lane] = link_error[GROUP] & own_link;
    end
  endgenerate

  bcp_regs_apb apb (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .idle             (idle),
      .running          (running),
      .draining         (draining),
      .state            (run_state),
      .done             (done),
      .bus_error        (bus_error),
      .irq_status       (irq_status),
      .timeout_status   (timeout_status),
      .link_error_status(link_error_status),
      .drop_status      (drop_status),
      .counters         (counters),
      .list_head        (list_head),
      .cal_address      (cal_address),
      .lut_address      (lut_address),
      .table_hold       (table_hold),
      .table_rdata      (table_rdata),
      .apb_access       (apb_access),
      .apb_write        (apb_write),
      .apb_table        (apb_table),
      .apb_table_lut    (apb_table_lut),
      .apb_error        (apb_error),
      .write_accept     (write_accept),
      .write_address    (write_address),
      .write_data       (write_data),
      .list_en          (list_en),
      .hist_en          (hist_en),
      .delay_mode       (delay_mode),
      .module_en        (module_en),
      .link_timeout     (link_timeout),
      .coinc_win        (coinc_win),
      .delay_ofs        (delay_ofs),
      .policy           (policy),
      .min_mod_sep      (min_mod_sep),
      .e_lo             (e_lo),
      .e_hi             (e_hi),
      .hist_base        (hist_base),
      .radial_bins      (radial_bins),
      .tof_bins         (tof_bins),
      .tof_bin_w        (tof_bin_w),
      .num_planes       (num_planes),
      .list_base        (list_base),
      .list_size        (list_size),
      .list_tail        (list_tail),
      .list_irq_level   (list_irq_level),
      .irq_en           (irq_en)
  );

  bcp_regs_table table_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_access   (apb_access),
      .apb_write    (apb_write),
      .apb_table    (apb_table),
      .apb_table_lut(apb_table_lut),
      .apb_error    (apb_error),
      .write_accept (write_accept),
      .write_address(write_address),
      .write_data   (write_data),
      .table_hold   (table_hold),
      .table_rdata  (table_rdata),
      .cal_address  (cal_address),
      .lut_address  (lut_address),
      .cal_request  (cal_request),
      .cal_write    (cal_write),
      .cal_addr     (cal_addr),
      .cal_wdata    (cal_wdata),
      .cal_done     (cal_done),
      .cal_rdata    (cal_rdata),
      .lut_request  (lut_request),
      .lut_write    (lut_write),
      .lut_addr     (lut_addr),
      .lut_wdata    (lut_wdata),
      .lut_done     (lut_done),
      .lut_rdata    (lut_rdata)
  );

  bcp_regs_count count (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .single_in        (single_in),
      .drop             (drop),
      .overflow         (overflow),
      .accepted         (accepted),
      .rejected         (rejected),
      .resort_drop      (resort_drop),
      .prompt_pair      (prompt_pair),
      .delayed_pair     (delayed_pair),
      .prompt_multiple  (prompt_multiple),
      .delayed_multiple (delayed_multiple),
      .prompt_truncated (prompt_truncated),
      .delayed_truncated(delayed_truncated),
      .delay_overflow   (delay_overflow),
      .out_of_range     (out_of_range),
      .saturated        (saturated),
      .list_lost        (list_lost),
      .bus_error_write  (bus_error_write),
      .bus_error_read   (bus_error_read),
      .counters         (counters),
      .event_pending    (event_pending)
  );

  bcp_regs_run run (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_accept     (write_accept),
      .write_address    (write_address),
      .write_data       (write_data[IRQ_W-1:0]),
      .list_head        (list_head),
      .list_tail        (list_tail),
      .list_size        (list_size),
      .list_irq_level   (list_irq_level),
      .irq_en           (irq_en),
      .drop             (lane_drop),
      .timeout          (timeout),
      .link_error       (lane_link_error),
      .list_lost        (list_lost),
      .bus_error_write  (bus_error_write),
      .bus_error_read   (bus_error_read),
      .event_pending    (event_pending),
      .merge_closed     (merge_closed),
      .coinc_idle       (coinc_idle),
      .list_idle        (list_idle),
      .hist_idle        (hist_idle),
      .axi_idle         (axi_idle),
      .run_state        (run_state),
      .lane_run_state   (lane_run_state),
      .unit_run_state   (unit_run_state),
      .idle             (idle),
      .running          (running),
      .draining         (draining),
      .run_start        (run_start),
      .us_tick          (us_tick),
      .done             (done),
      .bus_error        (bus_error),
      .timeout_status   (timeout_status),
      .link_error_status(link_error_status),
      .drop_status      (drop_status),
      .irq_status       (irq_status),
      .irq              (irq)
  );

endmodule
