# Register-file columns on the M5 track grid
#
# The register files bring their pins out on M4 along one vertical edge,
# 0.024 um from the ends of their own M4 supply rails, and the faults of
# detailed routing beside them sit in that gap. In the routed network
# interface all eight macros with 244 to 416 faults had an M5 track within
# the pins, while the nine with a track within 0.007 um of the inner end of
# the pins had 13 or fewer. So each macro is moved sideways by under half a
# track pitch to put a track exactly there.

set block [ord::get_db_block]
set m5_grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set track_x [$m5_grid getGridX]
set track_origin [lindex $track_x 0]
set track_pitch [expr {[lindex $track_x 1] - $track_origin}]
set core [$block getCoreArea]

# Depth of the signal pins from the macro's left edge, in its own frame
proc pin_depth {master} {
  set depth 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set depth [expr {max($depth, [$box xMax])}]
      }
    }
  }
  return $depth
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 - MX {
      set inner_end [expr {[$box xMin] + [pin_depth $master]}]
    }
    R180 - MY {
      set inner_end [expr {[$box xMax] - [pin_depth $master]}]
    }
    default {
      puts "macro_tracks: [$inst getName] is turned ([$inst getOrient]) and stays where it is"
      continue
    }
  }

  # Smallest shift that keeps the macro inside the core
  set shift [expr {($track_origin - $inner_end) % $track_pitch}]
  if {$shift > $track_pitch / 2} {
    set shift [expr {$shift - $track_pitch}]
  }
  if {[$box xMin] + $shift < [$core xMin]} {
    set shift [expr {$shift + $track_pitch}]
  } elseif {[$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift - $track_pitch}]
  }

  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
}
