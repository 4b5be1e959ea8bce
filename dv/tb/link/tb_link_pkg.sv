// Link testbench classes

package tb_link_pkg;

  import lny_pkg::*;

  localparam int ClockPeriodPs   = 2604;
  localparam int ReservedDefault = CFG.reserved_flits;

  `include "tb_link_clock.svh"
  `include "tb_link_wire.svh"
  `include "tb_link_scoreboard.svh"
  `include "tb_link_reference.svh"
  `include "tb_link_source.svh"
  `include "tb_link_sink.svh"

endpackage
