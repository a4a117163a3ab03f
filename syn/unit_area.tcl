yosys -import

source [file dirname [info script]]/map.tcl

set top bcp_top
set work $::env(REPORT_WORK)
set vars [read_flow_vars $work/flow_vars.txt]
set layout_units [dict get $vars BCP_LAYOUT_UNITS]

read_libraries $vars
read_rtlil $::env(REPORT_RTLIL)
hierarchy -check -top $top

# Every instance of the top level is mapped flat on its own, as synth-unit
# maps it. The names are type$bcp_top.path as read_slang uniquifies them.
setattr -mod -set keep_hierarchy 1 $top/* %M A:liberty_cell %d
map_generic $vars $top
tee -q -o $work/unit_generic.json stat -json

set library [library_cells $vars]
set instances [dict get [stat_modules $work/unit_generic.json] $top]

# The wrappers that the top instantiates directly are its glue. The list
# writer and the AXI arbiter are one layout unit (syn/bcp_list_axi.v).
set glue {sync2 skid fifo clock_gate}
set layout_of [dict create axi list]

# Which report unit each module counts to, and the module sets whose
# standard-cell area selects one wire load: every instance of a layout unit
# alone, the modules of a layout unit of several modules together, and the
# top with its glue.
set unit_of [dict create $top top]
set count_of [dict create $top 1]
set layout_sets [dict create top [list $top]]
dict for {cell count} $instances {
  if { [dict exists $library $cell] || [string index $cell 0] eq "\$" } {
    continue
  }
  if { ![regexp {^bcp_([a-z0-9_]+)\$} $cell -> unit] } {
    error "$cell: instance of $top is neither a library cell nor a unit"
  }
  dict set count_of $cell $count
  if { $unit in $glue } {
    dict set unit_of $cell top
    dict lappend layout_sets top $cell
    continue
  }
  dict set unit_of $cell $unit
  set layout $unit
  if { [dict exists $layout_of $unit] } {
    set layout [dict get $layout_of $unit]
  }
  if { $layout ni $layout_units } {
    error "$cell: $unit is not among the layout units ($layout_units)"
  }
  if { $layout in [dict values $layout_of] } {
    dict lappend layout_sets $layout $cell
  } else {
    dict set layout_sets $cell [list $cell]
  }
}
foreach layout $layout_units {
  if { $layout ni [dict values $unit_of] } {
    error "layout unit $layout has no instance in $top"
  }
}

lassign [map_settled $vars $work/unit $layout_sets $count_of $library] used figures table

# sums by report unit, with the model and selecting area of its sets
set totals [dict create]
dict for {name modules} $layout_sets {
  set model [dict get $used $name]
  set selecting [set_area $figures $count_of $modules]
  foreach module $modules {
    set unit [dict get $unit_of $module]
    set count [dict get $count_of $module]
    lassign [dict get $figures $module] area latches
    if { ![dict exists $totals $unit] } {
      dict set totals $unit [dict create instances 0 area 0.0 latches 0 models {} selecting {}]
    }
    set entry [dict get $totals $unit]
    if { $unit ne "top" || $module eq $top } {
      dict incr entry instances $count
    }
    dict set entry area [expr { [dict get $entry area] + $count * $area }]
    dict incr entry latches [expr { $count * $latches }]
    dict set entry models [lsort -unique [concat [dict get $entry models] $model]]
    dict lappend entry selecting [format %.0f $selecting]
    dict set totals $unit $entry
  }
}

set out [open $work/unit_area.txt w]
foreach row [dict get $table rows] {
  puts $out "wire_load_row [join $row]"
}
dict for {unit entry} $totals {
  set layout $unit
  if { [dict exists $layout_of $unit] } {
    set layout [dict get $layout_of $unit]
  }
  set selecting [lsort -unique [dict get $entry selecting]]
  puts $out [format "unit %s %d %.1f %d %s %s %s" $unit [dict get $entry instances] [dict get $entry area] \
    [dict get $entry latches] $layout [join [dict get $entry models] ,] [join $selecting ,]]
}
close $out
