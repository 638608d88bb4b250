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

# PORT CONSTRAINTS
# Every input needs a minimum and a maximum delay, every output both as well, and every endpoint a
# check. check_setup warns with a count for each kind of gap and lists the pins behind it.
set check_file $::env(REPORTS_DIR)/6_check_setup.rpt
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $check_file
set gaps [dict create inputs 0 outputs 0 endpoints 0]
set channel [open $check_file r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {There (?:are|is) (\d+) input ports? missing} $line -> count]} {
    dict set gaps inputs $count
  } elseif {[regexp {There (?:are|is) (\d+) output ports? missing} $line -> count]} {
    dict set gaps outputs $count
  } elseif {[regexp {There (?:are|is) (\d+) unconstrained endpoints?} $line -> count]} {
    dict set gaps endpoints $count
  } elseif {[string match "Warning*" $line]} {
    error "pnr_report: unparsed line of check_setup: $line"
  }
}
close $channel
puts $report [format "unconstrained_inputs %d" [dict get $gaps inputs]]
puts $report [format "unconstrained_outputs %d" [dict get $gaps outputs]]
puts $report [format "unconstrained_endpoints %d" [dict get $gaps endpoints]]

# AREA
# Macros count as cells, and their area is in the total.
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} continue
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_area [expr {$cell_area / double($units * $units)}]
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / double($units * $units)}]
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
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
