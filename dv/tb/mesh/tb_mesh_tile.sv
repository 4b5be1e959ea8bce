// Router tile with fixed types, so hierarchical verilation builds it once

module tb_mesh_tile
  import lny_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  tile_xy_t                                   tile_xy_i,
    input  tile_xy_t                                   mesh_max_i,
    output link_wires_t [MeshPorts-1:0]                link_tx_o,
    output logic        [MeshPorts-1:0]                link_tx_clk_o,
    input  link_wires_t [MeshPorts-1:0]                link_rx_i,
    input  logic        [MeshPorts-1:0]                link_rx_clk_i,
    input  logic        [MeshPorts-1:0][PhaseBits-1:0] link_phase_i,
    input  axi_req_t                                   core_req_i,
    output axi_rsp_t                                   core_rsp_o,
    output axi_req_t                                   mem_req_o,
    input  axi_rsp_t                                   mem_rsp_i,
    input  apb_req_t                                   apb_req_i,
    output apb_rsp_t                                   apb_rsp_o,
    input  logic                                       tck_i,
    input  logic                                       tms_i,
    input  logic                                       tdi_i,
    input  logic                                       trst_ni,
    output logic                                       tdo_o,
    output logic                                       irq_o,
    input  logic                                       sched_tx_valid_i,
    input  sched_tx_t                                  sched_tx_i,
    output logic                                       sched_tx_ready_o,
    output logic                                       sched_rx_valid_o,
    output sched_rx_t                                  sched_rx_o,
    input  logic                                       sched_rx_ready_i,

    // Router boundaries and time base for the tests
    output logic        [TimeBits-1:0]                 probe_time_o,
    output logic                                       probe_time_valid_o,
    output logic                                       probe_epoch_o,
    output logic        [MeshPorts-1:0]                probe_rx_valid_o,
    output flit_t       [MeshPorts-1:0]                probe_rx_flit_o,
    output logic        [MeshPorts-1:0]                probe_tx_valid_o,
    output flit_t       [MeshPorts-1:0]                probe_tx_flit_o,
    output logic                                       probe_inject_valid_o,
    output flit_t                                      probe_inject_flit_o,
    output logic                                       probe_eject_valid_o,
    output flit_t                                      probe_eject_flit_o
);

  lny_router u_router (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_xy_i       (tile_xy_i),
      .mesh_max_i      (mesh_max_i),
      .link_tx_o       (link_tx_o),
      .link_tx_clk_o   (link_tx_clk_o),
      .link_rx_i       (link_rx_i),
      .link_rx_clk_i   (link_rx_clk_i),
      .link_phase_i    (link_phase_i),
      .core_req_i      (core_req_i),
      .core_rsp_o      (core_rsp_o),
      .mem_req_o       (mem_req_o),
      .mem_rsp_i       (mem_rsp_i),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .tck_i           (tck_i),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .trst_ni         (trst_ni),
      .tdo_o           (tdo_o),
      .irq_o           (irq_o),
      .sched_tx_valid_i(sched_tx_valid_i),
      .sched_tx_i      (sched_tx_i),
      .sched_tx_ready_o(sched_tx_ready_o),
      .sched_rx_valid_o(sched_rx_valid_o),
      .sched_rx_o      (sched_rx_o),
      .sched_rx_ready_i(sched_rx_ready_i)
  );

  assign probe_time_o         = u_router.u_time.time_o;
  assign probe_time_valid_o   = u_router.u_time.time_valid_o;
  assign probe_epoch_o        = u_router.u_time.epoch_o;
  assign probe_rx_valid_o     = u_router.rx_valid;
  assign probe_rx_flit_o      = u_router.rx_flit;
  assign probe_tx_valid_o     = u_router.tx_valid;
  assign probe_tx_flit_o      = u_router.tx_flit;
  assign probe_inject_valid_o = u_router.inject_valid;
  assign probe_inject_flit_o  = u_router.inject_flit;
  assign probe_eject_valid_o  = u_router.eject_valid;
  assign probe_eject_flit_o   = u_router.eject_flit;

endmodule
