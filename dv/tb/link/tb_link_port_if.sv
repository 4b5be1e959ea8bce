// Router side of one link endpoint, as the testbench plays it

interface tb_link_port_if
  import lny_pkg::*;
(
    input logic clk
);

  logic          rst_n;

  // Router output boundary
  logic          tx_valid;
  flit_t         tx_flit;
  logic          tx_ready;
  credit_t       credit_out;
  logic          reload;
  vc_occupancy_t reload_occupancy;

  // Router input boundary
  logic          rx_valid;
  flit_t         rx_flit;
  credit_t       credit_in;
  vc_occupancy_t occupancy;

  // Status
  logic          link_up;
  logic          masked;
  log_event_t    link_event;

endinterface
