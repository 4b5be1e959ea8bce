// Router tile with fixed types, so hierarchical verilation builds it once.
// It also brings out the register-bus requests to the time block, the time,
// its valid flag and the epoch.

module tb_tap_tile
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
    output reg_req_t                                   time_req_o,
    output logic        [ TimeBits-1:0]                time_o,
    output logic                                       time_valid_o,
    output logic                                       epoch_o
);

  lny_router u_router (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_xy_i    (tile_xy_i),
      .mesh_max_i   (mesh_max_i),
      .link_tx_o    (link_tx_o),
      .link_tx_clk_o(link_tx_clk_o),
      .link_rx_i    (link_rx_i),
      .link_rx_clk_i(link_rx_clk_i),
      .link_phase_i (link_phase_i),
      .core_req_i   (core_req_i),
      .core_rsp_o   (core_rsp_o),
      .mem_req_o    (mem_req_o),
      .mem_rsp_i    (mem_rsp_i),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .tck_i        (tck_i),
      .tms_i        (tms_i),
      .tdi_i        (tdi_i),
      .trst_ni      (trst_ni),
      .tdo_o        (tdo_o),
      .irq_o        (irq_o)
  );

  assign time_req_o   = u_router.target_req[RegTargetTime];
  assign time_o       = u_router.time_value;
  assign time_valid_o = u_router.time_valid;
  assign epoch_o      = u_router.epoch;

endmodule
