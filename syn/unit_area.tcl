# Area per unit from a second, hierarchical mapping of the flow's elaborated
# design. ABC runs without a delay target here, so no buffers are inserted and
# the total is lower than that of the flat netlist.

yosys -import

set top bcp_top
set liberty $::env(REPORT_LIBERTY)
set dont_use {}
foreach cell $::env(REPORT_DONT_USE) {
  lappend dont_use -dont_use $cell
}

read_rtlil $::env(REPORT_RTLIL)
hierarchy -check -top $top
synth -top $top -noabc
dfflibmap -liberty $liberty {*}$dont_use
abc -liberty $liberty {*}$dont_use
opt_clean
tee -q -o $::env(REPORT_STAT) stat -liberty $liberty -top $top -hierarchy

# module areas include their submodules
set areas [dict create]
set stat [open $::env(REPORT_STAT)]
foreach line [split [read $stat] \n] {
  if { [regexp {Chip area for module '\\([^']+)': ([0-9.]+)} $line -> module area] } {
    dict set areas $module $area
  }
}
close $stat
if { ![dict exists $areas $top] } {
  error "no area for $top in $::env(REPORT_STAT)"
}

# Uniquified modules are named type$bcp_top.path. An instance of the top
# level is one whose path has no other instance path as a prefix.
set paths [dict create]
dict for {module area} $areas {
  if { [regexp {^([^$]+)\$bcp_top\.(.+)$} $module -> type path] } {
    dict set paths $path [list $type $area]
  }
}
set units [dict create]
set glue [dict get $areas $top]
dict for {path entry} $paths {
  set nested 0
  foreach other [dict keys $paths] {
    if { [string first "$other." $path] == 0 } {
      set nested 1
      break
    }
  }
  if { $nested } {
    continue
  }
  lassign $entry type area
  regsub {^bcp_} $type {} unit
  if { ![dict exists $units $unit] } {
    dict set units $unit {0 0.0}
  }
  lassign [dict get $units $unit] count sum
  dict set units $unit [list [incr count] [expr { $sum + $area }]]
  set glue [expr { $glue - $area }]
}

set out [open $::env(REPORT_UNITS) w]
dict for {unit totals} $units {
  puts $out "unit $unit [join $totals]"
}
puts $out "unit top 1 $glue"
puts $out "total [dict get $areas $top]"
close $out
