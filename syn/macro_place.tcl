# The SRAM macros have every signal pin on their bottom edge. The largest is
# placed at the top left of the core upright, the next at the bottom left
# mirrored, so that both face the cells between them, and any further ones
# stack inwards from alternate sides.
proc place_sram_macros {} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [ord::microns_to_dbu $halo_x]
  set halo_y [ord::microns_to_dbu $halo_y]

  set macros {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      lappend macros [list $inst [expr { [$master getWidth] * [$master getHeight] }] [$inst getName]]
    }
  }
  set macros [lsort -index 2 $macros]
  set macros [lsort -integer -decreasing -index 1 $macros]

  set x [expr { [$core xMin] + $halo_x }]
  set top [expr { [$core yMax] - $halo_y }]
  set bottom [expr { [$core yMin] + $halo_y }]
  set side top
  foreach macro $macros {
    set inst [lindex $macro 0]
    set height [[$inst getMaster] getHeight]
    if { $side eq "top" } {
      $inst setOrient R0
      $inst setLocation $x [expr { $top - $height }]
      set top [expr { $top - $height - 2 * $halo_y }]
      set side bottom
    } else {
      $inst setOrient MX
      $inst setLocation $x $bottom
      set bottom [expr { $bottom + $height + 2 * $halo_y }]
      set side top
    }
    $inst setPlacementStatus FIRM
    puts "macro [$inst getName] at [ord::dbu_to_microns [lindex [$inst getLocation] 0]] [ord::dbu_to_microns [lindex [$inst getLocation] 1]] [$inst getOrient]"
  }
}

# The flow sources this file in the scope of its own macro placement script,
# which reads halo_x and halo_y afterwards, so the work is kept in a proc.
place_sram_macros
