// Linyi-NoC tile top
//
// One router per compute tile: four mesh links with their clock crossings,
// the five-port switch, the network interface between the tile's AXI4 ports
// and the mesh, the time base, and the configuration unit on APB and the
// TAP. The slot logic sits in the switch.

module lny_router
  import lny_pkg::*;
#(
    parameter type axi_req_t = lny_pkg::axi_req_t,
    parameter type axi_rsp_t = lny_pkg::axi_rsp_t,
    parameter type apb_req_t = lny_pkg::apb_req_t,
    parameter type apb_rsp_t = lny_pkg::apb_rsp_t,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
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
    input  logic                                       sched_rx_ready_i
);

  localparam int EventCount = MeshPorts + 2 * PortCount + 1;

  logic                           rst_core_n;

  // Router to link
  logic          [ MeshPorts-1:0] tx_valid;
  flit_t         [ MeshPorts-1:0] tx_flit;
  logic          [ MeshPorts-1:0] tx_ready;
  logic          [ MeshPorts-1:0] tx_sent;
  vc_t           [ MeshPorts-1:0] tx_sent_vc;
  credit_t       [ MeshPorts-1:0] credit_upstream;
  credit_t       [ MeshPorts-1:0] credit_downstream;
  logic          [ MeshPorts-1:0] rx_valid;
  flit_t         [ MeshPorts-1:0] rx_flit;
  vc_occupancy_t [ MeshPorts-1:0] occupancy;
  logic          [ MeshPorts-1:0] reload;
  vc_occupancy_t [ MeshPorts-1:0] reload_occupancy;
  logic          [ MeshPorts-1:0] link_up;
  logic          [ MeshPorts-1:0] link_masked;
  logic          [ MeshPorts-1:0] port_present;
  logic          [ MeshPorts-1:0] rx_early_valid;
  flit_t         [ MeshPorts-1:0] rx_early_flit;

  // Scheduled flit counts
  logic                           sched_injected;
  logic                           sched_late;
  logic                           sched_delivered;

  // Switch to NI
  logic                           inject_valid;
  flit_t                          inject_flit;
  credit_t                        inject_credit;
  vc_occupancy_t                  inject_reserve;
  logic                           eject_valid;
  flit_t                          eject_flit;
  credit_t                        eject_credit;
  logic                           guard_error_valid;
  head_t                          guard_error_head;
  logic                           guard_error_ready;

  // Time base
  logic          [ MeshPorts-1:0]                  sync_tx_valid;
  sync_msg_t     [ MeshPorts-1:0]                  sync_tx_msg;
  logic          [ MeshPorts-1:0]                  sync_tx_ready;
  logic          [ MeshPorts-1:0]                  sync_rx_valid;
  sync_msg_t     [ MeshPorts-1:0]                  sync_rx_msg;
  logic          [ MeshPorts-1:0][            1:0] pad_adjust;
  clock_offset_t [ MeshPorts-1:0]                  clock_offset;
  pad_step_t     [ MeshPorts-1:0]                  pad_step;
  logic          [ MeshPorts-1:0][            4:0] link_latency;
  logic          [ MeshPorts-1:0]                  link_trained;
  logic          [  TimeBits-1:0]                  time_value;
  logic                                            time_valid;
  logic                                            time_load;
  logic                                            epoch;
  logic                                            commit;
  logic          [           1:0]                  bank_live;
  logic          [           1:0]                  bank_released;
  logic                                            old_bank_released;
  head_base_t    [ PortCount-1:0]                  arrive_base;
  head_base_t    [ PortCount-1:0]                  leave_base;
  logic          [ PortCount-1:0]                  head_arrive;
  logic          [ PortCount-1:0]                  head_arrive_epoch;
  logic          [ PortCount-1:0]                  head_leave;
  logic          [ PortCount-1:0]                  head_leave_epoch;
  logic          [ PortCount-1:0]                  head_drop;
  logic          [ PortCount-1:0]                  head_drop_epoch;

  // Register bus and events
  reg_req_t      [RegTargets-1:0] target_req;
  reg_rsp_t      [RegTargets-1:0] target_rsp;
  log_event_t    [EventCount-1:0] unit_event;
  log_event_t    [ PortCount-1:0] switch_event;
  log_event_t    [ PortCount-1:0] sched_event;
  logic          [ PortCount-1:0] flit_valid;
  vc_t           [ PortCount-1:0] flit_vc;

  lny_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  // Ports that lead off the mesh
  assign port_present[int'(PORT_N)] = tile_xy_i.y != '0;
  assign port_present[int'(PORT_E)] = tile_xy_i.x != mesh_max_i.x;
  assign port_present[int'(PORT_S)] = tile_xy_i.y != mesh_max_i.y;
  assign port_present[int'(PORT_W)] = tile_xy_i.x != '0;

  // Mesh links
  for (genvar port = 0; port < MeshPorts; port++) begin : g_link
    lny_link #(
        .PORT     (port_e'(port)),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t)
    ) u_link (
        .clk_i             (clk_i),
        .rst_ni            (rst_core_n),
        .present_i         (port_present[port]),
        .tx_wires_o        (link_tx_o[port]),
        .tx_clk_o          (link_tx_clk_o[port]),
        .rx_wires_i        (link_rx_i[port]),
        .rx_clk_i          (link_rx_clk_i[port]),
        .phase_i           (link_phase_i[port]),
        .tx_valid_i        (tx_valid[port]),
        .tx_flit_i         (tx_flit[port]),
        .tx_ready_o        (tx_ready[port]),
        .tx_sent_o         (tx_sent[port]),
        .tx_sent_vc_o      (tx_sent_vc[port]),
        .credit_i          (credit_upstream[port]),
        .credit_o          (credit_downstream[port]),
        .rx_valid_o        (rx_valid[port]),
        .rx_flit_o         (rx_flit[port]),
        .rx_early_valid_o  (rx_early_valid[port]),
        .rx_early_flit_o   (rx_early_flit[port]),
        .occupancy_i       (occupancy[port]),
        .reload_o          (reload[port]),
        .reload_occupancy_o(reload_occupancy[port]),
        .link_up_o         (link_up[port]),
        .masked_o          (link_masked[port]),
        .sync_tx_valid_i   (sync_tx_valid[port]),
        .sync_tx_msg_i     (sync_tx_msg[port]),
        .sync_tx_ready_o   (sync_tx_ready[port]),
        .sync_rx_valid_o   (sync_rx_valid[port]),
        .sync_rx_msg_o     (sync_rx_msg[port]),
        .pad_adjust_i      (pad_adjust[port]),
        .clock_offset_o    (clock_offset[port]),
        .round_trip_o      (),
        .pad_step_o        (pad_step[port]),
        .latency_o         (link_latency[port]),
        .trained_o         (link_trained[port]),
        .reg_req_i         (target_req[port]),
        .reg_rsp_o         (target_rsp[port]),
        .event_o           (unit_event[port])
    );
  end

  // Switch
  lny_switch #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_switch (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .tile_xy_i          (tile_xy_i),
      .mesh_max_i         (mesh_max_i),
      .in_valid_i         (rx_valid),
      .in_flit_i          (rx_flit),
      .out_valid_o        (tx_valid),
      .out_flit_o         (tx_flit),
      .out_ready_i        (tx_ready),
      .credit_out_o       (credit_upstream),
      .credit_in_i        (credit_downstream),
      .occupancy_o        (occupancy),
      .reload_i           (reload),
      .reload_occupancy_i (reload_occupancy),
      .link_up_i          (link_up),
      .link_masked_i      (link_masked),
      .in_early_valid_i   (rx_early_valid),
      .in_early_flit_i    (rx_early_flit),
      .inject_valid_i     (inject_valid),
      .inject_flit_i      (inject_flit),
      .inject_credit_o    (inject_credit),
      .eject_valid_o      (eject_valid),
      .eject_flit_o       (eject_flit),
      .eject_credit_i     (eject_credit),
      .guard_error_valid_o(guard_error_valid),
      .guard_error_head_o (guard_error_head),
      .guard_error_ready_i(guard_error_ready),
      .bank_live_i        (bank_live),
      .bank_released_i    (bank_released),
      .time_i             (time_value),
      .time_valid_i       (time_valid),
      .time_load_i        (time_load),
      .epoch_i            (epoch),
      .reg_req_i          (target_req[RegTargetSwitch]),
      .reg_rsp_o          (target_rsp[RegTargetSwitch]),
      .event_o            (switch_event),
      .reservation_o      (inject_reserve),
      .slot_reg_req_i     (target_req[RegTargetSlot]),
      .slot_reg_rsp_o     (target_rsp[RegTargetSlot]),
      .sched_injected_i   (sched_injected),
      .sched_late_i       (sched_late),
      .sched_delivered_i  (sched_delivered),
      .sched_event_o      (sched_event)
  );

  assign unit_event[MeshPorts+:PortCount] = switch_event;
  assign unit_event[MeshPorts+PortCount+1+:PortCount] = sched_event;

  // Network interface
  lny_ni #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_ni (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .tile_xy_i          (tile_xy_i),
      .mesh_max_i         (mesh_max_i),
      .core_req_i         (core_req_i),
      .core_rsp_o         (core_rsp_o),
      .mem_req_o          (mem_req_o),
      .mem_rsp_i          (mem_rsp_i),
      .inject_valid_o     (inject_valid),
      .inject_flit_o      (inject_flit),
      .inject_credit_i    (inject_credit),
      .inject_reserve_i   (inject_reserve),
      .eject_valid_i      (eject_valid),
      .eject_flit_i       (eject_flit),
      .eject_credit_o     (eject_credit),
      .guard_error_valid_i(guard_error_valid),
      .guard_error_head_i (guard_error_head),
      .guard_error_ready_o(guard_error_ready),
      .epoch_i            (epoch),
      .old_bank_released_i(old_bank_released),
      .time_i             (time_value),
      .time_valid_i       (time_valid),
      .time_load_i        (time_load),
      .sched_tx_valid_i   (sched_tx_valid_i),
      .sched_tx_i         (sched_tx_i),
      .sched_tx_ready_o   (sched_tx_ready_o),
      .sched_rx_valid_o   (sched_rx_valid_o),
      .sched_rx_o         (sched_rx_o),
      .sched_rx_ready_i   (sched_rx_ready_i),
      .sched_injected_o   (sched_injected),
      .sched_late_o       (sched_late),
      .sched_delivered_o  (sched_delivered),
      .reg_req_i          (target_req[RegTargetNi]),
      .reg_rsp_o          (target_rsp[RegTargetNi]),
      .event_o            (unit_event[MeshPorts+PortCount])
  );

  // Head flits at the router boundaries, for the time unit's drain count.
  // A poisoned tail also has head set, but it is dropped with its packet
  // without an event, so it is left out here by its empty header. The NI
  // never injects one, and its own requests to this tile may carry an
  // empty header until the own-table lookup, so injection counts every head.
  function automatic logic counted_head(logic head, logic tail, head_base_t base);
    return head && !(tail && base == '0);
  endfunction

  for (genvar port = 0; port < MeshPorts; port++) begin : g_heads
    assign arrive_base[port] = unpack_head(rx_flit[port].data).base;
    assign leave_base[port]  = unpack_head(tx_flit[port].data).base;
    assign head_arrive[port] = rx_valid[port] &&
        counted_head(rx_flit[port].head, rx_flit[port].tail, arrive_base[port]);
    assign head_leave[port] = tx_valid[port] &&
        counted_head(tx_flit[port].head, tx_flit[port].tail, leave_base[port]);
  end

  assign arrive_base[PORT_L] = unpack_head(inject_flit.data).base;
  assign leave_base[PORT_L]  = unpack_head(eject_flit.data).base;
  assign head_arrive[PORT_L] = inject_valid && inject_flit.head;
  assign head_leave[PORT_L] = eject_valid &&
      counted_head(eject_flit.head, eject_flit.tail, leave_base[PORT_L]);

  for (genvar port = 0; port < PortCount; port++) begin : g_epochs
    assign head_arrive_epoch[port] = arrive_base[port].epoch;
    assign head_leave_epoch[port]  = leave_base[port].epoch;
  end

  for (genvar port = 0; port < PortCount; port++) begin : g_drops
    assign head_drop[port] = switch_event[port].valid &&
        (switch_event[port].reason inside {EVENT_RELEASED_BANK, EVENT_TURN_DENIED,
                                           EVENT_DEAD_OUTPUT, EVENT_EMPTY_SET});
    assign head_drop_epoch[port] = switch_event[port].head.epoch;
  end

  // Time base
  lny_time #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_time (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .time_o             (time_value),
      .time_valid_o       (time_valid),
      .time_load_o        (time_load),
      .epoch_o            (epoch),
      .commit_o           (commit),
      .bank_live_o        (bank_live),
      .bank_released_o    (bank_released),
      .old_bank_released_o(old_bank_released),
      .link_up_i          (link_up),
      .link_trained_i     (link_trained),
      .clock_offset_i     (clock_offset),
      .pad_step_i         (pad_step),
      .latency_i          (link_latency),
      .sync_tx_valid_o    (sync_tx_valid),
      .sync_tx_msg_o      (sync_tx_msg),
      .sync_tx_ready_i    (sync_tx_ready),
      .sync_rx_valid_i    (sync_rx_valid),
      .sync_rx_msg_i      (sync_rx_msg),
      .pad_adjust_o       (pad_adjust),
      .arrive_valid_i     (head_arrive),
      .arrive_epoch_i     (head_arrive_epoch),
      .leave_valid_i      (head_leave),
      .leave_epoch_i      (head_leave_epoch),
      .drop_valid_i       (head_drop),
      .drop_epoch_i       (head_drop_epoch),
      .ni_reg_req_i       (target_req[RegTargetNi]),
      .ni_reg_rsp_i       (target_rsp[RegTargetNi]),
      .reg_req_i          (target_req[RegTargetTime]),
      .reg_rsp_o          (target_rsp[RegTargetTime])
  );

  // Both banks' slot counters always run, so the commit pulse has no user
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-net"
  /* verilator lint_off UNUSEDSIGNAL */
  wire commit_unused = commit;
  /* verilator lint_on UNUSEDSIGNAL */
`pragma diagnostic pop

  // Flits sent on each link and ejected at the local port, for the counters
  for (genvar port = 0; port < MeshPorts; port++) begin : g_flit_count
    assign flit_valid[port] = tx_sent[port];
    assign flit_vc[port]    = tx_sent_vc[port];
  end
  assign flit_valid[PORT_L] = eject_valid;
  assign flit_vc[PORT_L]    = eject_flit.vc;

  // Configuration
  lny_cfg #(
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .EventCount(EventCount)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .tile_xy_i   (tile_xy_i),
      .mesh_max_i  (mesh_max_i),
      .time_i      (time_value[31:0]),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .target_req_o(target_req),
      .target_rsp_i(target_rsp),
      .event_i     (unit_event),
      .flit_valid_i(flit_valid),
      .flit_vc_i   (flit_vc),
      .tck_i       (tck_i),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .trst_ni     (trst_ni),
      .tdo_o       (tdo_o),
      .irq_o       (irq_o)
  );

endmodule
