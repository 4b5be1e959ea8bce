// Five-port switch: input buffers, lookahead routing, guard, allocators,
// crossbar and the scheduled bypass
//
// Mesh ports 0 to 3 connect to the links and port 4 to the NI. Injected
// flits take one extra cycle here, in which heads get the route for this
// router from the own table. Dropped request heads from the five inputs are
// served round robin into one holding register for the NI. Scheduled flits
// that lny_tdm lets through skip lny_in and reach the output register one
// cycle after they arrive, and their credits are merged with lny_in's.

module lny_switch
  import lny_pkg::*;
#(
    parameter type flit_t    = lny_pkg::flit_t,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input tile_xy_t tile_xy_i,
    input tile_xy_t mesh_max_i,

    // Mesh ports
    input  logic          [MeshPorts-1:0] in_valid_i,
    input  flit_t         [MeshPorts-1:0] in_flit_i,
    output logic          [MeshPorts-1:0] out_valid_o,
    output flit_t         [MeshPorts-1:0] out_flit_o,
    input  logic          [MeshPorts-1:0] out_ready_i,
    output credit_t       [MeshPorts-1:0] credit_out_o,
    input  credit_t       [MeshPorts-1:0] credit_in_i,
    output vc_occupancy_t [MeshPorts-1:0] occupancy_o,
    input  logic          [MeshPorts-1:0] reload_i,
    input  vc_occupancy_t [MeshPorts-1:0] reload_occupancy_i,
    input  logic          [MeshPorts-1:0] link_up_i,
    input  logic          [MeshPorts-1:0] link_masked_i,
    input  logic          [MeshPorts-1:0] in_early_valid_i,
    input  flit_t         [MeshPorts-1:0] in_early_flit_i,

    // Local port
    input  logic    inject_valid_i,
    input  flit_t   inject_flit_i,
    output credit_t inject_credit_o,
    output logic    eject_valid_o,
    output flit_t   eject_flit_o,
    input  credit_t eject_credit_i,

    // Dropped requests
    output logic  guard_error_valid_o,
    output head_t guard_error_head_o,
    input  logic  guard_error_ready_i,

    input logic [1:0] bank_live_i,
    input logic [1:0] bank_released_i,

    // Time base
    input logic [TimeBits-1:0] time_i,
    input logic                time_valid_i,
    input logic                time_load_i,
    input logic                epoch_i,

    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    output log_event_t [PortCount-1:0] event_o,
    output vc_occupancy_t              reservation_o,

    // Slot unit
    input  reg_req_t                   slot_reg_req_i,
    output reg_rsp_t                   slot_reg_rsp_o,
    input  logic                       sched_injected_i,
    input  logic                       sched_late_i,
    input  logic                       sched_delivered_i,
    output log_event_t [PortCount-1:0] sched_event_o
);

  localparam int LevelBits = 4;
  localparam int ClassCount = 2;
  localparam int TurnBits = MeshPorts * MeshPorts;
  localparam int TableBits = 3;
  localparam int RouteBits = $bits(route_t);

  // Configuration
  occupancy_t    [   VcCount-1:0]                               reservation;
  occupancy_t                                                   shared_size;
  logic          [           1:0][ TurnBits-1:0]                turn_mask_request;
  logic          [           1:0][ TurnBits-1:0]                turn_mask_response;
  logic          [ MeshPorts-1:0]                               dead_software;
  logic          [ MeshPorts-1:0]                               absent;
  logic          [ MeshPorts-1:0]                               dead;
  logic          [           7:0]                               age_limit;
  logic          [           7:0]                               escape_wait;

  logic                                                         table_bank;
  logic          [ TableBits-1:0]                               table_select;
  logic          [  RectBits-1:0]                               table_entry;
  logic                                                         table_word;
  reg_data_t                                                    table_rdata;
  logic                                                         table_write;
  logic                                                         table_write_bank;
  logic          [ TableBits-1:0]                               table_write_select;
  logic          [  RectBits-1:0]                               table_write_entry;
  logic                                                         table_write_word;
  reg_data_t                                                    table_wdata;

  // Injection stage
  logic                                                         inject_valid_q;
  flit_t                                                        inject_flit_q;
  logic          [   VcCount-1:0]                               inject_open_q;
  logic                                                         inject_open;
  logic                                                         inject_first;
  logic                                                         inject_last;
  // Only the destination and epoch of an injected head are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                                                        inject_head;
  /* verilator lint_on UNUSEDSIGNAL */
  route_t                                                       inject_route;
  flit_t                                                        inject_routed;

  // Inputs
  logic          [ PortCount-1:0]                               port_valid;
  flit_t         [ PortCount-1:0]                               port_flit;
  credit_t       [ PortCount-1:0]                               port_credit;
  // The NI keeps its own account of the local input, so of this occupancy
  // only the scheduled VC's count is read, by the bypass
  /* verilator lint_off UNUSEDSIGNAL */
  vc_occupancy_t [ PortCount-1:0]                               port_occupancy;
  /* verilator lint_on UNUSEDSIGNAL */
  tile_xy_t      [ PortCount-1:0]                               lookup_dst;
  logic          [ PortCount-1:0]                               lookup_epoch;
  port_e         [ PortCount-1:0]                               resolve_port;
  route_t        [ PortCount-1:0]                               next_route;

  // Allocation
  logic          [ PortCount-1:0][  VcCount-1:0]                req_valid;
  logic          [ PortCount-1:0][  VcCount-1:0]                req_spec;
  port_set_t     [ PortCount-1:0][  VcCount-1:0]                req_port;
  vc_t           [ PortCount-1:0][  VcCount-1:0]                req_out_vc;
  logic          [ PortCount-1:0][  VcCount-1:0]                req_last;
  logic          [ PortCount-1:0][  VcCount-1:0]                req_drop;
  logic          [ PortCount-1:0][  VcCount-1:0]                req_aged;
  logic          [ PortCount-1:0]                               pick_valid;
  logic          [ PortCount-1:0][  VcCount-1:0]                pick;
  logic          [ PortCount-1:0]                               grant;
  logic          [ PortCount-1:0][  VcCount-1:0]                ready_next;
  logic          [ PortCount-1:0][  VcCount-1:0]                credit_next;
  logic          [ PortCount-1:0]                               request_open;
  logic          [ClassCount-1:0][PortCount-1:0]                adaptive_free;
  logic          [ClassCount-1:0][PortCount-1:0]                escape_free;
  logic          [ClassCount-1:0][PortCount-1:0][LevelBits-1:0] level;
  logic          [ PortCount-1:0]                               out_ready;
  credit_t       [ PortCount-1:0]                               credit_in;

  // Traverse
  logic          [ PortCount-1:0]                               trav_valid;
  port_e         [ PortCount-1:0]                               trav_port;
  flit_t         [ PortCount-1:0]                               trav_flit;
  logic          [ PortCount-1:0]                               xbar_valid;
  flit_t         [ PortCount-1:0]                               xbar_flit;

  // Dropped requests
  logic          [ PortCount-1:0]                               error_valid;
  head_t         [ PortCount-1:0]                               error_head;
  logic          [ PortCount-1:0]                               error_take;
  logic                                                         error_any;
  logic                                                         error_valid_q;
  head_t                                                        error_head_q;

  // Scheduled bypass
  occupancy_t    [   VcCount-1:0]                               alloc_reservation;
  credit_t       [ PortCount-1:0]                               alloc_credit;
  logic          [ PortCount-1:0]                               early_valid;
  flit_t         [ PortCount-1:0]                               early_flit;
  logic          [ PortCount-1:0]                               sched_in_mask;
  logic          [ PortCount-1:0]                               sched_out_mask;
  logic          [ PortCount-1:0]                               bypass_in;
  logic          [ PortCount-1:0]                               bypass_out;
  port_e         [ PortCount-1:0]                               bypass_from;
  logic          [ PortCount-1:0]                               credit_hold;
  logic          [ PortCount-1:0]                               sched_waiting;
  logic          [ PortCount-1:0]                               sched_arrive;
  logic          [ PortCount-1:0]                               sched_next_empty;
  logic          [ PortCount-1:0]                               sched_next_single;
  logic          [ PortCount-1:0]                               sched_grant;
  logic          [ PortCount-1:0]                               bypass_valid_q;
  flit_t         [ PortCount-1:0]                               bypass_flit_q;
  flit_t         [ PortCount-1:0]                               bypass_pick;
  flit_t         [ PortCount-1:0]                               bypass_flit;
  tile_xy_t      [ MeshPorts-1:0]                               bypass_dst;
  logic          [ MeshPorts-1:0]                               bypass_epoch;
  route_t        [ MeshPorts-1:0]                               bypass_route;
  logic          [ PortCount-1:0]                               pending_sent;
  occupancy_t    [ PortCount-1:0]                               pending_q;
  occupancy_t    [ PortCount-1:0]                               pending_next;
  credit_t       [ PortCount-1:0]                               merged_credit;

  // Dead neighbours: software, link down, a link mask not yet cleared, or
  // off the mesh. A mask bit fences the port after a link-down, so that
  // packets from before the neighbour's reset are dropped here until
  // software clears it.
  // W, S, E, N
  assign absent = {
    tile_xy_i.x == '0, tile_xy_i.y == mesh_max_i.y, tile_xy_i.x == mesh_max_i.x, tile_xy_i.y == '0
  };
  assign dead = dead_software | ~link_up_i | link_masked_i | absent;

  lny_switch_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (reg_req_i),
      .reg_rsp_o           (reg_rsp_o),
      .bank_live_i         (bank_live_i),
      .dead_status_i       (dead),
      .reservation_o       (reservation),
      .shared_size_o       (shared_size),
      .turn_mask_request_o (turn_mask_request),
      .turn_mask_response_o(turn_mask_response),
      .dead_mask_o         (dead_software),
      .age_limit_o         (age_limit),
      .escape_wait_o       (escape_wait),
      .table_bank_o        (table_bank),
      .table_select_o      (table_select),
      .table_entry_o       (table_entry),
      .table_word_o        (table_word),
      .table_rdata_i       (table_rdata),
      .table_write_o       (table_write),
      .table_write_bank_o  (table_write_bank),
      .table_write_select_o(table_write_select),
      .table_write_entry_o (table_write_entry),
      .table_write_word_o  (table_write_word),
      .table_wdata_o       (table_wdata)
  );

  // Injection: heads take this router's route from the own table
  assign inject_head = unpack_head(inject_flit_i.data);
  assign inject_open = (inject_flit_i.vc < vc_t'(VcCount)) ? inject_open_q[inject_flit_i.vc] : 1'b0;
  assign inject_first = vc_is_sched(inject_flit_i.vc) || (inject_flit_i.head && !inject_open);
  assign inject_last = vc_is_sched(
      inject_flit_i.vc
  ) || inject_flit_i.tail || (inject_flit_i.head && inject_open);

  always_comb begin
    inject_routed = inject_flit_i;
    if (inject_first) inject_routed.data[RouteBits-1:0] = inject_route;
  end

  // The flit register is reset too, because the local input decodes its
  // fields before looking at the valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_valid_q <= 1'b0;
      inject_open_q  <= '0;
      inject_flit_q  <= '0;
    end else begin
      inject_valid_q <= inject_valid_i;
      if (inject_valid_i && !vc_is_sched(inject_flit_i.vc)) begin
        inject_open_q[inject_flit_i.vc] <= !inject_last && (inject_first || inject_open);
      end
      if (inject_valid_i) inject_flit_q <= inject_routed;
    end
  end

  // Routing tables
  lny_route u_route (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_xy_i     (tile_xy_i),
      .table_bank_i  (table_bank),
      .table_select_i(table_select),
      .table_entry_i (table_entry),
      .table_word_i  (table_word),
      .table_rdata_o (table_rdata),
      .table_write_i (table_write),
      .write_bank_i  (table_write_bank),
      .write_select_i(table_write_select),
      .write_entry_i (table_write_entry),
      .write_word_i  (table_write_word),
      .table_wdata_i (table_wdata),
      .lookup_dst_i  (lookup_dst),
      .lookup_epoch_i(lookup_epoch),
      .resolve_port_i(resolve_port),
      .route_o       (next_route),
      .inject_dst_i  (inject_head.base.dst),
      .inject_epoch_i(inject_head.base.epoch),
      .inject_route_o(inject_route),
      .bypass_dst_i  (bypass_dst),
      .bypass_epoch_i(bypass_epoch),
      .bypass_route_o(bypass_route)
  );

  // Input ports
  assign port_valid = {inject_valid_q, in_valid_i};
  assign port_flit[MeshPorts-1:0] = in_flit_i;
  assign port_flit[PORT_L] = inject_flit_q;

  for (genvar port = 0; port < PortCount; port++) begin : g_in
    lny_in #(
        .InPort(port),
        .flit_t(flit_t)
    ) u_in (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .in_valid_i          (port_valid[port]),
        .in_cancel_i         (bypass_in[port]),
        .in_flit_i           (port_flit[port]),
        .credit_o            (port_credit[port]),
        .occupancy_o         (port_occupancy[port]),
        .dead_i              (dead),
        .bank_released_i     (bank_released_i),
        .turn_mask_request_i (turn_mask_request),
        .turn_mask_response_i(turn_mask_response),
        .age_limit_i         (age_limit),
        .escape_wait_i       (escape_wait),
        .adaptive_free_i     (adaptive_free),
        .escape_free_i       (escape_free),
        .level_i             (level),
        .ready_next_i        (ready_next),
        .credit_next_i       (credit_next),
        .out_open_i          (request_open),
        .lookup_dst_o        (lookup_dst[port]),
        .lookup_epoch_o      (lookup_epoch[port]),
        .resolve_port_o      (resolve_port[port]),
        .route_i             (next_route[port]),
        .req_valid_o         (req_valid[port]),
        .req_spec_o          (req_spec[port]),
        .req_port_o          (req_port[port]),
        .req_out_vc_o        (req_out_vc[port]),
        .req_last_o          (req_last[port]),
        .req_drop_o          (req_drop[port]),
        .req_aged_o          (req_aged[port]),
        .pick_valid_i        (pick_valid[port]),
        .pick_i              (pick[port]),
        .grant_i             (grant[port]),
        .trav_valid_o        (trav_valid[port]),
        .trav_port_o         (trav_port[port]),
        .trav_flit_o         (trav_flit[port]),
        .event_o             (event_o[port]),
        .error_valid_o       (error_valid[port]),
        .error_head_o        (error_head[port]),
        .error_take_i        (error_take[port])
    );
  end

  // Slot unit and bypass decision. No flit may bypass an older flit of its
  // input that still waits in the scheduled VC for a grant.
  assign early_valid = {inject_valid_i, in_early_valid_i};
  assign early_flit[MeshPorts-1:0] = in_early_flit_i;
  assign early_flit[PORT_L] = inject_routed;

  for (genvar port = 0; port < PortCount; port++) begin : g_waiting
    occupancy_t held;

    assign held = port_occupancy[port][VcSched];
    assign sched_waiting[port] = held != '0;

    // Scheduled VC of the next cycle, before that cycle's pop
    assign sched_arrive[port] = port_valid[port] && vc_is_sched(port_flit[port].vc) &&
        !bypass_in[port];
    assign sched_next_empty[port] = (held == '0) && !sched_arrive[port];
    assign sched_next_single[port] = sched_arrive[port] ? (held == '0) : (held == occupancy_t'(1));
    assign sched_grant[port] = grant[port] && pick[port][VcSched];
  end

  lny_tdm #(
      .flit_t   (flit_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_tdm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .time_valid_i     (time_valid_i),
      .time_load_i      (time_load_i),
      .epoch_i          (epoch_i),
      .bank_live_i      (bank_live_i),
      .bank_released_i  (bank_released_i),
      .early_valid_i    (early_valid),
      .early_flit_i     (early_flit),
      .arrive_valid_i   (port_valid),
      .waiting_i        (sched_waiting),
      .next_empty_i     (sched_next_empty),
      .next_single_i    (sched_next_single),
      .sched_grant_i    (sched_grant),
      .out_ready_i      (out_ready),
      .dead_i           (dead),
      .reservation_i    (reservation[VcSched]),
      .credit_in_i      (credit_in),
      .reload_i         (reload_i),
      .mask_in_o        (sched_in_mask),
      .mask_out_o       (sched_out_mask),
      .bypass_in_o      (bypass_in),
      .bypass_out_o     (bypass_out),
      .bypass_from_o    (bypass_from),
      .credit_hold_o    (credit_hold),
      .event_o          (sched_event_o),
      .sched_injected_i (sched_injected_i),
      .sched_late_i     (sched_late_i),
      .sched_delivered_i(sched_delivered_i),
      .reg_req_i        (slot_reg_req_i),
      .reg_rsp_o        (slot_reg_rsp_o)
  );

  // Bypass flits wait one cycle here, and heads on a mesh output take the
  // next router's route on the way into the output register. The flit
  // register loads on the output's claim, which comes from flops, and not on
  // the bypass itself, which waits for in_valid_i and out_ready_i. A claim
  // that is not taken loads a flit that nothing reads. An input number past
  // the last port picks no flit.
  always_comb begin
    bypass_pick = '0;
    for (int port = 0; port < PortCount; port++) begin
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        if (bypass_from[port] == port_e'(in_port)) bypass_pick[port] = port_flit[in_port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_valid_q <= '0;
      bypass_flit_q  <= '0;
    end else begin
      bypass_valid_q <= bypass_out;
      for (int port = 0; port < PortCount; port++) begin
        if (sched_out_mask[port]) bypass_flit_q[port] <= bypass_pick[port];
      end
    end
  end

  for (genvar port = 0; port < PortCount; port++) begin : g_bypass
    if (port == int'(PORT_L)) begin : g_local
      assign bypass_flit[port] = bypass_flit_q[port];
    end else begin : g_mesh
      // Only the destination and epoch are read here
      /* verilator lint_off UNUSEDSIGNAL */
      head_base_t head;
      /* verilator lint_on UNUSEDSIGNAL */

      assign head = head_base_t'(bypass_flit_q[port].data[HeadBaseBits-1:0]);
      assign bypass_dst[port] = head.dst;
      assign bypass_epoch[port] = head.epoch;

      always_comb begin
        bypass_flit[port] = bypass_flit_q[port];
        bypass_flit[port].data[RouteBits-1:0] = bypass_route[port];
      end
    end
  end

  // A bypass credit goes upstream in the cycle after arrival, like lny_in's
  // registered credits, or in the next cycle in which lny_in returns none.
  // Credits still waiting count as occupied.
  for (genvar port = 0; port < PortCount; port++) begin : g_merge
    assign pending_sent[port] = !port_credit[port].valid && (pending_q[port] != '0);
    assign pending_next[port] = pending_q[port] + occupancy_t'(bypass_in[port]) -
        occupancy_t'(pending_sent[port]);
    assign merged_credit[port] = port_credit[port].valid ? port_credit[port] :
        '{valid: pending_sent[port], vc: pending_sent[port] ? VcSched : VcNone};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) pending_q[port] <= '0;
      else pending_q[port] <= pending_next[port];
    end
  end

  for (genvar port = 0; port < MeshPorts; port++) begin : g_occupancy
    always_comb begin
      occupancy_o[port] = port_occupancy[port];
      occupancy_o[port][VcSched] = port_occupancy[port][VcSched] + pending_next[port];
    end
  end

  assign reservation_o            = reservation;
  assign credit_out_o             = merged_credit[MeshPorts-1:0];
  assign inject_credit_o          = merged_credit[PORT_L];

  // Allocation
  assign out_ready                = {1'b1, out_ready_i};
  assign credit_in[MeshPorts-1:0] = credit_in_i;
  assign credit_in[PORT_L]        = eject_credit_i;

  // The allocator keeps two scheduled flits of the downstream buffer, and
  // the rest of the scheduled reservation belongs to the bypass. A
  // scheduled credit repays the bypass first.
  always_comb begin
    alloc_reservation = reservation;
    if (reservation[VcSched] > occupancy_t'(CFG.reserved_flits)) begin
      alloc_reservation[VcSched] = occupancy_t'(CFG.reserved_flits);
    end
    for (int port = 0; port < PortCount; port++) begin
      alloc_credit[port] = credit_hold[port] ? '{valid: 1'b0, vc: VcNone} : credit_in[port];
    end
  end

  lny_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reservation_i     (alloc_reservation),
      .shared_size_i     (shared_size),
      .out_ready_i       (out_ready),
      .credit_i          (alloc_credit),
      .reload_i          (reload_i),
      .reload_occupancy_i(reload_occupancy_i),
      .link_down_i       (~link_up_i),
      .req_valid_i       (req_valid),
      .req_spec_i        (req_spec),
      .req_port_i        (req_port),
      .req_out_vc_i      (req_out_vc),
      .req_last_i        (req_last),
      .req_drop_i        (req_drop),
      .req_aged_i        (req_aged),
      .sched_in_mask_i   (sched_in_mask),
      .sched_out_mask_i  (sched_out_mask),
      .pick_valid_o      (pick_valid),
      .pick_o            (pick),
      .grant_o           (grant),
      .ready_next_o      (ready_next),
      .credit_next_o     (credit_next),
      .request_open_o    (request_open),
      .adaptive_free_o   (adaptive_free),
      .escape_free_o     (escape_free),
      .level_o           (level)
  );

  // Crossbar
  lny_xbar #(
      .flit_t(flit_t)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (trav_valid),
      .in_port_i  (trav_port),
      .in_flit_i  (trav_flit),
      .bypass_valid_i(bypass_valid_q),
      .bypass_flit_i (bypass_flit),
      .out_valid_o(xbar_valid),
      .out_flit_o (xbar_flit)
  );

  assign out_valid_o   = xbar_valid[MeshPorts-1:0];
  assign out_flit_o    = xbar_flit[MeshPorts-1:0];
  assign eject_valid_o = xbar_valid[PORT_L];
  assign eject_flit_o  = xbar_flit[PORT_L];

  // Dropped request heads to the NI
  lny_rr_arb #(
      .Count(PortCount)
  ) u_error_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (error_valid & {PortCount{!error_valid_q}}),
      .priority_i('0),
      .advance_i (1'b1),
      .grant_o   (error_take),
      .granted_o (error_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_head_q  <= '0;
    end else if (error_any) begin
      error_valid_q <= 1'b1;
      for (int port = 0; port < PortCount; port++) begin
        if (error_take[port]) error_head_q <= error_head[port];
      end
    end else if (guard_error_ready_i) begin
      error_valid_q <= 1'b0;
    end
  end

  assign guard_error_valid_o = error_valid_q;
  assign guard_error_head_o  = error_head_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (guard_error_valid_o && !guard_error_ready_i) |=> (guard_error_valid_o &&
      $stable(
      guard_error_head_o
  )))
  else $error("lny_switch: error head changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid_o & absent) == '0)
  else $error("lny_switch: flit sent off the mesh");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_valid_i |-> (int'(inject_flit_i.vc) < VcCount))
  else $error("lny_switch: injected flit on VC %0d", inject_flit_i.vc);

  for (genvar port = 0; port < PortCount; port++) begin : g_check_bypass
    assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_in[port] |-> port_valid[port])
    else $error("lny_switch: bypass from input %0d without a flit", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_in[port] |-> !sched_waiting[port])
    else $error("lny_switch: bypass from input %0d overtook a waiting scheduled flit", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_q[port] < occupancy_t'(BufferFlits))
    else $error("lny_switch: pending bypass credits of input %0d overflow", port);
  end

endmodule
