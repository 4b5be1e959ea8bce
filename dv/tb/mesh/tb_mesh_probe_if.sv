// Router boundary and time base of one tile, as the tests observe them

interface tb_mesh_probe_if
  import lny_pkg::*;
();

  logic                                 clk;
  logic                                 rst_n;

  // Time base
  logic [TimeBits-1:0]                  time_value;
  logic                                 time_valid;
  logic                                 epoch;

  // Router input and output boundaries of the mesh ports
  logic [MeshPorts-1:0]                 rx_valid;
  flit_t [MeshPorts-1:0]                rx_flit;
  logic [MeshPorts-1:0]                 tx_valid;
  flit_t [MeshPorts-1:0]                tx_flit;

  // Local input and output
  logic                                 inject_valid;
  flit_t                                inject_flit;
  logic                                 eject_valid;
  flit_t                                eject_flit;

  // Scheduled stream ports of the tile core
  logic                                 sched_tx_valid;
  sched_tx_t                            sched_tx;
  logic                                 sched_tx_ready;
  logic                                 sched_rx_valid;
  sched_rx_t                            sched_rx;
  logic                                 sched_rx_ready;

endinterface
