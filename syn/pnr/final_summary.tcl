# SUMMARY OF THE ROUTED DESIGN
# One line a figure, read by syn/pnr_report.py
set summary [open $::env(REPORTS_DIR)/6_summary.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $summary [format "slack %s %s worst %.4f total %.4f" $corner $check $worst $total]
  }
}

# Cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros 0
set cells 0
set physical 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] / double($dbu) * [$master getHeight] / double($dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] / double($dbu) * [$core dy] / double($dbu)}]
puts $summary [format "cells standard %d macros %d fill %d" $cells $macros $physical]
puts $summary [format "area core %.1f standard %.1f macros %.1f" $core_area $cell_area $macro_area]
puts $summary [format "utilization %.2f" \
  [expr {100.0 * $cell_area / ($core_area - $macro_area)}]]

# Signal nets with more than one pin and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary [format "nets signal %d unrouted %d" $signal_nets $unrouted]
close $summary
