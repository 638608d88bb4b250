# Per-corner timing, area and routing of the final layout, in one file for the layout table.
set report [open $::env(REPORTS_DIR)/6_layout.rpt w]

# TIMING BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    set total [total_negative_slack -corner $corner -$delay]
    puts $report [format "slack %s %s %.1f tns %.1f" $corner $check $slack $total]
  }
}

# AREA
set block [ord::get_db_block]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} continue
  incr cells
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_area [expr {$cell_area / double($units * $units)}]
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / double($units * $units)}]
puts $report [format "cells %d" $cells]
puts $report [format "area %.1f" $cell_area]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $report [format "unrouted %d" $unrouted]
close $report
