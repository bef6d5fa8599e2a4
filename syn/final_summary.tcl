# Figures of the routed block for syn/pnr_report.py

set summary [open $::env(REPORTS_DIR)/6_ilc_summary.rpt w]

# CELLS AND AREA
# Fillers, taps and decaps have power pins only and are not counted.
proc logic_master {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} { return 1 }
  }
  return 0
}

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![logic_master $master]} { continue }
  incr cells
  if {[$master isBlock]} { incr macros }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]
set cell_area [expr {$cell_area / ($micron * $micron)}]

puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "area [format %.1f $cell_area]"
puts $summary "core_area [format %.1f $core_area]"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $summary "setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $summary "hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# UNROUTED NETS
# A signal net with two or more pins and no wire was not routed.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $summary "unrouted $unrouted"

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/6_ilc_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/6_ilc_hold_$corner.rpt
  report_checks -path_delay max -corner $corner \
    > $::env(REPORTS_DIR)/6_ilc_setup_path_$corner.rpt
  report_checks -path_delay min -corner $corner \
    > $::env(REPORTS_DIR)/6_ilc_hold_path_$corner.rpt
}

close $summary
