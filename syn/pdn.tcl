source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM macros
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] && [lsearch -exact $sram_masters [$master getName]] < 0 } {
    lappend sram_masters [$master getName]
  }
}

# The macro supplies are Metal4 columns, and the core grid has nothing
# between Metal1 and TopMetal1 over a macro. Metal5 stripes across each macro
# join its columns and carry them up to the TopMetal1 stripes.
if { [llength $sram_masters] > 0 } {
  define_pdn_grid -macro -name {sram} -voltage_domains {CORE} -cells $sram_masters \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {12.0} -offset {4.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
