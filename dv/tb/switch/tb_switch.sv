// Switch testbench top

module tb_switch;
  import lny_pkg::*;
  import tb_switch_pkg::*;

  localparam tile_xy_t DefaultTile = '{y: CoordBits'(2), x: CoordBits'(3)};
  localparam tile_xy_t DefaultMax = '{y: CoordBits'(5), x: CoordBits'(6)};

  localparam reg_addr_t RegReserve = RegRouterBase;
  localparam reg_addr_t RegTurnReq = RegRouterBase + 14'h8;
  localparam reg_addr_t RegTurnRsp = RegRouterBase + 14'h9;
  localparam reg_addr_t RegDeadMask = RegRouterBase + 14'hA;
  localparam reg_addr_t RegAgeLimit = RegRouterBase + 14'hB;
  localparam reg_addr_t RegPortStatus = RegRouterBase + 14'hC;
  localparam reg_addr_t RegSharedSize = RegRouterBase + 14'hD;
  localparam reg_addr_t RegTurnReqBank1 = RegRouterBase + 14'hE;
  localparam reg_addr_t RegTurnRspBank1 = RegRouterBase + 14'hF;
  localparam reg_addr_t RegEscapeWait = RegRouterBase + 14'h10;

  function automatic reg_addr_t turn_register(int bank, msg_class_e cls);
    if (bank == 0) return cls == CLASS_REQ ? RegTurnReq : RegTurnRsp;
    return cls == CLASS_REQ ? RegTurnReqBank1 : RegTurnRspBank1;
  endfunction

  logic      clk;
  longint    cycle_limit;
  int        seed;
  string     test_name;
  switch_env env;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_switch_if bus (.clk_i(clk));

  lny_switch u_switch (
      .clk_i              (clk),
      .rst_ni             (bus.rst_n),
      .tile_xy_i          (bus.tile_xy),
      .mesh_max_i         (bus.mesh_max),
      .in_valid_i         (bus.in_valid),
      .in_flit_i          (bus.in_flit),
      .out_valid_o        (bus.out_valid),
      .out_flit_o         (bus.out_flit),
      .out_ready_i        (bus.out_ready),
      .credit_out_o       (bus.credit_out),
      .credit_in_i        (bus.credit_in),
      .occupancy_o        (bus.occupancy),
      .reload_i           (bus.reload),
      .reload_occupancy_i (bus.reload_occupancy),
      .link_up_i          (bus.link_up),
      .link_masked_i      (bus.link_masked),
      .in_early_valid_i   (bus.early_valid),
      .in_early_flit_i    (bus.early_flit),
      .inject_valid_i     (bus.inject_valid),
      .inject_flit_i      (bus.inject_flit),
      .inject_credit_o    (bus.inject_credit),
      .eject_valid_o      (bus.eject_valid),
      .eject_flit_o       (bus.eject_flit),
      .eject_credit_i     (bus.eject_credit),
      .guard_error_valid_o(bus.guard_error_valid),
      .guard_error_head_o (bus.guard_error_head),
      .guard_error_ready_i(bus.guard_error_ready),
      .bank_live_i        (bus.bank_live),
      .bank_released_i    (bus.bank_released),
      .time_i             (bus.time_value),
      .time_valid_i       (bus.time_valid),
      .time_load_i        (bus.time_load),
      .epoch_i            (bus.epoch),
      .reg_req_i          (bus.reg_req),
      .reg_rsp_o          (bus.reg_rsp),
      .event_o            (bus.events),
      .slot_reg_req_i     (bus.slot_reg_req),
      .slot_reg_rsp_o     (bus.slot_reg_rsp),
      .sched_injected_i   (1'b0),
      .sched_late_i       (1'b0),
      .sched_delivered_i  (1'b0),
      .sched_event_o      (bus.sched_events)
  );

  // Second slot model, judging every scheduled flit after the inputs of its cycle are driven
  `include "switch_slot_check.svh"
  switch_slot_check slot_check = new(bus);
  final slot_check.report();

  // Inputs change and outputs are sampled at the falling edge
  always @(negedge clk) begin
    if (env != null) env.step();
    if (env != null) slot_check.step();
    if (env != null && env.cycle > cycle_limit) begin
      fail($sformatf("watchdog: %0d cycles in test %s", env.cycle, test_name));
      $finish;
    end
  end

  `include "switch_tests.svh"

  // Port handshakes
  int input_flits[MeshPorts];
  always @(posedge clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      foreach (input_flits[port]) input_flits[port] <= 0;
    end else begin
      foreach (input_flits[port]) begin
        input_flits[port] <= input_flits[port] + int'(bus.in_valid[port]) -
            int'(bus.credit_out[port].valid);
      end
    end
  end

  for (genvar port = 0; port < MeshPorts; port++) begin : g_port_checks
    a_no_grant_without_ready :
    assert property (@(posedge clk) disable iff (!bus.rst_n)
        bus.out_valid[port] |-> $past(bus.out_ready[port], 2))
    else $error("output %0d: flit two cycles after out_ready_i was low", port);

    a_credit_vc :
    assert property (@(posedge clk) disable iff (!bus.rst_n)
        bus.credit_out[port].valid |-> bus.credit_out[port].vc < VcCount);

    a_credit_within_buffer :
    assert property (@(posedge clk) disable iff (!bus.rst_n)
        input_flits[port] >= 0 && input_flits[port] <= BufferFlits);

    a_known_outputs :
    assert property (@(posedge clk) disable iff (!bus.rst_n)
        !$isunknown(bus.out_valid[port]) && !$isunknown(bus.credit_out[port].valid) &&
        !$isunknown(bus.events[port].valid));

    a_known_flit :
    assert property (@(posedge clk) disable iff (!bus.rst_n)
        bus.out_valid[port] |-> !$isunknown(bus.out_flit[port]));
  end

  a_eject_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      !$isunknown(bus.eject_valid) && !$isunknown(bus.inject_credit.valid) &&
      !$isunknown(bus.guard_error_valid) && !$isunknown(bus.reg_rsp.ready) &&
      !$isunknown(bus.events[PORT_L].valid));

  a_inject_credit_vc :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.inject_credit.valid |-> bus.inject_credit.vc < VcCount);

  a_error_head_held :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.guard_error_valid && !bus.guard_error_ready |=>
      bus.guard_error_valid && $stable(bus.guard_error_head));

  a_register_ready_single :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      bus.reg_rsp.ready |=> !bus.reg_rsp.ready);
endmodule
