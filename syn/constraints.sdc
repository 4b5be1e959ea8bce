# Core and TCK clocks, link crossings and port delays for ASAP7 (picoseconds)

set core_period 2604
set tck_period 20000

# Port budgets as shares of the period
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.05

create_clock -name core_clk -period $core_period [get_ports clk_i]

# TCK. The TAP reaches the register bus only through synchronized
# handshakes in lny_cfg_tap, so no path between the two clocks is timed.
set tck_clock_ports [get_ports -quiet tck_i]
set tck_data_ports [get_ports -quiet {tms_i tdi_i trst_ni tdo_o}]
if {[llength $tck_clock_ports] > 0} {
  create_clock -name tck -period $tck_period $tck_clock_ports
  set_clock_groups -asynchronous -group core_clk -group tck
}

# Forwarded clocks of the inbound links. They run at the core frequency
# with unknown phase. The crossing FIFO is written on their falling edge
# and read on the core clock's rising edge, so its paths are timed as data
# only, with the bounds below.
set rx_clock_ports [get_ports -quiet {link_rx_clk_i* rx_clk_i}]
set rx_clocks {}
set index 0
foreach port $rx_clock_ports {
  create_clock -name rx_clk_$index -period $core_period $port
  lappend rx_clocks rx_clk_$index
  incr index
}

# The read point keeps every read at least 71/64 cycle after its write
# (2.9 ns), so an entry read within 1.5 ns of its write clock settles in
# time. The write reset and the running flag pass through two-flop
# synchronizers and take the same bound. Hold across the crossing is
# given by the same distance and not by the clocks, so it is not timed.
foreach clock $rx_clocks {
  set_max_delay -ignore_clock_latency -from [get_clocks $clock] -to [get_clocks core_clk] 1500
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks $clock] 1500
  set_false_path -hold -from [get_clocks $clock] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks $clock]
}

# The write pointer is sampled on whichever core edge the phase code puts
# at least a quarter cycle (651 ps) from the write, so the sample must
# settle within that quarter.
set pointer_samples [get_cells -quiet -hierarchical {*sample_rise_q* *sample_fall_q*}]
if {[llength $rx_clocks] > 0 && [llength $pointer_samples] > 0} {
  set_max_delay -ignore_clock_latency -from [get_clocks $rx_clocks] -to $pointer_samples 600
}

# Forwarded clocks of the outbound links: the core clock itself, leaving
# beside the link wires
set tx_clock_ports [get_ports -quiet {link_tx_clk_o* tx_clk_o}]
set tx_clocks {}
set index 0
foreach port $tx_clock_ports {
  create_generated_clock -name tx_clk_$index -source [get_ports clk_i] -divide_by 1 $port
  lappend tx_clocks tx_clk_$index
  incr index
}

proc set_port_delays {clock period inputs outputs {edge rise}} {
  global input_max_share input_min_share output_max_share output_min_share
  set edge_option [expr {$edge eq "fall" ? "-clock_fall" : ""}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock {*}$edge_option -max [expr {$period * $input_max_share}] $inputs
    set_input_delay -clock $clock {*}$edge_option -min [expr {$period * $input_min_share}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock {*}$edge_option -max [expr {$period * $output_max_share}] $outputs
    set_output_delay -clock $clock {*}$edge_option -min [expr {$period * $output_min_share}] $outputs
  }
}

# Bit index of a port, 0 for a scalar
proc port_bit {port} {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> bit]} {
    return $bit
  }
  return 0
}

# Ports of a link bus by link, from the bit index of each wire
proc ports_of_link {ports links link} {
  set width [expr {[llength $ports] / $links}]
  set selected {}
  foreach port $ports {
    if {[port_bit $port] / $width == $link} {
      lappend selected $port
    }
  }
  return $selected
}

# Inbound link wires arrive with their port's forwarded clock
set rx_data_ports [get_ports -quiet {link_rx_i* rx_wires_i*}]
set rx_count [llength $rx_clocks]
foreach port $rx_clock_ports clock $rx_clocks {
  set link [port_bit $port]
  set_port_delays $clock $core_period [ports_of_link $rx_data_ports $rx_count $link] {}
}

# Outbound link wires are written at the far end on the falling edge of
# their forwarded clock, so they are timed against that edge, half a
# cycle after the launch.
set tx_data_ports [get_ports -quiet {link_tx_o* tx_wires_o*}]
set tx_count [llength $tx_clocks]
foreach port $tx_clock_ports clock $tx_clocks {
  set link [port_bit $port]
  set_port_delays $clock [expr {$core_period / 2}] {} \
    [ports_of_link $tx_data_ports $tx_count $link] fall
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
  if {[lsearch -exact $tck_data_ports $port] < 0 && [lsearch -exact $tx_data_ports $port] < 0
      && [lsearch -exact $tx_clock_ports $port] < 0} {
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
