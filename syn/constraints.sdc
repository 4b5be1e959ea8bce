# Core and TCK clocks, port delays for ASAP7 (picoseconds)

set core_period 2604
set tck_period 20000

# Port budgets as shares of the period
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.05

create_clock -name core_clk -period $core_period [get_ports clk_i]
set core_clock_ports [get_ports clk_i]

# The TAP ports exist only on tops that hold the configuration unit
set tck_clock_ports [get_ports -quiet tck_i]
set tck_data_ports [get_ports -quiet {tms_i tdi_i trst_ni tdo_o}]
if {[llength $tck_clock_ports] > 0} {
  create_clock -name tck -period $tck_period $tck_clock_ports
  set_clock_groups -asynchronous -group core_clk -group tck
}

# Forwarded clocks of the inbound links. They run at the core frequency
# with unknown phase, so the crossing is timed as data only: the crossing
# FIFO's write side on the forwarded clock, its read with the RX check on
# the core clock within 1.5 ns of the write.
set rx_clock_ports [get_ports -quiet {link_rx_clk_i* rx_clk_i}]
set rx_clocks {}
set index 0
foreach port $rx_clock_ports {
  create_clock -name rx_clk_$index -period $core_period $port
  lappend rx_clocks [get_clocks rx_clk_$index]
  incr index
}
foreach clock $rx_clocks {
  set_max_delay -ignore_clock_latency -from $clock -to [get_clocks core_clk] 1500
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to $clock 1500
}

proc set_port_delays {clock period inputs outputs} {
  global input_max_share input_min_share output_max_share output_min_share
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {$period * $input_max_share}] $inputs
    set_input_delay -clock $clock -min [expr {$period * $input_min_share}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {$period * $output_max_share}] $outputs
    set_output_delay -clock $clock -min [expr {$period * $output_min_share}] $outputs
  }
}

# Inbound link wires arrive with their port's forwarded clock
set rx_data_ports [get_ports -quiet {link_rx_i* rx_wires_i*}]
set rx_count [llength $rx_clocks]
if {$rx_count > 0} {
  set wires_per_link [expr {[llength $rx_data_ports] / $rx_count}]
  for {set link 0} {$link < $rx_count} {incr link} {
    set first [expr {$link * $wires_per_link}]
    set last [expr {$first + $wires_per_link - 1}]
    set_port_delays rx_clk_$link $core_period [lrange $rx_data_ports $first $last] {}
  }
}

# Every other data port belongs to the core clock but the TAP ones
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $tck_data_ports $port] < 0 && [lsearch -exact $rx_data_ports $port] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $tck_data_ports $port] < 0} {
    lappend core_outputs $port
  }
}
set_port_delays core_clk $core_period $core_inputs $core_outputs

if {[llength $tck_clock_ports] > 0} {
  set tck_inputs {}
  set tck_outputs {}
  foreach port $tck_data_ports {
    if {[lsearch -exact [all_outputs] $port] < 0} {
      lappend tck_inputs $port
    } else {
      lappend tck_outputs $port
    }
  }
  set_port_delays tck $tck_period $tck_inputs $tck_outputs
}
