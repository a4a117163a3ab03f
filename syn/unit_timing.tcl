# Only the slow libraries are read, so every figure is at the slow corner.

set unit $::env(UNIT)
set clk_period 15.625

foreach lib $::env(REPORT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(REPORT_NETLIST)
link_design $unit

# A layout unit is timed with the port budgets of the block's SDC, and any
# other module gets the chip's own 30 % share on every port. The block's
# gate_in pins enter their synchronizer and are left untimed as in make synth.
create_clock -name clk -period $clk_period [get_ports clk]
if { $unit in {bcp_ingress bcp_merge bcp_calib bcp_coinc bcp_lor bcp_hist bcp_list_axi bcp_regs} } {
  set ::env(DESIGN_NAME) $unit
  read_sdc $::env(REPORT_SDC)
  set budgets "SDC"
} else {
  set data_inputs [all_inputs -no_clocks]
  set_input_delay -clock clk -max [expr { 0.30 * $clk_period }] $data_inputs
  set_output_delay -clock clk -max [expr { 0.30 * $clk_period }] [all_outputs]
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
  set_load 0.006 [all_outputs]
  set budgets "30 % of the period on every port"
}
if { $unit eq "bcp_top" } {
  set gate_pins [get_ports -quiet gate_in*]
  if { [llength $gate_pins] == 0 } {
    error "unit_timing.tcl: bcp_top has no gate_in pins"
  }
  set_false_path -from $gate_pins
}

# Flops keep no name of their own after flattening, so a flop is named by
# the net on its output, which is the register's.
proc point_name { pin } {
  if { [get_property $pin is_port] } {
    return [get_full_name $pin]
  }
  set cell [get_cells -of_objects $pin]
  set outputs [get_pins -of_objects $cell -filter "direction == output"]
  if { [llength $outputs] == 1 } {
    set net [get_nets -quiet -of_objects $outputs]
    if { [llength $net] == 1 } {
      return [get_full_name $net]
    }
  }
  return [get_full_name $pin]
}

# stages and the largest fanout along a path
proc path_load { path } {
  set stages 0
  set max_fanout 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] ne "output" || [get_property $pin is_port] } {
      continue
    }
    incr stages
    set fanout [llength [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == input"]]
    if { $fanout > $max_fanout } {
      set max_fanout $fanout
    }
  }
  return [list $stages $max_fanout]
}

# Latches borrow time and show no slack, so the list leaves them out and
# gives their worst slack apart.
set latch_pins [dict create]
foreach pin [all_registers -level_sensitive -data_pins] {
  dict set latch_pins [get_full_name $pin] 1
}
set paths {}
foreach path [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
                -sort_by_slack] {
  if { ![dict exists $latch_pins [get_full_name [get_property $path endpoint]]] } {
    lappend paths $path
  }
  if { [llength $paths] == 10 } {
    break
  }
}
if { [llength $paths] == 0 } {
  error "no constrained setup path"
}

set report [open $::env(REPORT_TIMING) w]
puts $report [format "ten worst endpoints at the slow corner, clock %.3f ns, ports from %s" $clk_period $budgets]
puts $report [format "  %8s  %6s  %6s  %s" slack stages fanout "start -> end"]
foreach path $paths {
  lassign [path_load $path] stages fanout
  puts $report [format "  %8.3f  %6d  %6d  %s -> %s" [get_property $path slack] $stages $fanout \
    [point_name [get_property $path startpoint]] [point_name [get_property $path endpoint]]]
}
set critical [open $::env(REPORT_PATH) w]
foreach point [get_property [lindex $paths 0] points] {
  set pin [get_property $point pin]
  puts $critical [format "%10.3f  %s (%s)" [get_property $point arrival] [get_full_name $pin] \
    [point_name $pin]]
}
close $critical

if { [dict size $latch_pins] > 0 } {
  set latch_path [find_timing_paths -path_delay max -to [all_registers -level_sensitive -data_pins] \
    -group_path_count 1 -endpoint_path_count 1]
  puts $report [format "  latch inputs, worst slack %.3f" [get_property $latch_path slack]]
}
close $report

