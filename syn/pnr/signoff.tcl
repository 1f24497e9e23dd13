# Release figures of the routed design, after extraction

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set reports $::env(REPORTS_DIR)

# Cells and area
set cells 0
set fillers 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [regexp {fill|decap} [$master getName]]} {
    incr fillers
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

# Signal nets with more than one pin and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}

set out [open $reports/6_signoff.rpt w]
puts $out "cells $cells"
puts $out "fillers $fillers"
puts $out "macros $macros"
puts $out "cell_area [format %.1f $cell_area]"
puts $out "macro_area [format %.1f $macro_area]"
puts $out "die_area [format %.1f $die_area]"
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"
close $out

# Every endpoint by corner, and the five worst paths in full
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -format end -sort_by_slack -digits 3 \
      -group_path_count 1000000 -endpoint_path_count 1 > $reports/6_${check}_$corner.rpt
    report_checks -path_delay $delay -corner $corner -fields {slew capacitance fanout} -digits 3 \
      -group_path_count 5 > $reports/6_${check}_${corner}_paths.rpt
  }
}
