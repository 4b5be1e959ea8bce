// Switch testbench classes

package tb_switch_pkg;
  import lny_pkg::*;

  // Packet tag in the top data bits of every flit: packet id and flit index
  localparam int TagBits = 24;
  localparam int IdTagBits = 16;
  localparam int RouteBits = $bits(route_t);
  localparam int TableCount = PortCount;

  int     failures = 0;
  longint now = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 40) $error("cycle %0d: %s", now, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  function automatic string port_name(int port);
    case (port)
      0: return "N";
      1: return "E";
      2: return "S";
      3: return "W";
      4: return "L";
      default: return "?";
    endcase
  endfunction

  `include "switch_packet.svh"
  `include "switch_model.svh"
  `include "switch_scoreboard.svh"
  `include "switch_source.svh"
  `include "switch_sink.svh"
  `include "switch_slots.svh"
  `include "switch_regbus.svh"
  `include "switch_env.svh"
endpackage
