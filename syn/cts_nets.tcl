# The tree is built for the clock input and for each latch-row clock gate
# that drives more than 16 sinks. A smaller row is driven by its gate alone,
# because the builder otherwise puts two or three large buffers behind each.
set clock_nets [list clk]
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne "sg13g2_lgcp_1"} {
    continue
  }
  set net [[$inst findITerm GCLK] getNet]
  if {$net ne "NULL" && [llength [$net getITerms]] > 17} {
    lappend clock_nets [$net getName]
  }
}

set ::env(CTS_ARGS) [list -sink_clustering_enable -repair_clock_nets \
  -clk_nets [join $clock_nets " "] \
  -buf_list {sg13g2_buf_2 sg13g2_buf_4} -root_buf sg13g2_buf_8 \
  -tree_buf sg13g2_buf_2 -sink_clustering_buffer sg13g2_buf_2]
puts "clock tree nets: [llength $clock_nets]"
