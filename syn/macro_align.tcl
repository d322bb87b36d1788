# =============================================================================
# macro_align.tcl : set register-file pins between M5 tracks
# =============================================================================

# The register-file pins are 24 nm squares on M4 at the macro edge, and the
# power pins start 24 nm inside them. Where an M5 track fell between a pin
# and the power pins, the router dropped its vias there and left shorts and
# spacing faults against the power pins, hundreds per macro. Each macro is
# moved by at most half a track so that an M5 track runs on the outer edge
# of its pin column and the next one on the power pins, where no via goes.

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set grid  [$block findTrackGrid [$tech findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set pitch  [expr {[lindex $tracks 1] - $origin}]
set step   [expr {max(1, [$tech getManufacturingGrid])}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Pin column of the signal pins
  set left  {}
  set right {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    if {$left eq "" || [$box xMin] < $left} {
      set left [$box xMin]
    }
    if {$right eq "" || [$box xMax] > $right} {
      set right [$box xMax]
    }
  }
  if {$left eq ""} {
    continue
  }

  # Shift a track onto the outer edge, on the manufacturing grid
  set box [$inst getBBox]
  if {$left + $right < [$box xMin] + [$box xMax]} {
    set edge $left
  } else {
    set edge $right
  }
  set phase [expr {($edge - $origin) % $pitch}]
  if {2 * $phase <= $pitch} {
    set shift [expr {-$phase}]
  } else {
    set shift [expr {$pitch - $phase}]
  }
  set shift [expr {$step * round(double($shift) / $step)}]
  if {$shift == 0} {
    continue
  }
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts [format "macro_align: %s moved by %d dbu" [$inst getName] $shift]
}
