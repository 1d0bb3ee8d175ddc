# The register-file macro has its pins on M4 along one side edge, each 24 nm long beside a supply rail of
# its own. The router reaches such a pin cleanly only with a horizontal wire from outside, which it does
# when the outer edge of the pins lies halfway between two M5 tracks and the pins sit on M4 tracks, and
# where the macro is not flipped upside down. Every macro keeps its place within the halo and is moved by
# less than half a track pitch to that grid.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# track grids of the platform, in database units
set m4_pitch [expr {round(0.048 * $dbu)}]
set m5_pitch [expr {round(0.048 * $dbu)}]
set m5_offset [expr {round(0.012 * $dbu)}]

proc snap {value grid phase} {
  return [expr {$phase + round(double($value - $phase) / $grid) * $grid}]
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set width [$master getWidth]
  set orient [$inst getOrient]

  # pins on the left edge as drawn, or on the right edge when mirrored about the y axis
  switch -- $orient {
    R0 - MX {
      set orient R0
      set left [snap [$box xMin] $m5_pitch [expr {$m5_offset + $m5_pitch / 2}]]
    }
    MY - R180 {
      set orient MY
      set right [snap [$box xMax] $m5_pitch [expr {$m5_offset + $m5_pitch / 2}]]
      set left [expr {$right - $width}]
    }
    default {
      error "macro [$inst getName] has orientation $orient, which the grid does not cover"
    }
  }
  set bottom [snap [$box yMin] $m4_pitch 0]

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list [expr {double($left) / $dbu}] \
    [expr {double($bottom) / $dbu}]] -orientation $orient -exact
  $inst setPlacementStatus $status
}
