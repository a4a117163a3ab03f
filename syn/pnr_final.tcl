# Run by the flow after its final report, with the routed design and its
# extracted parasitics loaded. syn/pnr_report.py reads the file written here.
set report [open $::env(REPORTS_DIR)/6_unit.rpt w]

# standard cells, fill, decap and taps left out
set physical_only [find_physical_only_masters]
set cell_count 0
set cell_area 0.0
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
    continue
  }
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cell_count
  set cell_area [expr { $cell_area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
}
puts $report "cells $cell_count"
puts $report [format "cell_area %.1f" $cell_area]
puts $report "macros $macro_count"

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# worst slack of each corner, in ns
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $report [format "setup_slack %s %.3f" $corner [expr { [sta::worst_slack_scene $scene max] * 1e9 }]]
  puts $report [format "hold_slack %s %.3f" $corner [expr { [sta::worst_slack_scene $scene min] * 1e9 }]]
}
close $report

# worst paths of each corner, for the reader
set paths $::env(REPORTS_DIR)/6_unit_paths.rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -fields {slew cap input net fanout} >> $paths
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -fields {slew cap input net fanout} >> $paths
}
