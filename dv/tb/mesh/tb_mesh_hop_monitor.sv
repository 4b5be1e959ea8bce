// Head flits on one outbound link

module tb_mesh_hop_monitor
  import lny_pkg::*;
  import tb_mesh_agent_pkg::*;
(
    input int          tile_i,
    input int          port_i,
    input logic        clk_i,
    input link_wires_t wires_i
);

  // Words launched on the rising edge are stable at the falling edge
  always @(negedge clk_i) tile_watch::watch_hop(tile_i, port_i, wires_i);

endmodule
