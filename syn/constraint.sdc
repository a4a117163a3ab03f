if { [info exists ::env(DESIGN_NAME)] } {
  current_design $::env(DESIGN_NAME)
} else {
  current_design bcp_top
}

set clk_period 15.625
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# ports
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# The reset is a false path until placement. rst_n reaches every flop of the
# block unbuffered before then, so only data pins are timed. gate_in is
# asynchronous and enters a two-flop synchronizer. syn/netlist_report.tcl
# reads asynchronous_inputs to accept the flops behind these ports untimed.
set asynchronous_inputs [get_ports {rst_n gate_in[*]}]
set_false_path -from $asynchronous_inputs
