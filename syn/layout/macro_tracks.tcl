# The macro has its signal pins on M4 at the pitch of the M4 tracks, but its height is not a whole number
# of track pitches, so where the placer leaves it (and in every flipped orientation) its pins can fall
# between two tracks, which M4's on-grid rule leaves the router no way to reach. Every macro is moved up
# or down by less than half a pitch so that its pins lie on the M4 tracks.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer M4]
set tracks [$block findTrackGrid $layer]
set track_y [$tracks getGridY]
set origin [lindex $track_y 0]
set pitch [expr {[lindex $track_y 1] - $origin}]

set macros 0
set moved 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  incr macros

  # centre of the first signal pin on M4
  set centre ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set centre [expr {([$box yMin] + [$box yMax]) / 2}]
    break
  }
  if {$centre eq ""} {
    error "macro [$inst getName] has no signal pin"
  }
  set shift [expr {$origin + round(double($centre - $origin) / $pitch) * $pitch - $centre}]
  if {$shift == 0} {
    continue
  }
  incr moved

  set box [$inst getBBox]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list [expr {double([$box xMin]) / $dbu}] \
    [expr {double([$box yMin] + $shift) / $dbu}]] -orientation [$inst getOrient] -exact
  $inst setPlacementStatus $status
}
puts "macro tracks: $moved of $macros macros moved onto the M4 tracks"
