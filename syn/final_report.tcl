# Summary of the routed top, after the flow's final timing: slacks per
# corner and clock, area, cell counts and utilization

set summary_file $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_file w]

# Worst slack of the paths each clock captures, setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
        -to [get_clocks $name] -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        puts $summary "slack $corner $name $check none"
      } else {
        set slack [[lindex $paths 0] slack]
        puts $summary [format "slack %s %s %s %.1f" $corner $name $check \
          [expr {$slack / 1e-12}]]
      }
    }
  }
}

# Cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set units [[ord::get_db_tech] getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master isEndCap] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $units / $units}]

puts $summary [format "cells %d" $cells]
puts $summary [format "macros %d" $macros]
puts $summary [format "cell_area %.1f" $cell_area]
puts $summary [format "macro_area %.1f" $macro_area]
puts $summary [format "die_area %.1f" $die_area]
puts $summary [format "utilization %.1f" \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
close $summary

# Delays of the slow corner for the gate-level run
write_sdf -corner $::env(CORNER) $::env(RESULTS_DIR)/6_final.sdf
