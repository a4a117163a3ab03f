yosys -import

source [file dirname [info script]]/map.tcl

set top bcp_top
set work $::env(REPORT_WORK)
set vars [read_flow_vars $work/flow_vars.txt]

read_libraries $vars
read_rtlil $::env(REPORT_RTLIL)
hierarchy -check -top $top

# Every instance of the top level is mapped flat on its own, as synth-unit
# maps it. The names are type$bcp_top.path as read_slang uniquifies them.
setattr -mod -set keep_hierarchy 1 $top/* %M A:liberty_cell %d
map_design $vars $top $work/unit_abc.constr
tee -q -o $work/unit_stat.json stat -json

set library [library_cells $vars]
set modules [stat_modules $work/unit_stat.json]

# standard-cell area and latch count of one module, instances of units apart
proc module_cells { library cells } {
  set area 0.0
  set latches 0
  dict for {cell count} $cells {
    if { ![dict exists $library $cell] } {
      continue
    }
    if { [string match sg13g2_* $cell] } {
      set area [expr { $area + $count * [dict get $library $cell area] }]
      if { [dict get $library $cell kind] eq "latch" } {
        incr latches $count
      }
    }
  }
  return [list $area $latches]
}

# the top's own cells, and the wrappers it instantiates directly, are its glue
set totals [dict create]
dict set totals top [linsert [module_cells $library [dict get $modules $top]] 0 1]
set glue {sync2 skid fifo clock_gate}

dict for {cell count} [dict get $modules $top] {
  if { [dict exists $library $cell] } {
    continue
  }
  if { ![regexp {^bcp_([a-z0-9_]+)\$} $cell -> unit] || ![dict exists $modules $cell] } {
    error "$cell: instance of $top is neither a library cell nor a unit"
  }
  lassign [module_cells $library [dict get $modules $cell]] area latches
  if { $unit in $glue } {
    lassign [dict get $totals top] instances sum latch_sum
    dict set totals top [list $instances [expr { $sum + $count * $area }] \
      [expr { $latch_sum + $count * $latches }]]
    continue
  }
  if { ![dict exists $totals $unit] } {
    dict set totals $unit {0 0.0 0}
  }
  lassign [dict get $totals $unit] instances sum latch_sum
  dict set totals $unit [list [expr { $instances + $count }] [expr { $sum + $count * $area }] \
    [expr { $latch_sum + $count * $latches }]]
}

set out [open $work/unit_area.txt w]
dict for {unit entry} $totals {
  puts $out "unit $unit [join $entry]"
}
close $out
