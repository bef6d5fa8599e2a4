# ARGUMENTS
# The standard-cell libraries must come before the macros' because the first
# library read sets the time unit.
lassign $argv top file_list sdc out_dir threads dont_use
set libraries [lrange $argv 6 end]

# FILE LISTS
# As in the simulators, the words of a list named by -F count from its own
# folder and those of a list named by -f from the current one.
proc read_file_list {path base defines_var includes_var} {
  upvar $defines_var defines
  upvar $includes_var includes
  set channel [open $path]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $channel] ""]
  close $channel
  set files {}
  set next ""
  foreach word $words {
    if {$next eq "-f"} {
      lappend files {*}[read_file_list [file join $base $word] "" defines includes]
    } elseif {$next eq "-F"} {
      set list_path [file join $base $word]
      lappend files {*}[read_file_list $list_path [file dirname $list_path] defines includes]
    } elseif {$word in {-f -F}} {
      set next $word
      continue
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} { lappend includes [file join $base $folder] }
      }
    } else {
      lappend files [file join $base $word]
    }
    set next ""
  }
  return $files
}

set defines {}
set includes {}
set sources [read_file_list $file_list "" defines includes]

# LIBRARIES AND SOURCES
set_thread_count $threads
read_liberty {*}$libraries
set_dont_use -quiet $dont_use

# A module kept in place has its own ports in the netlist and the times of
# the whole design, so the paths across its ports can be traced.
if {[info exists ::env(SYN_KEEP)] && $::env(SYN_KEEP) ne ""} {
  set_keep_hierarchy -in_place $::env(SYN_KEEP)
}

set rtl_options [list -top $top -ignore_assertions]
foreach define $defines { lappend rtl_options -define $define }
foreach folder $includes { lappend rtl_options -include $folder }
if {[info exists ::env(SYN_PARAMS)]} {
  foreach setting $::env(SYN_PARAMS) { lappend rtl_options -parameter $setting }
}

# Modules kept as black boxes stay instances with their own ports, so the
# logic of a parent can be built without its laid-out sub-units. A box with
# parameters is written as box__hash, the name the equivalence reference gives it.
if {[info exists ::env(SYN_BOXES)] && [string trim $::env(SYN_BOXES)] ne ""} {
  foreach module $::env(SYN_BOXES) { lappend rtl_options -blackbox $module }
  lappend rtl_options -boxes_by_parameters
}
read_rtl {*}$rtl_options {*}$sources

set_design_rules -same_polarity
read_sdc $sdc

# SYNTHESIS
# The inner stages guide the equivalence checker and leave the netlist as it is.
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_worst_slack -digits 1 > $out_dir/slack.txt
report_tns -digits 1 >> $out_dir/slack.txt
report_checks -path_count 10 -digits 1 > $out_dir/paths.txt
report_checks -path_count 2000 -format end -digits 1 > $out_dir/endpoints.txt

# Timing without wire loads separates logic depth from the high-fanout nets
# that this timing leaves unbuffered and layout repairs.
report_checks -path_count 10 -digits 1 -no_wires > $out_dir/paths_no_wires.txt
report_checks -path_count 2000 -format end -digits 1 -no_wires > $out_dir/endpoints_no_wires.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# SUMMARY
set cells [get_cells *]
set macros {}
foreach cell $cells {
  if {[get_property $cell is_macro]} { lappend macros [get_property $cell ref_name] }
}
set macro_count {}
foreach name [lsort -unique $macros] {
  lappend macro_count "$name [llength [lsearch -all $macros $name]]"
}

set summary [open $out_dir/summary.txt w]
puts $summary "top          $top"
puts $summary "cells        [llength $cells]"
puts $summary "macros       [llength $macros]"
foreach line $macro_count { puts $summary "  $line" }
puts $summary "worst slack  [format %.1f [worst_slack -max]]"
puts $summary "total slack  [format %.1f [total_negative_slack -max]]"
close $summary
