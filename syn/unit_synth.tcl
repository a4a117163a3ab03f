yosys -import

source [file dirname [info script]]/map.tcl

set unit $::env(UNIT)
set work $::env(UNIT_WORK)
set vars [read_flow_vars $work/flow_vars.txt]

# read as the flow does, parameters at their defaults
read_libraries $vars
read_slang -D SYNTHESIS -D BCP_USE_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  -f $::env(UNIT_FILES) --top $unit
setattr -unset init

# mapped with the wire load that the module's own area selects, as make synth
# maps a layout unit
set library [library_cells $vars]
map_generic $vars $unit
lassign [map_settled $vars $work/unit [dict create $unit [list $unit]] [dict create $unit 1] $library] used
tee -q -o $work/stat.json stat -json
write_verilog -noattr $work/$unit.v

# sums by kind, macros apart
set count 0
set area 0.0
set kinds [dict create flop 0 latch 0 clock_gate 0 logic 0]
set macros {}
dict for {cell cell_count} [dict get [stat_modules $work/stat.json] $unit] {
  if { ![dict exists $library $cell] || [dict get $library $cell area] eq "" } {
    error "$cell: not a library cell with an area"
  }
  set cell_area [expr { $cell_count * [dict get $library $cell area] }]
  if { ![string match sg13g2_* $cell] } {
    lappend macros [list $cell $cell_count $cell_area]
    continue
  }
  incr count $cell_count
  set area [expr { $area + $cell_area }]
  dict incr kinds [dict get $library $cell kind] $cell_count
}

set summary [open $work/summary.txt w]
puts $summary [format "%s, ABC %s script, wire load %s" $unit \
  [expr { [dict get $vars ABC_AREA] ? "area" : "speed" }] [dict get $used $unit]]
puts $summary [format "  standard cells  %10.1f um2  %6d cells" $area $count]
puts $summary [format "  flops           %6d" [dict get $kinds flop]]
puts $summary [format "  latches         %6d" [dict get $kinds latch]]
puts $summary [format "  clock gates     %6d" [dict get $kinds clock_gate]]
foreach macro $macros {
  lassign $macro cell cell_count cell_area
  puts $summary [format "  macro %-26s %3d  %10.1f um2, not in the total" $cell $cell_count $cell_area]
}
close $summary
