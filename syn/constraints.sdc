# Core and TCK clocks, link crossings and port delays for ASAP7 (picoseconds)

set core_period 2604
set tck_period 20000

# Port budgets as shares of the period
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.05

# Link wires, from the forwarded clock's rising edge at a tile's pins. The
# sender brings its wires out within 25 % of the period, the wires may lag
# their clock by 5 % more, and the receiver takes them at 30 %, as it does
# every other input. The far end writes on the falling edge.
set link_sender_max [expr {$core_period * 0.25}]
set link_skew_max [expr {$core_period * 0.05}]
set link_receiver_max [expr {$link_sender_max + $link_skew_max}]

create_clock -name core_clk -period $core_period [get_ports clk_i]

# Port delays of the core clock are taken from a virtual clock that stands
# for the neighbouring tile's flops, whose edge comes a whole clock tree
# after the one at our clk_i pin. Without that latency, hold repair pads
# every input path by the capturing tree's full insertion delay. The
# latency is a source latency because a plain one is dropped once clocks
# are propagated, and core_clk takes the same value as its ideal latency
# so that both sides agree until the tree is built.
set tile_insertion_delay 300
create_clock -name core_clk_io -period $core_period
set_clock_latency -source $tile_insertion_delay [get_clocks core_clk_io]
set_clock_latency $tile_insertion_delay [get_clocks core_clk]

# TCK. The TAP reaches the register bus through the CFGACC handshake in
# lny_cfg_tap: the request and acknowledge toggles pass two-flop
# synchronizers, and the address, data and direction are held on TCK from
# the request edge until the acknowledge. The core reads them at least two
# core cycles after its synchronizer first sees the request, and the TAP
# reads the answer a TCK cycle after the acknowledge is through. We bound
# every path between the clocks to one core period, clock latency ignored,
# which keeps the held fields inside that window and the synchronizer
# inputs short. Hold is not timed, because the fields do not change while
# they are read.
set tck_clock_ports [get_ports -quiet tck_i]
set tck_data_ports [get_ports -quiet {tms_i tdi_i trst_ni tdo_o}]
if {[llength $tck_clock_ports] > 0} {
  create_clock -name tck -period $tck_period $tck_clock_ports
  set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks {core_clk core_clk_io}] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks {core_clk core_clk_io}] -to [get_clocks tck] $core_period
  set_false_path -hold -from [get_clocks tck] -to [get_clocks {core_clk core_clk_io}]
  set_false_path -hold -from [get_clocks {core_clk core_clk_io}] -to [get_clocks tck]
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

# The read point puts every read 72 to 135 sixty-fourths of a cycle after
# its write, by the phase code, and the true distance is up to one code
# step less. Drift shrinks it until the monitor has seen 33 steps, and the
# new read point takes effect a cycle later, so with drift under one step
# a cycle the distance stays above 37/64 cycle (1,505 ps). The entries,
# the write reset and the running flag are bounded at 1,100 ps, clock
# latency ignored, which leaves 405 ps for the forwarded clock's tree
# arriving later than the core clock's. Hold across the crossing is given
# by the same distance and the four entries, not by the clocks, so it is
# not timed.
set crossing_max 1100
foreach clock $rx_clocks {
  set_max_delay -ignore_clock_latency -from [get_clocks $clock] -to [get_clocks core_clk] $crossing_max
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks $clock] $crossing_max
  set_false_path -hold -from [get_clocks $clock] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks $clock]
}

# Core ports that reach the crossing keep the same bound
foreach clock $rx_clocks {
  set_max_delay -ignore_clock_latency -from [get_clocks $clock] -to [get_clocks core_clk_io] $crossing_max
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk_io] -to [get_clocks $clock] $crossing_max
  set_false_path -hold -from [get_clocks $clock] -to [get_clocks core_clk_io]
  set_false_path -hold -from [get_clocks core_clk_io] -to [get_clocks $clock]
}

# The write pointer is sampled on whichever core edge the phase code puts
# at least a quarter cycle (16 steps, 651 ps) from the write. The falling
# edge's sample is taken up to 1.5 cycles before the code that picks it,
# so drift can take 1.5 steps off that, and the sample is bounded at
# 550 ps.
set pointer_samples [get_cells -quiet -hierarchical {*sample_rise_q* *sample_fall_q*}]
if {[llength $rx_clocks] > 0 && [llength $pointer_samples] > 0} {
  set_max_delay -ignore_clock_latency -from [get_clocks $rx_clocks] -to $pointer_samples 550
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
  set ports [ports_of_link $rx_data_ports $rx_count [port_bit $port]]
  if {[llength $ports] > 0} {
    set_input_delay -clock $clock -max $link_receiver_max $ports
    set_input_delay -clock $clock -min [expr {$core_period * $input_min_share}] $ports
  }
}

# Outbound link wires are timed against the falling edge of their
# forwarded clock, on which the far end writes them. The minimum delays of
# both ends leave hold half a cycle of room and constrain nothing.
set tx_data_ports [get_ports -quiet {link_tx_o* tx_wires_o*}]
set tx_count [llength $tx_clocks]
set half_period [expr {$core_period / 2.0}]
foreach port $tx_clock_ports clock $tx_clocks {
  set ports [ports_of_link $tx_data_ports $tx_count [port_bit $port]]
  if {[llength $ports] > 0} {
    set_output_delay -clock $clock -clock_fall -max [expr {$half_period - $link_sender_max}] $ports
    set_output_delay -clock $clock -clock_fall -min [expr {$half_period * $output_min_share}] $ports
  }
}

# Straps and the reset. tile_xy_i and mesh_max_i are wired to constants
# for a tile, so no path from them is timed. The tile's rst_ni only clears
# the two flops of its reset synchronizer, which retime its release, so it
# is not timed either. Inside a unit alone rst_ni is the synchronized
# reset and stays timed.
set strap_ports [get_ports -quiet {tile_xy_i* mesh_max_i*}]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
if {[llength [get_cells -quiet {u_rst_sync*}]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# Inside the link and crossing units rst_ni also clears the write side's
# reset synchronizer on the forwarded clock, which retimes its release
# there, so that path is not timed either
if {[llength $rx_clocks] > 0} {
  set_false_path -from [get_ports rst_ni] -to [get_clocks $rx_clocks]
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
set_port_delays core_clk_io $core_period $core_inputs $core_outputs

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
