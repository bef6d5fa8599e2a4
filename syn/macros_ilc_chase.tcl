# Register-file macros of Chase in one row

# The macro placer puts the four macros back to back, 0.45 um apart, and the
# router leaves its spacing faults in that gap. They go in one row along the
# bottom instead, pins to the left, each with 16 um of routing before the
# next. A y on the 48 nm M4 grid keeps their pins on the tracks.
set block [ord::get_db_block]
foreach blockage [$block getBlockages] {
  odb::dbBlockage_destroy $blockage
}

set names {
  u_dist.g_queue\[0\].u_ram.g_macros.g_row\[0\].g_col\[0\].g_128x64.u_macro
  u_dist.g_queue\[0\].u_ram.g_macros.g_row\[1\].g_col\[0\].g_128x64.u_macro
  u_dist.g_queue\[1\].u_ram.g_macros.g_row\[0\].g_col\[0\].g_128x64.u_macro
  u_dist.g_queue\[1\].u_ram.g_macros.g_row\[1\].g_col\[0\].g_128x64.u_macro
}
set x [ord::microns_to_dbu 19.980]
set y [ord::microns_to_dbu 9.984]
set step [ord::microns_to_dbu 25.002]
foreach name $names {
  set inst [$block findInst $name]
  $inst setPlacementStatus PLACED
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  set x [expr {$x + $step}]
}

# Halo
set halo [ord::microns_to_dbu 2]
foreach name $names {
  set inst [$block findInst $name]
  set box [$inst getBBox]
  [odb::dbBlockage_create $block [expr {[$box xMin] - $halo}] [expr {[$box yMin] - $halo}] \
    [expr {[$box xMax] + $halo}] [expr {[$box yMax] + $halo}] $inst] setSoft
}
