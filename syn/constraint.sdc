if { [info exists ::env(DESIGN_NAME)] } {
  set design $::env(DESIGN_NAME)
} else {
  set design bcp_top
}
current_design $design

set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk]

# Block ports keep 30 % of the period outside the block at most and 5 % at
# least. The handshake outputs that bcp_top gates with rst_n get 5 % more for
# that gate and the wire to the pin.
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]
set gated_output_max [expr {0.35 * $clk_period}]

# A path between two units is split at the unit edges. Each group gives the
# fraction of the period that the driving unit may use from the clock edge to
# its output pin, and the fraction left to the top level between the two pins
# (the wire, and the top's own gates where the group passes them). The
# receiving unit has the rest.
#
#   register    launched from a register of the driving side, only wire
#               after it (configuration, run state and run clock copies, the
#               table ports); the top share covers a wire across the block
#   request     the calibration and LOR table requests, each decoded from
#               two registers of the register block by one gate
#   count       event pulses and the list head into the counters of the
#               register block, which need about a quarter of the period
#   idle        idle flags, which pass the top's AND gates into the register
#               block and the list flush, and a list writer's idle follows
#               its token input in the same cycle
#   handshake   valid, data and ready between neighbouring units, launched
#               from registers
#   decided     valid, data and ready that the driving unit decides late in
#               the cycle and the receiving unit registers within a few gates
#               (the calibration output, released from the re-sort through
#               its rank compare and time subtraction, and the
#               histogrammer's R ready)
#   root        the merge output, whose 32-bit time is rebuilt from the run
#               clock after the root register
#   lane_head   a lane's earliest entry into its merge leaf, the time rebuilt
#               from the registered key and B, the data selected from the
#               latch rows through the sorter's AND-OR tree
#   leaf_ready  the merge's ready to a lane, which its leaf decides from both
#               lane heads in the same cycle, so it leaves late and the lane
#               has the last fifth of the period for its rank update
#   token       the coincidence word and the LOR ready, which pass the top's
#               event decode and ready gates to the LOR unit, the list writer
#               and back to the coincidence unit
#   seed        a lane's seed request and time into the top's 24-way pick in
#               front of the run clock register
#   axi_request the histogrammer's write address and data into the arbiter,
#               which answers AWREADY from AWVALID in the same cycle
#   axi_ready   that AWREADY, and the arbiter's W ready, back to the
#               histogrammer
set cross_unit_budgets {
  register    {0.15 0.10}
  request     {0.30 0.10}
  count       {0.30 0.10}
  idle        {0.60 0.10}
  handshake   {0.40 0.05}
  decided     {0.60 0.05}
  root        {0.60 0.05}
  lane_head   {0.38 0.05}
  leaf_ready  {0.72 0.05}
  token       {0.35 0.15}
  seed        {0.40 0.50}
  axi_request {0.30 0.05}
  axi_ready   {0.70 0.05}
}

# Hold is split the same way, so the two sides add up to what a register to
# register path between units has. The driving unit guarantees a register
# output's clock-to-Q at the fast corner after the edge, and the receiving
# unit relies on no more. The value is the smallest clock-to-Q of
# sg13g2_dfrbpq_1 in the fast corner Liberty (1.32 V, -40 C), 0.106 ns,
# rounded down. Only the block's own ports keep the 5 % minimum, because 5 %
# between units put a delay chain of about 1 ns on every registered output.
set cross_unit_min 0.10

