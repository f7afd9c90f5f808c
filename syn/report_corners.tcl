# Corner and routing report of the final layout

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Count the cells and their area, fill and taps left out
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
}
set microns [$block getDbUnitsPerMicron]
puts $report "cells $cells"
puts $report [format "area %.1f" [expr {$area / $microns / $microns}]]

# Count signal nets with pins to join and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report

# Write the worst setup and hold path of each path group and corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "report_corners: $check at $corner"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format summary > $::env(REPORTS_DIR)/6_${check}_${corner}.rpt
  }
}

# Write the worst recovery and removal path of each corner, the checks of the asynchronous
# clears and sets against the unit's reset input
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    puts "report_corners: $check at $corner"
    report_checks -path_delay $delay -corner $corner -path_group asynchronous \
      -format summary > $::env(REPORTS_DIR)/6_${check}_${corner}.rpt
  }
}
