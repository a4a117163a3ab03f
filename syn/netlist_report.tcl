# Only the slow libraries are read, so every figure is at the slow corner.
# Figures go to $REPORT_FIGURES as "key value..." lines for syn/report.sh.

set top bcp_top

foreach lib $::env(REPORT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(REPORT_NETLIST)
link_design $top
read_sdc $::env(REPORT_SDC)

# Lane groups are gen_group[i].ingress and flops of bcp_top itself have no dot.
# Yosys leaves a few merged flops without a name, these are "unnamed".
proc unit_name { instance } {
  regsub {^gen_group\[[0-9]+\]\.} $instance {} instance
  if { [string first . $instance] >= 0 } {
    return [lindex [split $instance .] 0]
  }
  if { [regexp {^_[0-9]+_$} $instance] } {
    return unnamed
  }
  return top
}

proc unit_of { pin } {
  if { [get_property $pin is_port] } {
    return port
  }
  regsub {/[^/]+$} [get_full_name $pin] {} instance
  return [unit_name $instance]
}

proc point_name { pin } {
  set name [get_full_name $pin]
  regsub {\$_[A-Z0-9_]+_} $name {} name
  return $name
}

set figures [open $::env(REPORT_FIGURES) w]

# area by library cell
set stdcell_count 0
set stdcell_area 0.0
set buffer_count 0
set buffer_area 0.0
set logic_area 0.0
set macros [dict create]
set macro_area [dict create]
foreach inst [get_cells *] {
  set cell [get_property $inst liberty_cell]
  if { $cell eq "NULL" } {
    error "[get_full_name $inst]: no liberty cell for [get_property $inst ref_name]"
  }
  set area [get_property $cell area]
  set ref [get_name $cell]
  if { [string match sg13g2_* $ref] } {
    incr stdcell_count
    set stdcell_area [expr { $stdcell_area + $area }]
    if { [string match sg13g2_buf_* $ref] } {
      incr buffer_count
      set buffer_area [expr { $buffer_area + $area }]
    }
    # what ABC maps, without flops, latches, clock gates and ties
    if { ![regexp {^sg13g2_(dfrbp|sdf|dlh|dll|lgcp|slgcp|tie)} $ref] } {
      set logic_area [expr { $logic_area + $area }]
    }
  } else {
    dict lappend macros $ref $inst
    dict set macro_area $ref $area
  }
}
puts $figures "stdcells $stdcell_count $stdcell_area"
puts $figures "buffers $buffer_count $buffer_area"
puts $figures "logic_area $logic_area"
dict for {ref insts} $macros {
  puts $figures "macro $ref [llength $insts] [dict get $macro_area $ref]"
}

# stages, buffers and the largest fanout along a path
proc path_load { path } {
  set stages 0
  set buffers 0
  set max_fanout 0
  set max_fanout_pin ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] ne "output" || [get_property $pin is_port] } {
      continue
    }
    incr stages
    if { [string match sg13g2_buf_* [get_property [get_cells -of_objects $pin] ref_name]] } {
      incr buffers
    }
    set fanout [llength [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == input"]]
    if { $fanout > $max_fanout } {
      set max_fanout $fanout
      set max_fanout_pin [point_name $pin]
    }
  }
  return [list $stages $buffers $max_fanout $max_fanout_pin]
}

# worst path
set worst [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1]
if { [llength $worst] != 1 } {
  error "no constrained setup path"
}
set start [get_property $worst startpoint]
set end [get_property $worst endpoint]
puts $figures "worst_slack [get_property $worst slack]"
puts $figures "critical_path [unit_of $start] [point_name $start] [unit_of $end] [point_name $end]"
puts $figures "critical_stages [join [path_load $worst]]"
report_checks -path_delay max -fields {fanout cap slew} -digits 3 > $::env(REPORT_PATH)

# ten worst endpoints
foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  lassign [path_load $path] stages buffers fanout fanout_pin
  puts $figures "path [get_property $path slack] [unit_of $start] [point_name $start] [unit_of $end] [point_name $end] $fanout"
}

# Every endpoint must be timed. The first flop behind an input that the SDC
# declares asynchronous has only false paths, which is allowed.
if { ![info exists asynchronous_inputs] } {
  error "the SDC does not set asynchronous_inputs"
}
set asynchronous [dict create]
foreach port $asynchronous_inputs {
  dict set asynchronous [get_full_name $port] 1
}
set latch_pins [dict create]
foreach pin [all_registers -level_sensitive -data_pins] {
  dict set latch_pins [get_full_name $pin] 1
}
set flop_pins [dict create]
foreach pin [all_registers -edge_triggered -data_pins] {
  dict set flop_pins [get_full_name $pin] 1
}
set clocks [lmap clock [all_clocks] { get_name $clock }]
set timed [dict create latch 0 flop 0 other 0]
set untimed [dict create latch 0 flop 0 other 0 asynchronous 0]
set unloaded 0
foreach pin [sta::endpoints] {
  # an unused macro output is an endpoint only for lack of loads
  if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
    incr unloaded
    continue
  }
  set name [get_full_name $pin]
  if { [dict exists $latch_pins $name] } {
    set kind latch
  } elseif { [dict exists $flop_pins $name] } {
    set kind flop
  } else {
    set kind other
  }
  set slack 1e30
  foreach clock $clocks {
    set slack [expr { min($slack, [sta::endpoint_slack $pin $clock max]) }]
  }
  if { $slack < 1e20 } {
    dict incr timed $kind
    continue
  }
  set starts [get_fanin -to $pin -startpoints_only]
  set from_asynchronous [expr { [llength $starts] > 0 }]
  foreach start $starts {
    if { ![get_property $start is_port] || ![dict exists $asynchronous [get_full_name $start]] } {
      set from_asynchronous 0
      break
    }
  }
  if { $from_asynchronous } {
    dict incr untimed asynchronous
  } else {
    dict incr untimed $kind
    puts $figures "untimed_pin $kind [point_name $pin]"
  }
}
foreach kind {latch flop other} {
  puts $figures "endpoints $kind [dict get $timed $kind] [dict get $untimed $kind]"
}
puts $figures "asynchronous_endpoints [dict get $untimed asynchronous]"
puts $figures "unloaded_outputs $unloaded"
if { [dict size $latch_pins] > 0 } {
  set latch_path [find_timing_paths -path_delay max -to [all_registers -level_sensitive -data_pins] \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $latch_path] != 1 } {
    error "no timed path into a latch"
  }
  puts $figures "latch_slack [get_property $latch_path slack]"
}

# worst slack at the flops and macros of each unit, and at the outputs
set endpoints [dict create port [all_outputs]]
foreach inst [concat [all_registers -cells] [concat {*}[dict values $macros]]] {
  dict lappend endpoints [unit_name [get_full_name $inst]] $inst
}
set unit_paths {}
dict for {unit objects} $endpoints {
  set path [find_timing_paths -path_delay max -to $objects -group_path_count 1 -endpoint_path_count 1]
  if { [llength $path] == 1 } {
    set start [get_property $path startpoint]
    lappend unit_paths [list $unit [get_property $path slack] [unit_of $start] [point_name $start] \
      [point_name [get_property $path endpoint]]]
  }
}
foreach entry [lsort -real -index 1 $unit_paths] {
  puts $figures "unit_slack [join $entry]"
}

close $figures
