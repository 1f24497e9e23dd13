# SRAM macros along the top and bottom of the core

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {round($halo_x * $dbu)}]
set gap_y [expr {round($halo_y * $dbu)}]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getWidth] $inst]
  }
}

# The macro pins lie on the bottom edge, so the top row stays upright and the
# bottom row is mirrored to face the cells. The widest macros take the top row.
set top_x [expr {[$core xMin] + $gap_x}]
set bottom_x $top_x
foreach entry [lsort -integer -decreasing -index 0 $macros] {
  lassign $entry width inst
  set height [[$inst getMaster] getHeight]
  if {$top_x + $width + $gap_x <= [$core xMax]} {
    set x $top_x
    set y [expr {[$core yMax] - $height - $gap_y}]
    set orient R0
    set top_x [expr {$top_x + $width + 2 * $gap_x}]
  } else {
    set x $bottom_x
    set y [expr {[$core yMin] + $gap_y}]
    set orient MX
    set bottom_x [expr {$bottom_x + $width + 2 * $gap_x}]
  }
  set x [expr {$x - ($x - [$core xMin]) % $site_width}]
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts "macro [$inst getName] at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}] $orient"
}
