# The macros have their signal pins on M4 along one edge, 24 to 72 nm from
# their own M4 power straps. A V4 via dropped onto such a pin from an M5 track
# puts its M4 enclosure within spacing of the strap, and the router takes that
# way in wherever an M5 track runs over the pin column. V4 is therefore
# blocked over each pin column and 0.1 um either side of it, so every pin is
# reached along its M4 track from outside.
set pin_margin [ord::microns_to_dbu 0.1]
set block [ord::get_db_block]
set via_layer [[ord::get_db_tech] findLayer V4]

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # Pin columns, by their x extent
  set columns [dict create]
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
      continue
    }
    set box [$iterm getBBox]
    set key [list [$box xMin] [$box xMax]]
    if { [dict exists $columns $key] } {
      lassign [dict get $columns $key] low high
      dict set columns $key [list [expr { min($low, [$box yMin]) }] [expr { max($high, [$box yMax]) }]]
    } else {
      dict set columns $key [list [$box yMin] [$box yMax]]
    }
  }

  dict for {key span} $columns {
    lassign $key left right
    lassign $span low high
    odb::dbObstruction_create $block $via_layer \
      [expr { $left - $pin_margin }] [expr { $low - $pin_margin }] \
      [expr { $right + $pin_margin }] [expr { $high + $pin_margin }]
  }
  puts "V4 kept off [dict size $columns] pin columns of [$inst getName]"
}
