// Configuration unit: APB4 and the TAP onto one register bus, global block,
// log and counters
//
// APB and the TAP each master the register bus. The TAP runs on TCK and
// hands every CFGACC access to the core clock through a toggle handshake.
// The bus arbiter serves one access at a time, APB first on a tie, and the
// decoder passes it to a unit, the global block or the counters.

module lny_cfg #(
    parameter type apb_req_t = lny_pkg::apb_req_t,
    parameter type apb_rsp_t = lny_pkg::apb_rsp_t,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t,
    parameter int EventCount = lny_pkg::MeshPorts + 2 * lny_pkg::PortCount + 1,
    parameter logic [3:0] IdVersion = 4'h2,
    parameter logic [15:0] IdPart = (lny_pkg::DataBits == 256) ? 16'h0001 : 16'h0002,
    parameter logic [10:0] IdManufacturer = 11'h000
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  lny_pkg::tile_xy_t                             tile_xy_i,
    input  lny_pkg::tile_xy_t                             mesh_max_i,
    input  logic                [                   31:0] time_i,
    input  apb_req_t                                      apb_req_i,
    output apb_rsp_t                                      apb_rsp_o,
    output reg_req_t            [lny_pkg::RegTargets-1:0] target_req_o,
    input  reg_rsp_t            [lny_pkg::RegTargets-1:0] target_rsp_i,
    input  lny_pkg::log_event_t [         EventCount-1:0] event_i,
    input  logic                [ lny_pkg::PortCount-1:0] flit_valid_i,
    input  lny_pkg::vc_t        [ lny_pkg::PortCount-1:0] flit_vc_i,
    input  logic                                          tck_i,
    input  logic                                          tms_i,
    input  logic                                          tdi_i,
    input  logic                                          trst_ni,
    output logic                                          tdo_o,
    output logic                                          irq_o
);

  localparam lny_pkg::reg_data_t IdCode = {IdVersion, IdPart, IdManufacturer, 1'b1};

  reg_req_t           apb_bus_req;
  reg_rsp_t           apb_bus_rsp;
  reg_req_t           tap_bus_req;
  reg_rsp_t           tap_bus_rsp;
  reg_req_t           global_req;
  reg_rsp_t           global_rsp;
  reg_req_t           count_req;
  reg_rsp_t           count_rsp;
  logic               timeout;

  // TAP handshake
  logic               tap_ready;
  logic               tap_core_ready;
  logic               tap_request;
  logic               tap_write;
  lny_pkg::reg_addr_t tap_addr;
  lny_pkg::reg_data_t tap_wdata;
  logic               tap_parity_ok;
  logic               tap_acknowledge;
  lny_pkg::reg_data_t tap_answer_data;
  logic               tap_answer_fault;
  logic               tap_fault;

  lny_cfg_apb #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .bus_req_o(apb_bus_req),
      .bus_rsp_i(apb_bus_rsp)
  );

  lny_cfg_tap #(
      .IdCode(IdCode)
  ) u_tap (
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (tdo_o),
      .core_rst_ni   (rst_ni),
      .ready_o       (tap_ready),
      .request_o     (tap_request),
      .write_o       (tap_write),
      .addr_o        (tap_addr),
      .wdata_o       (tap_wdata),
      .parity_ok_o   (tap_parity_ok),
      .core_ready_i  (tap_core_ready),
      .acknowledge_i (tap_acknowledge),
      .answer_data_i (tap_answer_data),
      .answer_fault_i(tap_answer_fault),
      .fault_i       (tap_fault)
  );

  lny_cfg_tap_core #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_tap_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (tap_ready),
      .request_i     (tap_request),
      .write_i       (tap_write),
      .addr_i        (tap_addr),
      .wdata_i       (tap_wdata),
      .parity_ok_i   (tap_parity_ok),
      .core_ready_o  (tap_core_ready),
      .acknowledge_o (tap_acknowledge),
      .answer_data_o (tap_answer_data),
      .answer_fault_o(tap_answer_fault),
      .fault_o       (tap_fault),
      .bus_req_o     (tap_bus_req),
      .bus_rsp_i     (tap_bus_rsp)
  );

  lny_cfg_bus #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_bus (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_bus_req),
      .apb_rsp_o   (apb_bus_rsp),
      .tap_req_i   (tap_bus_req),
      .tap_rsp_o   (tap_bus_rsp),
      .target_req_o(target_req_o),
      .target_rsp_i(target_rsp_i),
      .global_req_o(global_req),
      .global_rsp_i(global_rsp),
      .count_req_o (count_req),
      .count_rsp_i (count_rsp),
      .timeout_o   (timeout)
  );

  lny_cfg_global #(
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .EventCount(EventCount),
      .IdCode    (IdCode)
  ) u_global (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_i  (global_req),
      .reg_rsp_o  (global_rsp),
      .tile_xy_i  (tile_xy_i),
      .mesh_max_i (mesh_max_i),
      .time_i     (time_i),
      .event_i    (event_i),
      .timeout_i  (timeout),
      .tap_fault_i(tap_fault),
      .irq_o      (irq_o)
  );

  lny_cfg_count #(
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .EventCount(EventCount)
  ) u_count (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (count_req),
      .reg_rsp_o   (count_rsp),
      .event_i     (event_i),
      .flit_valid_i(flit_valid_i),
      .flit_vc_i   (flit_vc_i)
  );

endmodule
