// Testbench classes for the network interface

package ni_tb_pkg;
  import lny_pkg::*;

  typedef class ni_axi_sram;

  `include "ni_txn.svh"
  `include "ni_ref_model.svh"
  `include "ni_scoreboard.svh"
  `include "ni_axi_manager.svh"
  `include "ni_axi_sram.svh"
  `include "ni_net_model.svh"
  `include "ni_traffic.svh"
endpackage
