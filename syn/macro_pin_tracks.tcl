# Macro pin edges on tracks
# The register-file and SRAM macros have their signal pins on M4 along one edge, 0.024 um deep, and
# the M4 supply rails end 0.048 um inside that edge. Where a track of the layer above crosses a pin
# or lies just inside the edge, the router drops its access via there, and the via's M4 enclosure
# comes within 0.004 um of the rail ends. We shift each placed macro by at most half a track pitch
# in x so that a track of the layer above runs along the outer edge of its pin column. The access
# via then sits on the macro edge and keeps 0.025 um from the rail ends.

proc macro_pin_column {inst} {
  set left ""
  set right ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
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
  return [list $left $right]
}

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set pin_layer [$tech findLayer M4]
set via_layer [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
set tracks [[$block findTrackGrid $via_layer] getGridX]
set track_origin [lindex $tracks 0]
set track_pitch [expr {[lindex $tracks 1] - $track_origin}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }

  # Only macros with one column of pins
  lassign [macro_pin_column $inst] left right
  if {$left eq "" || $right - $left >= $track_pitch} {
    continue
  }

  # Nearest shift that puts a track on the outer pin edge
  set box [$inst getBBox]
  set edge [expr {$right - [$box xMin] < [$box xMax] - $left ? $left : $right}]
  set phase [expr {($edge - $track_origin) % $track_pitch}]
  set shift [expr {$phase > $track_pitch / 2 ? $track_pitch - $phase : -$phase}]
  if {$shift == 0} {
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "Macro [$inst getName] moved [expr {double($shift) / [$block getDbUnitsPerMicron]}] um in x"
}