# port groups of each unit
set unit_ports {
  bcp_ingress {
    inputs {
      block {rst_n s_axis_tdata s_axis_tuser s_axis_tvalid}
      register {run_state module_en link_timeout us_tick run_clock run_clock_valid seed_turn
        seed_link}
      leaf_ready {m_ready}
    }
    outputs {
      gated {s_axis_tready}
      lane_head {m_valid m_single m_bound m_bound_valid m_closed}
      count {single_in drop overflow link_error event_link timeout}
    }
  }
  bcp_merge {
    inputs {
      block {rst_n}
      register {run_state run_clock run_clock_valid}
      lane_head {s_valid s_single s_bound s_bound_valid s_closed}
      handshake {m_ready}
    }
    outputs {
      leaf_ready {s_ready}
      root {m_valid m_single m_bound m_bound_valid m_closed}
    }
  }
  bcp_calib {
    inputs {
      block {rst_n}
      register {run_state e_lo e_hi cal_write cal_addr cal_wdata}
      request {cal_request}
      root {s_valid s_single s_bound s_bound_valid s_closed}
      handshake {m_ready}
    }
    outputs {
      handshake {s_ready}
      decided {m_valid m_single m_bound m_bound_valid m_closed}
      register {cal_done cal_rdata}
      count {accepted rejected resort_drop}
    }
  }
  bcp_coinc {
    inputs {
      block {rst_n}
      register {run_state coinc_win delay_ofs policy min_mod_sep seed_valid seed_coarse gate_in}
      decided {s_valid s_single s_bound s_bound_valid s_closed}
      token {m_ready}
    }
    outputs {
      handshake {s_ready}
      token {m_valid m_token}
      count {prompt_pair delayed_pair prompt_multiple delayed_multiple prompt_truncated
        delayed_truncated delay_overflow}
      idle {idle}
    }
  }
  bcp_lor {
    inputs {
      block {rst_n}
      register {run_state hist_base radial_bins tof_bins tof_bin_w num_planes delay_mode
        lut_write lut_addr lut_wdata}
      request {lut_request}
      token {s_valid s_token}
      handshake {m_ready}
    }
    outputs {
      token {s_ready}
      handshake {m_valid m_address m_lane m_negative}
      register {lut_done lut_rdata}
      count {out_of_range}
      idle {idle}
    }
  }
  bcp_hist {
    inputs {
      block {rst_n}
      register {run_state delay_mode}
      handshake {s_valid s_address s_lane s_negative m_axi_arready m_axi_rvalid m_axi_rdata
        m_axi_rresp m_axi_bvalid m_axi_bresp}
      axi_ready {m_axi_awready m_axi_wready}
    }
    outputs {
      handshake {s_ready m_axi_arvalid m_axi_araddr m_axi_bready}
      decided {m_axi_rready}
      axi_request {m_axi_awvalid m_axi_awaddr m_axi_wvalid m_axi_wdata}
      count {saturated}
      idle {idle}
    }
  }
  bcp_list_axi {
    inputs {
      block {rst_n m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid m_axi_arready
        m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid}
      register {run_state list_en list_base list_size list_tail}
      idle {flush}
      token {s_valid s_word}
      handshake {s_hist_bready s_hist_arvalid s_hist_araddr}
      decided {s_hist_rready}
      axi_request {s_hist_awvalid s_hist_awaddr s_hist_wvalid s_hist_wdata}
    }
    outputs {
      block {m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst m_axi_wdata
        m_axi_wstrb m_axi_wlast m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst}
      gated {m_axi_awvalid m_axi_wvalid m_axi_bready m_axi_arvalid m_axi_rready}
      handshake {s_hist_bvalid s_hist_bresp s_hist_arready s_hist_rvalid s_hist_rdata
        s_hist_rresp}
      axi_ready {s_hist_awready s_hist_wready}
      count {list_head lost bus_error_write bus_error_read}
      idle {list_idle axi_idle}
    }
  }
  bcp_regs {
    inputs {
      block {rst_n s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr s_apb_pwdata}
      register {cal_done cal_rdata lut_done lut_rdata}
      count {list_head single_in drop overflow timeout link_error event_link accepted rejected resort_drop
        prompt_pair delayed_pair prompt_multiple delayed_multiple prompt_truncated
        delayed_truncated delay_overflow out_of_range saturated list_lost bus_error_write
        bus_error_read}
      idle {coinc_idle list_idle hist_idle axi_idle}
      root {merge_closed}
    }
    outputs {
      block {s_apb_prdata irq}
      gated {s_apb_pready s_apb_pslverr}
      register {run_state lane_run_state unit_run_state us_tick list_en hist_en delay_mode
        module_en link_timeout coinc_win delay_ofs policy min_mod_sep e_lo e_hi hist_base
        radial_bins tof_bins tof_bin_w num_planes list_base list_size list_tail
        list_irq_level cal_write cal_addr cal_wdata lut_write lut_addr lut_wdata}
      request {cal_request lut_request}
    }
  }
}

proc port_bits { name } {
  set ports [get_ports -quiet $name]
  if { [llength $ports] == 0 } {
    error "constraint.sdc: no port $name"
  }
  return $ports
}

if { $design eq "bcp_top" } {
  set data_inputs [all_inputs -no_clocks]
  set_input_delay -clock clk -max $input_max $data_inputs
  set_input_delay -clock clk -min $input_min $data_inputs
  set_output_delay -clock clk -max $output_max [all_outputs]
  set_output_delay -clock clk -min $output_min [all_outputs]
} elseif { [dict exists $unit_ports $design] } {
  set data_inputs {}
  dict for {group names} [dict get $unit_ports $design inputs] {
    foreach name $names {
      set ports [port_bits $name]
      lappend data_inputs {*}$ports
      if { $group eq "block" } {
        set_input_delay -clock clk -max $input_max $ports
        set_input_delay -clock clk -min $input_min $ports
      } else {
        lassign [dict get $cross_unit_budgets $group] driver top
        set_input_delay -clock clk -max [expr {($driver + $top) * $clk_period}] $ports
        set_input_delay -clock clk -min $cross_unit_min $ports
      }
    }
  }
  set data_outputs {}
  dict for {group names} [dict get $unit_ports $design outputs] {
    foreach name $names {
      set ports [port_bits $name]
      lappend data_outputs {*}$ports
      if { $group eq "block" } {
        set_output_delay -clock clk -max $output_max $ports
        set_output_delay -clock clk -min $output_min $ports
      } elseif { $group eq "gated" } {
        set_output_delay -clock clk -max $gated_output_max $ports
        set_output_delay -clock clk -min $output_min $ports
      } else {
        set driver [lindex [dict get $cross_unit_budgets $group] 0]
        set_output_delay -clock clk -max [expr {(1.0 - $driver) * $clk_period}] $ports
        set_output_delay -clock clk -min [expr {-$cross_unit_min}] $ports
      }
    }
  }

  # every port has its delays, or the constraints are wrong
  if { [llength $data_inputs] != [llength [all_inputs -no_clocks]] } {
    error "constraint.sdc: $design has inputs in no group"
  }
  if { [llength $data_outputs] != [llength [all_outputs]] } {
    error "constraint.sdc: $design has outputs in no group"
  }
} else {
  error "constraint.sdc: no port groups for $design"
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# The block's gate_in pins are asynchronous and enter a two-flop synchronizer,
# and they are the only false paths. syn/netlist_report.tcl reads
# asynchronous_inputs to accept the flops behind these pins untimed. Inside
# the block gate_in of the coincidence unit comes from a register of the top
# and is timed as any register input. rst_n is a synchronous reset and is
# timed in every design.
set asynchronous_inputs {}
if { $design eq "bcp_top" } {
  set asynchronous_inputs [port_bits gate_in]
  set_false_path -from $asynchronous_inputs
}
