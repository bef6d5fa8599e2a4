# Move each RAM macro off the M5 tracks at its pin column

# Where an M5 track crosses the pins of a register-file macro, the router
# leaves M4 spacing faults between its wires on the pins and the macro's
# power stripes 24 nm inside the edge. Each macro is shifted by less than
# half a track so that its pin column lies midway between two M5 tracks.
set block [ord::get_db_block]
set layer [[ord::get_db_tech] findLayer M5]
set grid [$block findTrackGrid $layer]
lassign [$grid getGridPatternX 0] track_origin track_count track_pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} { continue }

  set pin_box {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} { continue }
    set pin_box [$iterm getBBox]
    break
  }
  if {$pin_box eq {}} { continue }

  set pin_left  [$pin_box xMin]
  set pin_width [expr {[$pin_box xMax] - $pin_left}]
  set target [expr {($track_pitch - $pin_width) / 2}]
  set phase [expr {($pin_left - $track_origin) % $track_pitch}]
  set shift [expr {$target - $phase}]
  if {$shift > $track_pitch / 2} { set shift [expr {$shift - $track_pitch}] }
  if {$shift <= -$track_pitch / 2} { set shift [expr {$shift + $track_pitch}] }
  if {$shift == 0} { continue }

  set box [$inst getBBox]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[$box xMin] + $shift}] [$box yMin]
  $inst setPlacementStatus $status
  puts "moved [$inst getName] by $shift to put its pins between M5 tracks"
}
