# Synthesis margin for the wires of the layout

# Synthesis builds for 90 % of the core period, because the synthesis tool
# otherwise spends any slack on area and the layout then has none left for
# wire delay. The margin goes on every clock that captures a path, the
# virtual port clock and the forwarded link clocks included. Only synthesis
# reads this file, after constraints.sdc, and its reports time against
# constraints.sdc alone again.
set margin_share 0.10
set core_period 2604
set_clock_uncertainty -setup [expr {$core_period * $margin_share}] [all_clocks]

# Clock uncertainty does not shorten a path held by set_max_delay, so the
# bounds of constraints.sdc are given again here, short by the same share.
# They must follow that file's values.
set tck_bound [expr {$core_period * (1.0 - $margin_share)}]
set crossing_bound [expr {1100 * (1.0 - $margin_share)}]
set sample_bound [expr {550 * (1.0 - $margin_share)}]

set core_clocks [get_clocks -quiet {core_clk core_clk_io}]
set tck_clocks [get_clocks -quiet tck]
if {[llength $tck_clocks] > 0} {
  set_max_delay -ignore_clock_latency -from $tck_clocks -to $core_clocks $tck_bound
  set_max_delay -ignore_clock_latency -from $core_clocks -to $tck_clocks $tck_bound
}

set rx_clocks [get_clocks -quiet rx_clk_*]
foreach clock $rx_clocks {
  set_max_delay -ignore_clock_latency -from $clock -to $core_clocks $crossing_bound
  set_max_delay -ignore_clock_latency -from $core_clocks -to $clock $crossing_bound
}

set pointer_samples [get_cells -quiet -hierarchical {*sample_rise_q* *sample_fall_q*}]
if {[llength $rx_clocks] > 0 && [llength $pointer_samples] > 0} {
  set_max_delay -ignore_clock_latency -from $rx_clocks -to $pointer_samples $sample_bound
}
