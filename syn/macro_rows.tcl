# Register files in rows along the top and bottom of the core
#
# The register files bring all their pins out on M4 along one vertical
# edge, and M1 to M4 are blocked over them. Stacked or packed tight, their
# pin edges faced each other or a neighbour's back and detailed routing
# failed there. We line them up side by side in rows at the core's top and
# bottom edges, leave a routing channel beside every pin edge, and turn
# each one so that its pins face the middle of the die. A row that is full
# goes on in a second row further in. Macros are taken in name order, so
# the register files of one unit stay together.

set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]

# Gaps, from microns. The flow runs this file inside a procedure, so
# everything here stays local.
set channel [expr {round(12.0 * $units)}]
set edge_gap [expr {round(2.0 * $units)}]
set row_gap [expr {round(30.0 * $units)}]
set tallest 0
set core [$block getCoreArea]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]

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
set middle [expr {([$core xMin] + [$core xMax]) / 2}]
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

  # Next row when this one is full
  if {$x + $width > $right} {
    incr row
    incr rows_used
    set x $left
  }

  # Row y: even rows hang from the top, odd rows stand on the bottom
  set depth [expr {($row / 2) * ($row_gap + $tallest)}]
  if {$row % 2 == 0} {
    set y [expr {[$core yMax] - $edge_gap - $depth - $height}]
  } else {
    set y [expr {[$core yMin] + $edge_gap + $depth}]
  }
  set y [expr {[$core yMin] + (($y - [$core yMin]) / $row_height) * $row_height}]

  # Pins on the left edge in R0, so mirror the macros left of the middle
  if {$x + $width / 2 < $middle} {
    set orient MY
  } else {
    set orient R0
  }

  $inst setPlacementStatus PLACED
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr placed
  set x [expr {$x + $width + $channel}]
}

puts "macro_rows: $placed register files in $rows_used rows"

# Then onto the M5 track grid
source [file join [file dirname [info script]] macro_tracks.tcl]
