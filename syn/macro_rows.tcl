# Register files in rows along the top and bottom of the core
#
# The register files bring all their pins out on M4 along one vertical
# edge, and M1 to M4 are blocked over them. Stacked or packed tight, their
# pin edges faced each other or a neighbour's back and detailed routing
# failed there. We line them up side by side in rows at the core's top and
# bottom edges and leave a routing channel beside every pin edge. A row
# that is full goes on in a second row further in. Macros are taken in
# name order, so the register files of one unit stay together.
#
# Every macro stays unmirrored, pins to the left. In the first small
# router laid out this way, with the macros left of the middle mirrored
# to face it, all 1,521 faults of detailed routing sat at the pin edges of
# the eleven fakeregfile_128x64 in the bottom row (ten of them mirrored),
# and none at the five unmirrored ones in the top row or at any other
# macro. Why the bottom row failed was not found.

set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]

# Gaps, from microns. The flow runs this file inside a procedure, so
# everything here stays local.
set channel [expr {round(12.0 * $units)}]
set edge_gap [expr {round(2.0 * $units)}]
set row_gap [expr {round(30.0 * $units)}]
set tallest 0

# The platform's grid puts a VSS and VDD pair of M5 straps every 5.4 um,
# covering 0.24 to 0.552 um from the core's left edge in each period. A
# strap over a pin column would lie where the pins need their vias to M5,
# and one across the edge of a register file in the first small router
# layout also left 44 of its supply vias out. So we put every pin column
# in the middle of the gap between two pairs.
set strap_pitch [expr {round(5.4 * $units)}]
set gap_middle [expr {[$core xMin] + round(3.096 * $units)}]

# Macros by name
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
    set tallest [expr {max($tallest, [[$inst getMaster] getHeight])}]
  }
}
set macros [lsort -index 0 $macros]

# Rows from the outside in: top, bottom, then the next pair inward
set left [expr {[$core xMin] + $edge_gap}]
set right [expr {[$core xMax] - $edge_gap}]
set row 0
set x $left
set row_depth 0
set placed 0
set rows_used 1

foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  # Next row when this one is full, with room for the snap below
  if {$x + $width + $strap_pitch > $right} {
    incr row
    incr rows_used
    set x $left
  }

  # Pin column, the left edge, to the middle of the next strap gap
  set x [expr {$x + ($gap_middle - $x) % $strap_pitch}]

  # Row y: even rows hang from the top, odd rows stand on the bottom
  set depth [expr {($row / 2) * ($row_gap + $tallest)}]
  if {$row % 2 == 0} {
    set y [expr {[$core yMax] - $edge_gap - $depth - $height}]
  } else {
    set y [expr {[$core yMin] + $edge_gap + $depth}]
  }

  # place_macro puts the M4 pins on their tracks. The macro placer
  # before us leaves the macros locked, and those not moved yet may still
  # lie where this one goes.
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -orientation R0 -allow_overlap \
    -location [list [expr {double($x) / $units}] [expr {double($y) / $units}]]
  incr placed
  set x [expr {$x + $width + $channel}]
}

puts "macro_rows: $placed register files in $rows_used rows"

# Then onto the M5 track grid
source [file join [file dirname [info script]] macro_tracks.tcl]
