// Input port: packet state, input stage and allocation requests
//
// Flits are stored by lny_in_buffer, which keeps the first three entries of
// every VC in flops with their routing fields, so neither stage reads the
// slot arrays. The switch grant is registered and the queue, held choices and
// packet state take it one cycle later, while the VC's next flit is already
// served from its second entry. The input stage runs the guard and output
// choice for every VC's candidate head beside the route arbiter, and the
// arbiter only selects the result.

module lny_in
  import lny_pkg::*;
#(
    parameter  int  InPort     = 0,
    parameter  type flit_t     = lny_pkg::flit_t,
    localparam int  LevelBits  = 4,
    localparam int  TurnBits   = MeshPorts * MeshPorts,
    localparam int  ClassCount = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Input boundary
    input  logic          in_valid_i,
    input  flit_t         in_flit_i,
    input  logic          in_cancel_i,
    output credit_t       credit_o,
    output vc_occupancy_t occupancy_o,

    // Configuration
    input logic [MeshPorts-1:0]               dead_i,
    input logic [          1:0]               bank_released_i,
    input logic [          1:0][TurnBits-1:0] turn_mask_request_i,
    input logic [          1:0][TurnBits-1:0] turn_mask_response_i,
    input logic [          7:0]               age_limit_i,
    input logic [          7:0]               escape_wait_i,

    // Previous cycle's output credit summary
    input logic [ClassCount-1:0][PortCount-1:0]                adaptive_free_i,
    input logic [ClassCount-1:0][PortCount-1:0]                escape_free_i,
    input logic [ClassCount-1:0][PortCount-1:0][LevelBits-1:0] level_i,

    // Next-hop lookup
    output tile_xy_t lookup_dst_o,
    output logic     lookup_epoch_o,
    output port_e    resolve_port_o,
    input  route_t   route_i,

    // Output flags of this cycle, registered here from the allocator's next
    // values, and the outputs that requests may name
    input logic [PortCount-1:0][VcCount-1:0] ready_next_i,
    input logic [PortCount-1:0][VcCount-1:0] credit_next_i,
    input logic [PortCount-1:0]              out_open_i,

    // Allocation requests, one per VC
    output logic [VcCount-1:0] req_valid_o,
    output logic [VcCount-1:0] req_spec_o,
    output port_set_t [VcCount-1:0] req_port_o,
    output vc_t [VcCount-1:0] req_out_vc_o,
    output logic [VcCount-1:0] req_last_o,
    output logic [VcCount-1:0] req_drop_o,
    output logic [VcCount-1:0] req_aged_o,

    // Allocation results
    input logic               pick_valid_i,
    input logic [VcCount-1:0] pick_i,
    input logic               grant_i,

    // Traverse
    output logic  trav_valid_o,
    output port_e trav_port_o,
    output flit_t trav_flit_o,

    // Drops
    output log_event_t event_o,
    output logic       error_valid_o,
    output head_t      error_head_o,
    input  logic       error_take_i
);

  localparam int SlotIndexBits = BufferBits;
  localparam int CountBits = OccBits;
  localparam int RouteBits = $bits(route_t);
  localparam int Positions = 3;
  localparam logic [7:0] AgeMax = 8'hFF;
  localparam logic [7:0] WaitMax = 8'hFF;

  typedef logic [SlotIndexBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;

  typedef struct packed {
    tile_xy_t dst;
    logic     epoch;
    logic     ordered;
    logic     request;
    route_t   route;
  } meta_t;

  typedef struct packed {
    slot_t slot;
    logic  first;
    logic  last;
    meta_t meta;
  } entry_t;

  typedef struct packed {
    logic          valid;
    logic          drop;
    event_reason_e reason;
    logic          report;
    port_e         port;
    port_set_t     port_onehot;
    logic          escape;
    logic          fallback;
    route_t        route;
  } choice_t;

  typedef struct packed {
    logic  head;
    logic  tail;
    data_t data;
  } stored_t;

  typedef struct packed {
    logic          first;
    port_e         port;
    vc_t           out_vc;
    route_t        route;
    event_reason_e reason;
    logic          report;
  } offer_t;

  // Arrival
  logic          [      VcCount-1:0]                offered;
  // Only the routing fields of an arriving head are kept here
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                                            arrive_head;
  /* verilator lint_on UNUSEDSIGNAL */
  meta_t                                            arrive_meta;

  // Per-VC queues: the first three entries, and a pop granted in the
  // previous cycle that the queue has not taken yet
  entry_t        [      VcCount-1:0][Positions-1:0] entry;
  logic          [      VcCount-1:0]                packet_open;
  logic          [      VcCount-1:0]                moving;
  logic          [      VcCount-1:0]                view_moved;
  logic          [      VcCount-1:0]                choice_moved;
  logic          [      VcCount-1:0]                view_pick_q;
  count_t        [      VcCount-1:0]                held;
  logic          [      VcCount-1:0][  Positions:0] filled;
  logic          [      VcCount-1:0][Positions-1:0] present;
  entry_t        [      VcCount-1:0]                view_front;
  entry_t        [      VcCount-1:0]                view_second;

  // Packet state and held choices
  logic          [      VcCount-1:0]                active_q;
  logic          [      VcCount-1:0]                dropping_q;
  logic          [      VcCount-1:0]                active;
  logic          [      VcCount-1:0]                dropping;
  port_e         [      VcCount-1:0]                out_port_q;
  port_set_t     [      VcCount-1:0]                out_onehot_q;
  vc_t           [      VcCount-1:0]                out_vc_q;
  route_t        [      VcCount-1:0]                active_route_q;
  choice_t       [      VcCount-1:0]                front_choice_q;
  choice_t       [      VcCount-1:0]                second_choice_q;
  choice_t       [      VcCount-1:0]                front_now;
  choice_t       [      VcCount-1:0]                second_now;
  logic          [      VcCount-1:0][          7:0] age_q;
  logic          [      VcCount-1:0]                aged_q;
  logic          [      VcCount-1:0][          7:0] wait_q;
  logic          [      VcCount-1:0]                wait_done_q;
  logic                                             wait_zero_q;

  // Input stage
  logic          [      VcCount-1:0]                route_new;
  logic          [      VcCount-1:0]                route_again;
  logic          [      VcCount-1:0]                route_second;
  logic          [      VcCount-1:0]                route_grant;
  logic          [      VcCount-1:0]                route_front;
  logic          [      VcCount-1:0]                route_kept;
  vc_t                                              route_vc;
  logic                                             route_position;
  meta_t         [              1:0][  VcCount-1:0] candidate;
  logic          [              1:0][  VcCount-1:0] candidate_epoch;
  logic          [              1:0][  VcCount-1:0] candidate_ordered;
  route_t        [              1:0][  VcCount-1:0] candidate_route;
  logic          [              1:0][  VcCount-1:0] guard_drop;
  event_reason_e [              1:0][  VcCount-1:0] guard_reason;
  port_set_t     [              1:0][  VcCount-1:0] guard_set;
  logic          [              1:0][  VcCount-1:0] primary_alive;
  logic          [              1:0][  VcCount-1:0] primary_only;
  logic          [              1:0][  VcCount-1:0] choice_escape;
  logic          [              1:0][  VcCount-1:0] choice_fallback;
  port_set_t     [              1:0][  VcCount-1:0] choice_onehot;
  port_e         [              1:0][  VcCount-1:0] choice_port;
  choice_t       [              1:0][  VcCount-1:0] candidate_choice;
  logic          [              1:0][  VcCount-1:0] route_select;
  logic          [$bits(port_e)-1:0]                routed_port;
  tile_xy_t                                         routed_dst;
  logic                                             routed_epoch;

  // Lookup in flight: the head routed in the previous cycle
  logic                                             lookup_valid_q;
  vc_t                                              lookup_vc_q;
  logic                                             lookup_second_q;
  port_e                                            lookup_port_q;
  logic          [      VcCount-1:0]                lookup_front;
  logic          [      VcCount-1:0]                lookup_second;

  // Dead outputs as registered for the requests, and the waiting fronts
  // whose choice names one
  logic          [    MeshPorts-1:0]                dead_q;
  logic          [      VcCount-1:0]                front_stale;

  // Allocate stage
  slot_t                                            read_slot;
  vc_t                                              picked_vc;
  logic                                             error_busy;
  logic                                             capture;
  logic                                             guard_holding;

  // Registered grant and pick, and the fields every VC offered with them
  logic                                             grant_q;
  logic          [      VcCount-1:0]                pick_q;
  vc_t                                              pick_vc_q;
  logic          [      VcCount-1:0]                request_moved_q;
  offer_t        [      VcCount-1:0]                offer_q;
  offer_t                                           granted;
  logic                                             granted_drop;
  logic          [      VcCount-1:0]                front_drop_q;
  logic          [      VcCount-1:0]                front_last_q;

  // Traverse
  stored_t                                          read_data;
  data_t                                            trav_data;

  // Arrival: the routing fields of a head, and the VC the flit is offered
  // on. A flit that the scheduled bypass takes in this cycle is offered to
  // the input stage but not stored.
  assign arrive_head = unpack_head(in_flit_i.data);

  always_comb begin
    arrive_meta.dst     = arrive_head.base.dst;
    arrive_meta.epoch   = arrive_head.base.epoch;
    arrive_meta.ordered = arrive_head.ordered;
    arrive_meta.request = kind_class(arrive_head.base.kind) == CLASS_REQ;
    arrive_meta.route   = arrive_head.base.route;
  end

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_offered
    assign offered[vc] = in_valid_i && (in_flit_i.vc == vc_t'(vc));
  end

  // Buffer, free list and queues
  lny_in_buffer #(
      .flit_t  (flit_t),
      .meta_t  (meta_t),
      .entry_t (entry_t),
      .stored_t(stored_t),
      .InPort  (InPort)
  ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .in_flit_i     (in_flit_i),
      .in_cancel_i   (in_cancel_i),
      .arrive_meta_i (arrive_meta),
      .read_enable_i (pick_valid_i),
      .read_slot_i   (read_slot),
      .read_request_i(req_valid_o | req_drop_o),
      .read_data_o   (read_data),
      .pop_i         (grant_q),
      .pop_vc_i      (pick_q),
      .held_o        (held),
      .filled_o      (filled),
      .entry_o       (entry),
      .open_o        (packet_open)
  );

  // Queue view: a VC granted in the previous cycle is served from its
  // second entry, and its packet state is that after the granted flit
  assign moving = grant_q ? pick_q : '0;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_view
    assign present[vc] = view_moved[vc] ? filled[vc][Positions:1] : filled[vc][Positions-1:0];
    assign view_front[vc] = view_moved[vc] ? entry[vc][1] : entry[vc][0];
    assign view_second[vc] = view_moved[vc] ? entry[vc][2] : entry[vc][1];
    assign dropping[vc] = view_moved[vc] ? (front_drop_q[vc] && !front_last_q[vc]) : dropping_q[vc];
    assign active[vc] = (view_moved[vc] && !front_drop_q[vc]) ? !front_last_q[vc] : active_q[vc];
  end

  // Input stage candidates: a new head at the front, a new head behind a
  // flit that ends a packet, or a waiting front head to re-evaluate
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_candidate
    logic front_valid;
    logic front_is_first;
    logic second_valid;
    logic second_is_first;
    logic front_free;
    logic arrival_first;

    assign front_valid = present[vc][0] || offered[vc];
    // The arriving flit's head test uses this VC's own open flag, not the
    // one selected by the arrival's VC, to keep the decode off the arbiter
    assign arrival_first = vc_is_sched(vc_t'(vc)) || (in_flit_i.head && !packet_open[vc]);
    assign front_is_first = present[vc][0] ? view_front[vc].first : arrival_first;
    assign second_valid = present[vc][1] || (present[vc][0] && offered[vc]);
    assign second_is_first = present[vc][1] ? view_second[vc].first : arrival_first;
    assign front_free = front_valid && front_is_first && !active[vc] && !dropping[vc] &&
        !lookup_front[vc];

    assign route_new[vc] = front_free && !front_now[vc].valid;
    assign route_again[vc] = front_free && front_now[vc].valid;
    assign route_second[vc] = !route_new[vc] && present[vc][0] && view_front[vc].last &&
        second_valid && second_is_first && !second_now[vc].valid && !lookup_second[vc];
    // A head waiting behind the packet end goes before re-evaluating the
    // front, which keeps single-flit packets moving one per cycle
    assign route_front[vc] = route_new[vc] || (route_again[vc] && !route_second[vc]);

    // Routing fields of both candidates, from the entry flops or straight
    // from the arriving head. Neither waits for the arrival decode.
    assign candidate[0][vc] = present[vc][0] ? view_front[vc].meta : arrive_meta;
    assign candidate[1][vc] = present[vc][1] ? view_second[vc].meta : arrive_meta;
    for (genvar position = 0; position < 2; position++) begin : g_fields
      assign candidate_epoch[position][vc]   = candidate[position][vc].epoch;
      assign candidate_ordered[position][vc] = candidate[position][vc].ordered;
      assign candidate_route[position][vc]   = candidate[position][vc].route;
    end
  end

  lny_rr_arb #(
      .Count(VcCount)
  ) u_route_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (route_new | route_again | route_second),
      .priority_i(route_new | route_second | (route_again & front_stale)),
      .advance_i (1'b1),
      .grant_o   (route_grant),
      .granted_o ()
  );

  // Guard, for every candidate at once
  lny_guard #(
      .InPort(InPort)
  ) u_guard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .epoch_i             (candidate_epoch),
      .ordered_i           (candidate_ordered),
      .route_i             (candidate_route),
      .dead_i              (dead_i),
      .bank_released_i     (bank_released_i),
      .turn_mask_request_i (turn_mask_request_i),
      .turn_mask_response_i(turn_mask_response_i),
      .drop_o              (guard_drop),
      .reason_o            (guard_reason),
      .port_set_o          (guard_set),
      .primary_alive_o     (primary_alive),
      .primary_only_o      (primary_only),
      .capture_i           (capture),
      .capture_reason_i    (granted.reason),
      .capture_vc_i        (pick_vc_q),
      .capture_report_i    (granted.report),
      .capture_data_i      (read_data.data),
      .event_o             (event_o),
      .holding_o           (guard_holding),
      .error_valid_o       (error_valid_o),
      .error_head_o        (error_head_o),
      .error_take_i        (error_take_i)
  );

  // Output choice for every candidate
  lny_in_choice u_choice (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .route_i        (candidate_route),
      .port_set_i     (guard_set),
      .primary_alive_i(primary_alive),
      .primary_only_i (primary_only),
      .adaptive_free_i(adaptive_free_i),
      .escape_free_i  (escape_free_i),
      .level_i        (level_i),
      .escape_o       (choice_escape),
      .fallback_o     (choice_fallback),
      .port_onehot_o  (choice_onehot),
      .port_o         (choice_port)
  );

  for (genvar position = 0; position < 2; position++) begin : g_choice_position
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_choice
      assign candidate_choice[position][vc] = '{
              valid: 1'b1,
              drop: guard_drop[position][vc],
              reason: guard_reason[position][vc],
              report: candidate[position][vc].request,
              port: choice_port[position][vc],
              port_onehot: choice_onehot[position][vc],
              escape: choice_escape[position][vc],
              fallback: choice_fallback[position][vc],
              route: '0
          };
    end
  end

  // The arbiter only selects among finished choices, by its one-hot grant
  assign route_select[0] = route_grant & route_front;
  assign route_select[1] = route_grant & ~route_front;

  always_comb begin
    routed_port  = '0;
    routed_dst   = '0;
    routed_epoch = 1'b0;
    route_vc     = '0;
    for (int position = 0; position < 2; position++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        routed_port |= route_select[position][vc] ? candidate_choice[position][vc].port : '0;
        routed_dst |= route_select[position][vc] ? candidate[position][vc].dst : tile_xy_t'(0);
        routed_epoch |= route_select[position][vc] && candidate[position][vc].epoch;
      end
    end
    for (int vc = 0; vc < VcCount; vc++) begin
      route_vc |= route_grant[vc] ? vc_t'(vc) : vc_t'(0);
    end
  end

  assign route_position = (route_grant & route_front) == '0;

  // A scheduled flit that the bypass takes is not stored, so its routing is
  // dropped. Only the scheduled VC's candidate can be that flit, which
  // keeps the cancel, a late signal, off the other VCs' held choices.
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_kept
    if (vc_is_sched(vc_t'(vc))) begin : g_sched
      assign route_kept[vc] = route_grant[vc] && !in_cancel_i;
    end else begin : g_best_effort
      assign route_kept[vc] = route_grant[vc];
    end
  end

  assign lookup_dst_o   = routed_dst;
  assign lookup_epoch_o = routed_epoch;

  // Lookup in flight. One for a front granted in the same cycle dies with it,
  // and one for a front that won a VC meanwhile lands in a choice that the
  // packet no longer reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q  <= 1'b0;
      lookup_vc_q     <= '0;
      lookup_second_q <= 1'b0;
      lookup_port_q   <= PORT_N;
    end else begin
      lookup_valid_q  <= route_kept != '0;
      lookup_vc_q     <= route_vc;
      lookup_second_q <= route_position;
      lookup_port_q   <= port_e'(routed_port);
    end
  end

  assign resolve_port_o = lookup_port_q;

  // Held choices as seen this cycle: moved up after a grant, and with the
  // route of a lookup in flight
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_now
    logic lookup_here;

    assign lookup_here = lookup_valid_q && (lookup_vc_q == vc_t'(vc));
    assign lookup_front[vc] = lookup_here && (lookup_second_q == view_moved[vc]);
    assign lookup_second[vc] = lookup_here && lookup_second_q && !view_moved[vc];

    always_comb begin
      front_now[vc]  = choice_moved[vc] ? second_choice_q[vc] : front_choice_q[vc];
      second_now[vc] = choice_moved[vc] ? choice_t'(0) : second_choice_q[vc];
      if (lookup_front[vc]) front_now[vc].route = route_i;
      if (lookup_second[vc]) second_now[vc].route = route_i;
    end
  end

  // Allocation requests. Each VC's request is formed twice from flops, as if
  // the previous cycle's grant took the VC or not, and a copy of that grant
  // only selects at the end, so the pop's wide fan-out stays off the requests.
  // A request is made only when its output VC is free, or held by this
  // packet, and has a credit by the flags registered here. The flags are
  // read at the held and chosen ports beside the request logic.
  typedef struct packed {
    logic      valid;
    logic      spec;
    port_set_t port;
    vc_t       out_vc;
    logic      drop;
    logic      last;
  } request_t;

  typedef struct packed {
    logic      valid;
    logic      drop;
    logic      report;
    logic      fallback;
    port_set_t port_onehot;
  } held_t;

  typedef struct packed {
    logic found;
    vc_t  vc;
  } target_t;

  typedef logic [PortCount-1:0][VcCount-1:0] grid_t;
  typedef logic [2**VcBits-1:0] vc_flags_t;

  grid_t                     ready_q;
  grid_t                     credit_q;
  vc_flags_t [PortCount-1:0] credit_padded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= '1;
      credit_q <= '1;
    end else begin
      ready_q  <= ready_next_i;
      credit_q <= credit_next_i;
    end
  end

  // Credit flags padded to every VC number, so a held VC number past the
  // last VC reads no credit
  for (genvar port = 0; port < PortCount; port++) begin : g_credit_padded
    assign credit_padded[port] = vc_flags_t'(credit_q[port]);
  end

  // Output VC that a head would take at its chosen port, and whether it may
  function automatic target_t head_target(port_set_t port_onehot, logic escape, grid_t ready,
                                          msg_class_e cls, logic sched, logic inherit,
                                          vc_t held_vc);
    logic [VcCount-1:0] at_port;
    logic               found;
    vc_t                target;
    at_port = '0;
    for (int port = 0; port < PortCount; port++) begin
      at_port |= port_onehot[port] ? ready[port] : '0;
    end
    if (sched) begin
      target = VcSched;
      found  = at_port[VcSched];
    end else if (escape) begin
      target = vc_escape(cls);
      found  = at_port[vc_escape(cls)] || (inherit && held_vc == vc_escape(cls));
    end else begin
      target = vc_adaptive(cls, 0);
      found  = 1'b0;
      for (int index = AdaptiveVcs - 1; index >= 0; index--) begin
        if (at_port[vc_adaptive(cls, index)]) begin
          target = vc_adaptive(cls, index);
          found  = 1'b1;
        end
      end
      if (!found && inherit && !vc_is_escape(held_vc)) begin
        target = held_vc;
        found  = 1'b1;
      end
    end
    return '{found: found, vc: target};
  endfunction

  function automatic request_t request_from(
      logic has_flit, logic first, logic last, held_t choice, logic active_now, logic dropping_now,
      port_set_t out_onehot, vc_t held_vc, logic held_ok, logic busy, target_t target,
      port_set_t dead_ports, port_set_t open, logic wait_done);
    request_t request;
    request = '{
        valid: 1'b0,
        spec: 1'b0,
        port: choice.port_onehot,
        out_vc: target.vc,
        drop: 1'b0,
        last: last
    };
    if (dropping_now) begin
      request.drop = has_flit;
    end else if (active_now) begin
      request.valid  = has_flit && held_ok && ((out_onehot & open) != '0);
      request.port   = out_onehot;
      request.out_vc = held_vc;
    end else if (has_flit && first && choice.valid) begin
      if (choice.drop) begin
        request.drop = !(choice.report && busy);
      end else if ((choice.port_onehot & dead_ports) == '0) begin
        request.valid = target.found && ((choice.port_onehot & open) != '0) &&
            (!choice.fallback || wait_done);
        request.spec = 1'b1;
      end
    end
    return request;
  endfunction

  assign error_busy = guard_holding || capture;

  // A head that has not been granted asks for no output that has died since
  // its choice. It is routed again, ahead of other waiting heads, and the
  // guard then drops it or picks another port of its set. The mask is
  // registered to keep the link inputs out of the requests, so a head can
  // still be granted in the cycle in which its output dies.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= dead_i;
    end
  end

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_stale
    assign front_stale[vc] = !front_now[vc].drop &&
        ((front_now[vc].port_onehot & {1'b0, dead_q}) != '0);
  end

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_request
    localparam msg_class_e Class = vc_class(vc_t'(vc));
    localparam logic Sched = vc_is_sched(vc_t'(vc));

    held_t    front_held;
    held_t    second_held;
    logic     held_ok;
    logic     released;
    target_t  front_target;
    target_t  second_target;
    request_t still;
    request_t moved;
    request_t request;

    assign front_held = '{
            valid: front_choice_q[vc].valid,
            drop: front_choice_q[vc].drop,
            report: front_choice_q[vc].report,
            fallback: front_choice_q[vc].fallback,
            port_onehot: front_choice_q[vc].port_onehot
        };
    assign second_held = '{
            valid: second_choice_q[vc].valid,
            drop: second_choice_q[vc].drop,
            report: second_choice_q[vc].report,
            fallback: second_choice_q[vc].fallback,
            port_onehot: second_choice_q[vc].port_onehot
        };

    // Credit of the output VC that the packet holds. A head behind a packet
    // that ended on its chosen output VC in the previous cycle may take that
    // VC again while the flags still show it held, which keeps a VC's
    // packets one flit per cycle.
    always_comb begin
      held_ok = 1'b0;
      for (int port = 0; port < PortCount; port++) begin
        held_ok |= out_onehot_q[vc][port] && credit_padded[port][out_vc_q[vc]];
      end
    end
    assign released = active_q[vc] && front_last_q[vc] && !front_drop_q[vc] && held_ok &&
        (second_held.port_onehot == out_onehot_q[vc]);

    assign front_target = head_target(
        front_held.port_onehot, front_choice_q[vc].escape, ready_q, Class, Sched, 1'b0, out_vc_q[vc]
    );
    assign second_target = head_target(
        second_held.port_onehot,
        second_choice_q[vc].escape,
        ready_q,
        Class,
        Sched,
        released,
        out_vc_q[vc]
    );

    assign still = request_from(
        filled[vc][0],
        entry[vc][0].first,
        entry[vc][0].last,
        front_held,
        active_q[vc],
        dropping_q[vc],
        out_onehot_q[vc],
        out_vc_q[vc],
        held_ok,
        error_busy,
        front_target,
        {
          1'b0, dead_q
        },
        out_open_i,
        wait_done_q[vc]
    );
    assign moved = request_from(
        filled[vc][1],
        entry[vc][1].first,
        entry[vc][1].last,
        second_held,
        front_drop_q[vc] ? active_q[vc] : !front_last_q[vc],
        front_drop_q[vc] && !front_last_q[vc],
        out_onehot_q[vc],
        out_vc_q[vc],
        held_ok,
        error_busy,
        second_target,
        {
          1'b0, dead_q
        },
        out_open_i,
        wait_zero_q
    );
    assign request = request_moved_q[vc] ? moved : still;

    assign req_valid_o[vc] = request.valid;
    assign req_spec_o[vc] = request.spec;
    assign req_port_o[vc] = request.port;
    assign req_out_vc_o[vc] = request.out_vc;
    assign req_drop_o[vc] = request.drop;
    assign req_last_o[vc] = request.last;
    assign req_aged_o[vc] = aged_q[vc];
  end

  // Picked flit: only the buffer address and the VC number are selected in
  // the allocate stage. Every VC's other fields are registered as offered,
  // and the registered pick selects them in the traverse stage, which keeps
  // the pick's fan-out small.
  always_comb begin
    read_slot = '0;
    picked_vc = '0;
    for (int vc = 0; vc < VcCount; vc++) begin
      if (pick_i[vc]) begin
        read_slot = view_front[vc].slot;
        picked_vc = vc_t'(vc);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        offer_q[vc] <= '{
            first: view_front[vc].first,
            port: active[vc] ? out_port_q[vc] : front_now[vc].port,
            out_vc: req_out_vc_o[vc],
            route: active[vc] ? active_route_q[vc] : front_now[vc].route,
            reason: front_now[vc].reason,
            report: front_now[vc].report
        };
      end
    end
  end

  always_comb begin
    granted      = '0;
    granted_drop = 1'b0;
    for (int vc = 0; vc < VcCount; vc++) begin
      granted |= pick_q[vc] ? offer_q[vc] : offer_t'(0);
      granted_drop |= pick_q[vc] && front_drop_q[vc];
    end
  end

  // The grant is the only late signal, so it goes into flops alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q    <= '0;
      pick_vc_q <= '0;
    end else if (pick_valid_i) begin
      pick_q    <= pick_i;
      pick_vc_q <= picked_vc;
    end
  end

  // Each VC's front flit as requested, for the packet state after its grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_drop_q <= '0;
      front_last_q <= '0;
    end else begin
      front_drop_q <= req_drop_o;
      front_last_q <= req_last_o;
    end
  end

  // Packet state and held choices, in the positions left after the grant of
  // the previous cycle. A new choice is written straight into its position,
  // and its route follows one cycle later from the lookup.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= '0;
      dropping_q      <= '0;
      out_port_q      <= '0;
      out_onehot_q    <= '0;
      out_vc_q        <= '0;
      active_route_q  <= '0;
      front_choice_q  <= '0;
      second_choice_q <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic routed_front;
        logic routed_second;
        routed_front  = route_kept[vc] && route_front[vc];
        routed_second = route_kept[vc] && !route_front[vc];

        // Packet state: a head holds its output VC from its own grant until
        // its last flit has been granted, which the view above takes into
        // account. The output fields follow the front's choice in every
        // cycle without a packet, so they are in place at the head's grant.
        dropping_q[vc] <= dropping[vc];
        active_q[vc]   <= active[vc];
        if (!active[vc]) begin
          out_port_q[vc]     <= front_now[vc].port;
          out_onehot_q[vc]   <= front_now[vc].port_onehot;
          out_vc_q[vc]       <= req_out_vc_o[vc];
          active_route_q[vc] <= front_now[vc].route;
        end

        // Held choices. A head that holds a VC keeps its choice unused until
        // it moves on.
        front_choice_q[vc]  <= routed_front ? candidate_choice[0][vc] : front_now[vc];
        second_choice_q[vc] <= routed_second ? candidate_choice[1][vc] : second_now[vc];
      end
    end
  end

  // Age
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q  <= '0;
      aged_q <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic waiting;
        waiting = req_valid_o[vc] || req_drop_o[vc];
        if (!waiting || moving[vc]) begin
          age_q[vc] <= '0;
        end else if (age_q[vc] != AgeMax) begin
          age_q[vc] <= age_q[vc] + 1'b1;
        end
        aged_q[vc] <= age_q[vc] >= age_limit_i;
      end
    end
  end

  // Escape wait. The count starts when a new head is first routed at the
  // front, or when a routed second head moves up, and a fall-back choice
  // requests once the count reaches the programmed wait. Re-routing the
  // head keeps its count. The compare is registered, so a head that has
  // just moved up requests at once only when the wait is zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      wait_done_q <= '1;
      wait_zero_q <= 1'b1;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic [7:0] wait_next;
        if (route_kept[vc] && route_new[vc]) begin
          wait_next = '0;
        end else if (moving[vc]) begin
          wait_next = 8'd1;
        end else if (wait_q[vc] != WaitMax) begin
          wait_next = wait_q[vc] + 1'b1;
        end else begin
          wait_next = wait_q[vc];
        end
        wait_q[vc]      <= wait_next;
        wait_done_q[vc] <= wait_next >= escape_wait_i;
      end
      wait_zero_q <= escape_wait_i == '0;
    end
  end

  // Traverse and the dropped head's capture, one cycle after the grant. The
  // capture also holds the drop requests back, so whether the pick removes
  // a dropped head is registered beside the pick, before the grant is
  // known, and the registered grant only enables it.
  logic [VcCount-1:0] drop_first;
  logic               pick_drop_head_q;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_drop_first
    assign drop_first[vc] = req_drop_o[vc] && view_front[vc].first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_drop_head_q <= 1'b0;
    end else begin
      pick_drop_head_q <= (pick_i & drop_first) != '0;
    end
  end

  assign capture = grant_q && pick_drop_head_q;

  // Traverse: a head leaving on a mesh port takes the next router's route
  always_comb begin
    trav_data = read_data.data;
    if (granted.first && (granted.port != PORT_L)) begin
      trav_data[RouteBits-1:0] = granted.route;
    end
  end

  assign trav_valid_o = grant_q && !granted_drop;
  assign trav_port_o = granted.port;
  assign trav_flit_o = '{
          vc: granted.out_vc,
          head: read_data.head,
          tail: read_data.tail,
          data: trav_data
      };

  // The credit leaves in the cycle after the grant, and the occupancy drops
  // with it although the queue moves only at the end of that cycle
  assign credit_o = '{valid: grant_q, vc: pick_vc_q};
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_occupancy
    assign occupancy_o[vc] = held[vc];
  end

  // Grant per VC for the request select, and a second pick register for
  // the queue view. Both give moving, but synthesis keeps only registers
  // that differ, so the view's pick is taken without the enable of pick_q.
  // That splits the pop's wide fan-out between the request select, the
  // queue view and the held choices.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_moved_q <= '0;
      view_pick_q     <= '0;
    end else begin
      request_moved_q <= grant_i ? pick_i : '0;
      view_pick_q     <= pick_i;
    end
  end

  assign view_moved   = grant_q ? view_pick_q : '0;
  assign choice_moved = grant_q ? pick_q : '0;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> pick_valid_i)
  else $error("lny_in %0d: grant without a pick", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      pick_i
  ) && (pick_valid_i == (pick_i != '0)))
  else $error("lny_in %0d: pick not one-hot", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick_i & ~req_valid_o & ~req_drop_o) == '0)
  else $error("lny_in %0d: pick of a VC without a request", InPort);

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_check_out_vc
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(out_vc_q[vc]) < VcCount)
    else $error("lny_in %0d: VC %0d holds output VC number %0d", InPort, vc, out_vc_q[vc]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (request_moved_q == moving) && (view_moved == moving))
  else $error("lny_in %0d: a copy of the grant differs from the queue pop", InPort);

endmodule
