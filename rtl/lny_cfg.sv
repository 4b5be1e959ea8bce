// Configuration unit: APB4 into the register bus, global block and log
//
// APB is the only register-bus master in this version. An access passes
// from the APB front end to the bus decoder, which hands it to one unit or
// to the global block and returns the answer. The TAP will join as a
// second master ahead of the decoder.

module lny_cfg #(
    parameter type apb_req_t = lny_pkg::apb_req_t,
    parameter type apb_rsp_t = lny_pkg::apb_rsp_t,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t,
    parameter int EventCount = 1,
    parameter lny_pkg::reg_data_t IdCode = {
      4'h1, (lny_pkg::DataBits == 256) ? 16'h0001 : 16'h0002, 11'h000, 1'b1
    }
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  lny_pkg::tile_xy_t                             tile_xy_i,
    input  lny_pkg::tile_xy_t                             mesh_max_i,
    input  apb_req_t                                      apb_req_i,
    output apb_rsp_t                                      apb_rsp_o,
    output reg_req_t            [lny_pkg::RegTargets-1:0] target_req_o,
    input  reg_rsp_t            [lny_pkg::RegTargets-1:0] target_rsp_i,
    input  lny_pkg::log_event_t [         EventCount-1:0] event_i,
    output logic                                          irq_o
);

  reg_req_t bus_req;
  reg_rsp_t bus_rsp;
  reg_req_t global_req;
  reg_rsp_t global_rsp;
  logic     timeout;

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
      .bus_req_o(bus_req),
      .bus_rsp_i(bus_rsp)
  );

  lny_cfg_bus #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_bus (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bus_req_i   (bus_req),
      .bus_rsp_o   (bus_rsp),
      .target_req_o(target_req_o),
      .target_rsp_i(target_rsp_i),
      .global_req_o(global_req),
      .global_rsp_i(global_rsp),
      .timeout_o   (timeout)
  );

  lny_cfg_global #(
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .EventCount(EventCount),
      .IdCode    (IdCode)
  ) u_global (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (global_req),
      .reg_rsp_o (global_rsp),
      .tile_xy_i (tile_xy_i),
      .mesh_max_i(mesh_max_i),
      .event_i   (event_i),
      .timeout_i (timeout),
      .irq_o     (irq_o)
  );

endmodule
