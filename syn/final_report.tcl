# Summary of the routed top for syn/layout_summary.py, after the flow's final timing

set summary_file $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_file w]

# Clock periods, so that the summary can hold them to the targets
foreach clock [all_clocks] {
  puts $summary [format "period %s %.1f" [get_name $clock] [get_property $clock period]]
}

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

# Cells and macros, with tie cells and the hold buffers of the repairs
set block [ord::get_db_block]
set cells 0
set macros 0
set ties 0
set hold_buffers 0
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
  if {[string match TIE* [$master getName]]} {
    incr ties
  }
  if {[string match hold* [$instance getName]]} {
    incr hold_buffers
  }
}

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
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
puts $summary [format "tie_cells %d" $ties]
puts $summary [format "hold_buffers %d" $hold_buffers]
puts $summary [format "nets %d" $nets]
puts $summary [format "unrouted %d" $unrouted]

# Skew of each clock tree at the slow corner
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] == 0} {
    continue
  }
  sta::redirect_string_begin
  report_clock_skew -setup -corner $::env(CORNER) -clock $clock -digits 1
  set text [sta::redirect_string_end]
  if {[regexp {(-?[0-9]+\.[0-9]) +setup skew} $text -> skew]} {
    puts $summary "skew [get_name $clock] $skew"
  } elseif {[string match "*No launch/capture paths found*" $text]} {
    # A forwarded clock leaving on a port has no flops of its own
    puts $summary "skew [get_name $clock] none"
  } else {
    puts $summary "skew [get_name $clock] unread"
  }
}

# Gaps in the constraints: ports without a minimum or maximum delay,
# unclocked registers, untimed endpoints, loops and unconnected generated
# clocks. The check returns 0 and lists the port or pin behind each gap.
# Two kinds are expected: a forwarded clock leaving on an output port,
# which is a clock source rather than data, and a register fed by the
# straps alone, whose paths are false because the straps are constant in
# a tile. Every other name is a gap.
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set strap_names {}
foreach port [get_ports -quiet {tile_xy_i* mesh_max_i*}] {
  lappend strap_names [get_full_name $port]
}

proc fed_by_straps_alone {name strap_names} {
  set pins [get_pins -quiet $name]
  if {[llength $pins] == 0} {
    return 0
  }
  set starts [get_fanin -to $pins -startpoints_only -flat]
  if {[llength $starts] == 0} {
    return 0
  }
  foreach start $starts {
    if {[lsearch -exact $strap_names [get_full_name $start]] < 0} {
      return 0
    }
  }
  return 1
}

sta::redirect_string_begin
set constrained [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops -generated_clocks]
set text [sta::redirect_string_end]
set gaps 0
set listed 0
foreach line [split $text "\n"] {
  if {![regexp {^\s+(\S+)\s*$} $line -> name]} {
    continue
  }
  incr listed
  if {[lsearch -exact $clock_sources $name] >= 0} {
    puts $summary "unconstrained clock_port $name"
  } elseif {[fed_by_straps_alone $name $strap_names]} {
    puts $summary "unconstrained strap $name"
  } else {
    puts $summary "constraint_gap $name"
    incr gaps
  }
}
if {!$constrained && $listed == 0} {
  puts $summary "constraint_gap unlisted"
  incr gaps
}
puts $summary "constraint_gaps $gaps"

# Slack of the first path in picoseconds, or none
proc slack_text {paths} {
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [expr {[[lindex $paths 0] slack] / 1e-12}]]
}

# The crossing with propagated clocks. The constraints bound its paths with
# clock latency ignored, so here we time them against their least distance
# from the write with both trees counted: the read against 37/64 cycle, and
# the write-pointer samples against 14.5 code steps (16 steps, less the 1.5
# that drift can take). The samples' own bound is the more specific, so
# they are timed apart and left out of the read's figure. A read that
# leaves on a core port is timed to the port's output delay, with the
# capturing flop's tree outside this layout.
set rx_clocks [get_clocks -quiet rx_clk_*]
if {[llength $rx_clocks] > 0} {
  set period [get_property [get_clocks core_clk] period]
  set read_distance [expr {$period * 37.0 / 64.0}]
  set_max_delay -from $rx_clocks -to [get_clocks core_clk] $read_distance
  set_max_delay -from $rx_clocks -to [get_clocks core_clk_io] $read_distance
  set sample_pattern {*sample_rise_q* *sample_fall_q*}
  set pointer_samples [get_cells -quiet -hierarchical $sample_pattern]
  if {[llength $pointer_samples] > 0} {
    set_max_delay -from $rx_clocks -to $pointer_samples [expr {$period * 14.5 / 64.0}]
  }
  foreach corner $::env(CORNERS) {
    set reads {}
    set paths [find_timing_paths -path_delay max -corner $corner -from $rx_clocks \
      -to [get_clocks core_clk] -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
    foreach path $paths {
      set endpoint [get_full_name [get_property $path endpoint]]
      if {![string match [lindex $sample_pattern 0] $endpoint] \
        && ![string match [lindex $sample_pattern 1] $endpoint]} {
        set reads [list $path]
        break
      }
    }
    puts $summary "crossing $corner [slack_text $reads]"

    set paths [find_timing_paths -path_delay max -corner $corner -from $rx_clocks \
      -to [get_clocks core_clk_io] -group_path_count 1 -sort_by_slack]
    puts $summary "crossing_port $corner [slack_text $paths]"
    if {[llength $paths] > 0} {
      set required [expr {[[lindex $paths 0] data_required_time] / 1e-12}]
      puts $summary [format "port_share %s %.1f" $corner [expr {$read_distance - $required}]]
    }

    set paths {}
    if {[llength $pointer_samples] > 0} {
      set paths [find_timing_paths -path_delay max -corner $corner -from $rx_clocks \
        -to $pointer_samples -group_path_count 1 -sort_by_slack]
    }
    puts $summary "pointer_sample $corner [slack_text $paths]"
  }
}

# The switch's part of the early flit's crossing read, from its inputs to
# the slot unit's claim. Its share of the read is the link's output delay
# on that port (30 % of the period), counted from the port with no input
# delay and with the capturing tree. The link's port read and this add up
# to the tile's margin, less the wire between the two units. Both write
# the share they assume, which the summary holds equal.
set early_flit_ports [get_ports -quiet in_early_flit_i*]
if {[llength $early_flit_ports] > 0} {
  set share [expr {[get_property [get_clocks core_clk] period] * 0.30}]
  set_clock_latency -source 0 [get_clocks core_clk_io]
  set_input_delay -clock core_clk_io 0 $early_flit_ports
  set_max_delay -from $early_flit_ports -to [get_clocks core_clk] $share
  foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -corner $corner -from $early_flit_ports \
      -to [get_clocks core_clk] -group_path_count 1 -sort_by_slack]
    puts $summary "crossing_in $corner [slack_text $paths]"
    puts $summary [format "port_share %s %.1f" $corner $share]
  }
}
puts $summary "end"
close $summary

# Delays of the slow corner for the gate-level run
write_sdf -corner $::env(CORNER) $::env(RESULTS_DIR)/6_final.sdf
