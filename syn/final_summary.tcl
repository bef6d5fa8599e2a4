# Figures of the routed block for syn/pnr_report.py

set reports $::env(REPORTS_DIR)
set block [ord::get_db_block]
set ::ilc_figures {}
set summary_path $reports/6_ilc_summary.rpt
file delete $summary_path

proc add_figure {name value} {
  lappend ::ilc_figures "$name $value"
}

# CELLS AND AREA
# Fillers, taps and decaps have power pins only and are not counted.
proc logic_master {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} { return 1 }
  }
  return 0
}

set micron [$block getDbUnitsPerMicron]
set cells 0
set tie_cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![logic_master $master]} { continue }
  incr cells
  if {[string match TIE* [$master getName]]} { incr tie_cells }
  if {[$master isBlock]} { incr macros }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]
set cell_area [expr {$cell_area / ($micron * $micron)}]

add_figure cells $cells
add_figure tie_cells $tie_cells
add_figure macros $macros
add_figure area [format %.1f $cell_area]
add_figure core_area [format %.1f $core_area]

# SLACK PER CORNER
# Without a single timed path the slack comes back as a huge positive
# number, which must not read as met.
proc slack_figure {value} {
  if {$value > 1e29} { return none }
  return [format %.1f $value]
}

foreach corner $::env(CORNERS) {
  add_figure setup_$corner [slack_figure [worst_slack -max -corner $corner]]
  add_figure hold_$corner [slack_figure [worst_slack -min -corner $corner]]
}

# CLOCK
# The period of the clock on port i_clk, or 0 where there is none
set clock_period 0
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    if {[get_full_name $source] eq "i_clk"} {
      set clock_period [get_property $clock period]
    }
  }
}
add_figure clocks [llength [all_clocks]]
add_figure clock_period [format %.1f $clock_period]

# CONSTRAINT GAPS
# Ports without a minimum or a maximum delay, unclocked registers,
# unconstrained endpoints and loops, each listed in the report.
set constraints_report $reports/6_ilc_constraints.rpt
set constraints_clean [check_setup -verbose > $constraints_report]
set gaps 0
set channel [open $constraints_report]
foreach line [split [read $channel] \n] {
  if {[regexp {^Warning: There (?:are|is) (\d+) } $line -> count]} {
    incr gaps $count
  } elseif {[string match Warning:* $line]} {
    incr gaps
  }
}
close $channel
if {!$constraints_clean && $gaps == 0} { set gaps 1 }
add_figure constraint_gaps $gaps

# EXCEPTIONS
# The constraints as timed here. Once the reset's false path is lifted,
# ilc.sdc leaves only the commands below. Any other command counts, because
# a derate, a constant or a clock latency relaxes timing as much as an
# exception does.
set constraints_sdc $reports/6_ilc_constraints.sdc
write_sdc $constraints_sdc
set allowed {current_design create_clock set_propagated_clock set_input_delay set_output_delay}
set exceptions 0
set channel [open $constraints_sdc]
foreach line [split [read $channel] \n] {
  if {[regexp {^(\S+)} $line -> command] && ![string match #* $command]
      && $command ni $allowed} {
    incr exceptions
  }
}
close $channel
add_figure exceptions $exceptions

# ROUTING
# A signal net with two or more pins and no wire was not routed.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
add_figure unrouted $unrouted
add_figure routed [expr {[design_is_routed] ? 1 : 0}]

# DESIGN RULES OF THE FINAL LAYOUT
# The router counts its own violations before fill cells go in, so the
# final layout is checked again.
drt::check_drc -output_file $reports/6_ilc_drc.rpt -marker_name ILC_FINAL
set category [$block findMarkerCategory ILC_FINAL]
if {$category eq "NULL"} { error "no results of the final design rule check" }
add_figure drc_final [$category getMarkerCount]
add_figure antennas [check_antennas -report_file $reports/6_ilc_antennas.rpt]

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end \
    > $reports/6_ilc_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end \
    > $reports/6_ilc_hold_$corner.rpt
  report_checks -path_delay max -corner $corner \
    > $reports/6_ilc_setup_path_$corner.rpt
  report_checks -path_delay min -corner $corner \
    > $reports/6_ilc_hold_path_$corner.rpt
}

# SUMMARY
# It is written under a temporary name and renamed at the end, so a run that
# stops part way leaves no summary to be read. An older one went above.
set summary [open $summary_path.tmp w]
puts $summary [join $::ilc_figures \n]
close $summary
file rename $summary_path.tmp $summary_path
