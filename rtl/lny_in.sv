// Input port: shared flit buffer, per-VC queues and the input stage
//
// Flits go into a 1R1W RAM at a slot taken from a free list, and each VC
// links its slots in arrival order. We keep the front and second slot of
// every VC in flops, so the input stage can route one head per cycle, either
// a VC's front or the head right behind a flit that ends a packet. The
// routed choice is held per position until the allocator takes it, and the
// flit granted in the allocate stage is read from the RAM for traverse.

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
    output credit_t       credit_o,
    output vc_occupancy_t occupancy_o,

    // Configuration
    input logic [MeshPorts-1:0] dead_i,
    input logic [          1:0] bank_released_i,
    input logic [ TurnBits-1:0] turn_mask_request_i,
    input logic [ TurnBits-1:0] turn_mask_response_i,
    input logic [          7:0] age_limit_i,

    // Previous cycle's output credit summary
    input logic [ClassCount-1:0][PortCount-1:0]                adaptive_free_i,
    input logic [ClassCount-1:0][PortCount-1:0]                escape_free_i,
    input logic [ClassCount-1:0][PortCount-1:0][LevelBits-1:0] level_i,

    // Next-hop lookup
    output tile_xy_t lookup_dst_o,
    output logic     lookup_epoch_o,
    output port_e    resolve_port_o,
    input  route_t   route_i,

    // Allocation requests, one per VC
    output logic  [VcCount-1:0] req_valid_o,
    output logic  [VcCount-1:0] req_spec_o,
    output logic  [VcCount-1:0] req_escape_o,
    output port_e [VcCount-1:0] req_port_o,
    output vc_t   [VcCount-1:0] req_out_vc_o,
    output logic  [VcCount-1:0] req_last_o,
    output logic  [VcCount-1:0] req_drop_o,
    output logic  [VcCount-1:0] req_aged_o,

    // Allocation results
    input logic               pick_valid_i,
    input vc_t                pick_vc_i,
    input logic               grant_i,
    input logic [VcCount-1:0] va_grant_i,
    input vc_t  [VcCount-1:0] va_out_vc_i,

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
  localparam int StoreBits = DataBits + 2;
  localparam int RouteBits = $bits(route_t);
  localparam logic [CountBits-1:0] FullCount = CountBits'(BufferFlits);
  localparam logic [7:0] AgeMax = 8'hFF;
  localparam vc_t VcLimit = vc_t'(VcCount);
  localparam port_e PortLimit = port_e'(PortCount);

  typedef logic [SlotIndexBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [PortCount-1:0][PortCount-1:0] level_order_t;

  typedef struct packed {
    tile_xy_t dst;
    logic     epoch;
    logic     ordered;
    logic     request;
    route_t   route;
  } meta_t;

  typedef struct packed {
    logic          valid;
    logic          drop;
    event_reason_e reason;
    logic          report;
    port_e         port;
    logic          escape;
    route_t        route;
  } choice_t;

  typedef struct packed {
    logic  head;
    logic  tail;
    data_t data;
  } stored_t;

  // Arrival
  logic                                 arrive;
  vc_t                                  arrive_vc;
  logic                                 arrive_open;
  logic          [    VcCount-1:0]      arrived;
  logic                                 arrive_first;
  logic                                 arrive_last;
  slot_t                                arrive_slot;
  // Only the routing fields of an arriving head are kept here
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                                arrive_head;
  /* verilator lint_on UNUSEDSIGNAL */
  meta_t                                arrive_meta;
  stored_t                              arrive_store;

  // Free list
  slot_t                                free_slots_q        [BufferFlits];
  slot_t                                free_read_q;
  slot_t                                free_write_q;
  count_t                               free_count_q;
  slot_t                                freed_slot;

  // Slot arrays
  slot_t                                next_q              [BufferFlits];
  logic          [BufferFlits-1:0]      first_q;
  logic          [BufferFlits-1:0]      last_q;
  meta_t                                meta_q              [BufferFlits];

  // Per-VC queues and packet state
  count_t        [    VcCount-1:0]      count_q;
  slot_t         [    VcCount-1:0]      front_q;
  slot_t         [    VcCount-1:0]      second_q;
  slot_t         [    VcCount-1:0]      back_q;
  logic          [    VcCount-1:0]      open_q;
  logic          [    VcCount-1:0]      active_q;
  logic          [    VcCount-1:0]      dropping_q;
  port_e         [    VcCount-1:0]      out_port_q;
  vc_t           [    VcCount-1:0]      out_vc_q;
  route_t        [    VcCount-1:0]      active_route_q;
  choice_t       [    VcCount-1:0]      front_choice_q;
  choice_t       [    VcCount-1:0]      second_choice_q;
  logic          [    VcCount-1:0][7:0] age_q;
  logic          [    VcCount-1:0]      aged_q;

  logic          [    VcCount-1:0]      front_first;
  logic          [    VcCount-1:0]      front_last;
  logic          [    VcCount-1:0]      second_first;
  slot_t         [    VcCount-1:0]      third_slot;

  // Input stage
  logic          [    VcCount-1:0]      route_new;
  logic          [    VcCount-1:0]      route_again;
  logic          [    VcCount-1:0]      route_second;
  logic          [    VcCount-1:0]      route_grant;
  logic          [    VcCount-1:0]      route_front;
  logic          [    VcCount-1:0]      route_arrival;
  slot_t         [    VcCount-1:0]      route_slot;
  logic                                 route_any;
  vc_t                                  route_vc;
  slot_t                                route_slot_chosen;
  logic                                 route_position;
  logic                                 route_from_arrival;
  meta_t                                route_meta;
  logic                                 guard_drop;
  event_reason_e                        guard_reason;
  port_set_t                            guard_set;
  logic                                 primary_alive;
  logic                                 primary_only;
  msg_class_e                           route_class;
  port_set_t                            adaptive_ready;
  level_order_t  [ ClassCount-1:0]      level_ge;
  logic                                 primary_escape_free;
  port_e                                chosen_port;
  logic                                 chosen_escape;

  // Input stage to allocate stage
  logic                                 pipe_valid_q;
  vc_t                                  pipe_vc_q;
  logic                                 pipe_position_q;
  choice_t                              pipe_choice_q;

  // Allocate stage
  logic          [    VcCount-1:0]      pipe_front;
  choice_t       [    VcCount-1:0]      choice_now;
  logic                                 pop;
  vc_t                                  pop_vc;
  logic          [    VcCount-1:0]      pop_onehot;
  logic                                 pop_drop;
  logic                                 pop_first;
  port_e                                pop_port;
  vc_t                                  pop_out_vc;
  route_t                               pop_route;
  event_reason_e                        pop_reason;
  logic                                 pop_report;
  logic                                 error_busy;
  logic                                 capture_q;
  event_reason_e                        capture_reason_q;
  vc_t                                  capture_vc_q;
  logic                                 capture_report_q;
  logic                                 guard_holding;

  // Traverse
  logic                                 trav_valid_q;
  port_e                                trav_port_q;
  vc_t                                  trav_vc_q;
  logic                                 trav_first_q;
  route_t                               trav_route_q;
  stored_t                              read_data;
  data_t                                trav_data;

  credit_t                              credit_q;

  // Arrival decode. On a best-effort VC a head inside an open packet is a
  // poisoned tail. Every scheduled flit is a packet of its own.
  assign arrive = in_valid_i;
  assign arrive_vc = in_flit_i.vc;
  assign arrive_open = (arrive_vc < VcLimit) ? open_q[arrive_vc] : 1'b0;
  assign arrive_first = vc_is_sched(arrive_vc) || (in_flit_i.head && !arrive_open);
  assign arrive_last = vc_is_sched(arrive_vc) || in_flit_i.tail || (in_flit_i.head && arrive_open);
  assign arrive_head = unpack_head(in_flit_i.data);
  assign arrive_slot = free_slots_q[free_read_q];

  always_comb begin
    arrive_meta.dst     = arrive_head.base.dst;
    arrive_meta.epoch   = arrive_head.base.epoch;
    arrive_meta.ordered = arrive_head.ordered;
    arrive_meta.request = kind_class(arrive_head.base.kind) == CLASS_REQ;
    arrive_meta.route   = arrive_head.base.route;
  end

  assign arrive_store = '{head: in_flit_i.head, tail: in_flit_i.tail, data: in_flit_i.data};

  // Buffer
  lny_ram #(
      .Depth(BufferFlits),
      .Width(StoreBits)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (arrive),
      .write_address_i(arrive_slot),
      .write_data_i   (arrive_store),
      .read_enable_i  (pick_valid_i),
      .read_address_i (freed_slot),
      .read_data_o    (read_data)
  );

  // Free list
  assign pop = grant_i;
  assign pop_vc = pick_vc_i;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_pop
    assign pop_onehot[vc] = pop && (pop_vc == vc_t'(vc));
  end

  // Front of the picked VC, by a one-hot select
  always_comb begin
    freed_slot = '0;
    pop_drop   = 1'b0;
    pop_first  = 1'b0;
    pop_port   = PORT_N;
    pop_out_vc = '0;
    pop_route  = '0;
    pop_reason = EVENT_NONE;
    pop_report = 1'b0;
    for (int vc = 0; vc < VcCount; vc++) begin
      if (pick_vc_i == vc_t'(vc)) begin
        freed_slot = front_q[vc];
        pop_drop   = req_drop_o[vc];
        pop_first  = front_first[vc];
        pop_port   = req_port_o[vc];
        pop_out_vc = active_q[vc] ? out_vc_q[vc] : va_out_vc_i[vc];
        pop_route  = active_q[vc] ? active_route_q[vc] : choice_now[vc].route;
        pop_reason = choice_now[vc].reason;
        pop_report = choice_now[vc].report;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < BufferFlits; slot++) begin
        free_slots_q[slot] <= slot_t'(slot);
      end
      free_read_q  <= '0;
      free_write_q <= '0;
      free_count_q <= FullCount;
    end else begin
      if (pop) begin
        free_slots_q[free_write_q] <= freed_slot;
        free_write_q <= free_write_q + 1'b1;
      end
      if (arrive) begin
        free_read_q <= free_read_q + 1'b1;
      end
      if (pop && !arrive) begin
        free_count_q <= free_count_q + 1'b1;
      end else if (arrive && !pop) begin
        free_count_q <= free_count_q - 1'b1;
      end
    end
  end

  // Slot arrays
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < BufferFlits; slot++) begin
        next_q[slot] <= '0;
        meta_q[slot] <= '0;
      end
      first_q <= '0;
      last_q  <= '0;
    end else if (arrive) begin
      first_q[arrive_slot] <= arrive_first;
      last_q[arrive_slot]  <= arrive_last;
      meta_q[arrive_slot]  <= arrive_meta;
      for (int vc = 0; vc < VcCount; vc++) begin
        if (arrived[vc] && (count_q[vc] != '0)) next_q[back_q[vc]] <= arrive_slot;
      end
    end
  end

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_flags
    assign front_first[vc]  = first_q[front_q[vc]];
    assign front_last[vc]   = last_q[front_q[vc]];
    assign second_first[vc] = first_q[second_q[vc]];
    assign third_slot[vc]   = next_q[second_q[vc]];
  end

  // Queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      front_q  <= '0;
      second_q <= '0;
      back_q   <= '0;
      open_q   <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic   popped;
        count_t remaining;
        popped    = pop_onehot[vc];
        remaining = count_q[vc] - count_t'(popped);
        if (popped) begin
          front_q[vc]  <= second_q[vc];
          second_q[vc] <= third_slot[vc];
        end
        if (arrived[vc]) begin
          if (remaining == '0) begin
            front_q[vc] <= arrive_slot;
          end else if (remaining == count_t'(1)) begin
            second_q[vc] <= arrive_slot;
          end
          back_q[vc] <= arrive_slot;
          if (!vc_is_sched(vc_t'(vc))) begin
            open_q[vc] <= !arrive_last && (arrive_first || open_q[vc]);
          end
        end
        count_q[vc] <= remaining + count_t'(arrived[vc]);
      end
    end
  end

  // Input stage candidates: a new head at the front, a new head behind a
  // flit that ends a packet, or a waiting front head to re-evaluate
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_candidate
    logic front_valid;
    logic front_is_first;
    logic second_valid;
    logic second_is_first;
    logic pipe_second;
    logic front_free;

    assign arrived[vc] = arrive && (arrive_vc == vc_t'(vc));
    assign front_valid = (count_q[vc] != '0) || arrived[vc];
    assign front_is_first = (count_q[vc] != '0) ? front_first[vc] : arrive_first;
    assign second_valid = (count_q[vc] > count_t'(1)) || ((count_q[vc] == count_t'(1)) && arrived[vc]);
    assign second_is_first = (count_q[vc] > count_t'(1)) ? second_first[vc] : arrive_first;
    assign pipe_second = pipe_valid_q && (pipe_vc_q == vc_t'(vc)) && pipe_position_q;
    assign front_free = front_valid && front_is_first && !active_q[vc] && !dropping_q[vc] &&
        !pipe_front[vc];

    assign route_new[vc] = front_free && !front_choice_q[vc].valid;
    assign route_again[vc] = front_free && front_choice_q[vc].valid;
    assign route_second[vc] = !route_new[vc] && (count_q[vc] != '0) && front_last[vc] &&
        second_valid && second_is_first && !second_choice_q[vc].valid && !pipe_second;

    // What a grant of this VC would route: position, slot and bypass
    assign route_front[vc] = route_new[vc] || route_again[vc];
    assign route_slot[vc] = route_front[vc] ? front_q[vc] : second_q[vc];
    assign route_arrival[vc] = arrived[vc] &&
        (count_q[vc] == (route_front[vc] ? count_t'(0) : count_t'(1)));
  end

  lny_rr_arb #(
      .Count(VcCount)
  ) u_route_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (route_new | route_again | route_second),
      .priority_i(route_new | route_second),
      .advance_i (1'b1),
      .grant_o   (route_grant),
      .granted_o (route_any)
  );

  // The grant is one-hot, so the routed head is picked by AND-OR rather than
  // by an encoded VC, which would put the encoder ahead of the meta read.
  always_comb begin
    route_vc = '0;
    route_slot_chosen = '0;
    for (int vc = 0; vc < VcCount; vc++) begin
      route_vc |= route_grant[vc] ? vc_t'(vc) : vc_t'(0);
      route_slot_chosen |= route_grant[vc] ? route_slot[vc] : slot_t'(0);
    end
  end

  assign route_position = (route_grant & route_front) == '0;
  assign route_from_arrival = (route_grant & route_arrival) != '0;
  assign route_meta = route_from_arrival ? arrive_meta : meta_q[route_slot_chosen];

  // Guard
  lny_guard #(
      .InPort(InPort)
  ) u_guard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .vc_i                (route_vc),
      .epoch_i             (route_meta.epoch),
      .ordered_i           (route_meta.ordered),
      .route_i             (route_meta.route),
      .dead_i              (dead_i),
      .bank_released_i     (bank_released_i),
      .turn_mask_request_i (turn_mask_request_i),
      .turn_mask_response_i(turn_mask_response_i),
      .drop_o              (guard_drop),
      .reason_o            (guard_reason),
      .port_set_o          (guard_set),
      .primary_alive_o     (primary_alive),
      .primary_only_o      (primary_only),
      .capture_i           (capture_q),
      .capture_reason_i    (capture_reason_q),
      .capture_vc_i        (capture_vc_q),
      .capture_report_i    (capture_report_q),
      .capture_data_i      (read_data.data),
      .event_o             (event_o),
      .holding_o           (guard_holding),
      .error_valid_o       (error_valid_o),
      .error_head_o        (error_head_o),
      .error_take_i        (error_take_i)
  );

  // Output and VC class choice
  assign route_class = vc_class(route_vc);
  assign adaptive_ready = guard_set & adaptive_free_i[route_class];

  // Level compares between every pair of outputs, from registered levels
  always_comb begin
    for (int class_index = 0; class_index < ClassCount; class_index++) begin
      for (int port = 0; port < PortCount; port++) begin
        for (int other = 0; other < PortCount; other++) begin
          level_ge[class_index][port][other] =
              level_i[class_index][port] >= level_i[class_index][other];
        end
      end
    end
  end

  // Best candidate: a port whose level is at least every other candidate's.
  // The primary port wins a tie, else the lowest port number.
  function automatic port_e best_port(port_set_t candidates, port_e primary,
                                      level_order_t level_ge_class);
    port_set_t tied;
    logic      primary_tied;
    port_e     result;
    for (int port = 0; port < PortCount; port++) begin
      tied[port] = candidates[port];
      for (int other = 0; other < PortCount; other++) begin
        if (candidates[other] && !level_ge_class[port][other]) tied[port] = 1'b0;
      end
    end
    primary_tied = 1'b0;
    for (int port = 0; port < PortCount; port++) begin
      if (primary == port_e'(port)) primary_tied = tied[port];
    end
    result = primary;
    if (!primary_tied) begin
      for (int port = PortCount - 1; port >= 0; port--) begin
        if (tied[port]) result = port_e'(port);
      end
    end
    return result;
  endfunction

  assign primary_escape_free = (route_meta.route.primary < PortLimit) ?
      escape_free_i[route_class][route_meta.route.primary] : 1'b0;

  always_comb begin
    chosen_port   = route_meta.route.primary;
    chosen_escape = 1'b1;
    if (!primary_only) begin
      if (adaptive_ready != '0) begin
        chosen_port   = best_port(adaptive_ready, route_meta.route.primary, level_ge[route_class]);
        chosen_escape = 1'b0;
      end else if (!(primary_alive && primary_escape_free)) begin
        chosen_port   = best_port(guard_set, route_meta.route.primary, level_ge[route_class]);
        chosen_escape = 1'b0;
      end
    end
  end

  assign lookup_dst_o   = route_meta.dst;
  assign lookup_epoch_o = route_meta.epoch;

  // Input stage register. The position follows a pop of the front, and an
  // entry for a front that left or won a VC in the same cycle is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q    <= 1'b0;
      pipe_vc_q       <= '0;
      pipe_position_q <= 1'b0;
      pipe_choice_q   <= '0;
    end else begin
      logic popped;
      popped = (route_grant & pop_onehot) != '0;
      pipe_valid_q <= route_any && (route_position || !(popped || ((route_grant & va_grant_i) != '0)));
      pipe_vc_q <= route_vc;
      pipe_position_q <= route_position && !popped;
      pipe_choice_q.valid <= 1'b1;
      pipe_choice_q.drop <= guard_drop;
      pipe_choice_q.reason <= guard_reason;
      pipe_choice_q.report <= route_meta.request && (guard_reason != EVENT_RELEASED_BANK);
      pipe_choice_q.port <= chosen_port;
      pipe_choice_q.escape <= chosen_escape;
      pipe_choice_q.route <= '0;
    end
  end

  assign resolve_port_o = pipe_choice_q.port;

  // Allocation requests
  assign error_busy = guard_holding || capture_q;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_request
    logic front_present;

    assign pipe_front[vc] = pipe_valid_q && (pipe_vc_q == vc_t'(vc)) && !pipe_position_q;
    assign front_present  = count_q[vc] != '0;

    always_comb begin
      choice_now[vc] = front_choice_q[vc];
      if (pipe_front[vc]) begin
        choice_now[vc] = pipe_choice_q;
        choice_now[vc].route = route_i;
      end
    end

    always_comb begin
      req_valid_o[vc]  = 1'b0;
      req_spec_o[vc]   = 1'b0;
      req_escape_o[vc] = choice_now[vc].escape;
      req_port_o[vc]   = choice_now[vc].port;
      req_out_vc_o[vc] = out_vc_q[vc];
      req_drop_o[vc]   = 1'b0;
      req_last_o[vc]   = front_last[vc];
      req_aged_o[vc]   = aged_q[vc];
      if (dropping_q[vc]) begin
        req_drop_o[vc] = front_present;
      end else if (active_q[vc]) begin
        req_valid_o[vc] = front_present;
        req_port_o[vc]  = out_port_q[vc];
      end else if (front_present && front_first[vc] && choice_now[vc].valid) begin
        if (choice_now[vc].drop) begin
          req_drop_o[vc] = !(choice_now[vc].report && error_busy);
        end else begin
          req_valid_o[vc] = 1'b1;
          req_spec_o[vc]  = 1'b1;
        end
      end
    end
  end

  // Packet state and held choices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= '0;
      dropping_q      <= '0;
      out_port_q      <= '0;
      out_vc_q        <= '0;
      active_route_q  <= '0;
      front_choice_q  <= '0;
      second_choice_q <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic popped;
        popped = pop_onehot[vc];

        // Packet state
        if (popped) begin
          if (req_drop_o[vc]) begin
            dropping_q[vc] <= !front_last[vc];
          end else if (active_q[vc]) begin
            active_q[vc] <= !front_last[vc];
          end else begin
            active_q[vc]   <= !front_last[vc];
            out_port_q[vc] <= choice_now[vc].port;
            out_vc_q[vc]   <= va_out_vc_i[vc];
          end
        end else if (va_grant_i[vc]) begin
          active_q[vc]       <= 1'b1;
          out_port_q[vc]     <= choice_now[vc].port;
          out_vc_q[vc]       <= va_out_vc_i[vc];
          active_route_q[vc] <= choice_now[vc].route;
        end

        // Held choices follow their positions
        if (popped) begin
          front_choice_q[vc]  <= second_choice_q[vc];
          second_choice_q[vc] <= '0;
        end else if (va_grant_i[vc]) begin
          front_choice_q[vc] <= '0;
        end

        if (pipe_valid_q && (pipe_vc_q == vc_t'(vc))) begin
          if (!pipe_position_q) begin
            if (!popped && !va_grant_i[vc]) begin
              front_choice_q[vc] <= choice_now[vc];
            end
          end else if (popped) begin
            front_choice_q[vc]       <= pipe_choice_q;
            front_choice_q[vc].route <= route_i;
          end else begin
            second_choice_q[vc]       <= pipe_choice_q;
            second_choice_q[vc].route <= route_i;
          end
        end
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
        if (!waiting || pop_onehot[vc]) begin
          age_q[vc] <= '0;
        end else if (age_q[vc] != AgeMax) begin
          age_q[vc] <= age_q[vc] + 1'b1;
        end
        aged_q[vc] <= age_q[vc] >= age_limit_i;
      end
    end
  end

  // Allocate to traverse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trav_valid_q     <= 1'b0;
      trav_port_q      <= PORT_N;
      trav_vc_q        <= '0;
      trav_first_q     <= 1'b0;
      trav_route_q     <= '0;
      capture_q        <= 1'b0;
      capture_reason_q <= EVENT_NONE;
      capture_vc_q     <= '0;
      capture_report_q <= 1'b0;
      credit_q         <= '0;
    end else begin
      trav_valid_q <= pop && !pop_drop;
      capture_q    <= pop && pop_drop && pop_first;
      credit_q     <= '{valid: pop, vc: pop_vc};
      if (pop) begin
        trav_port_q      <= pop_port;
        trav_vc_q        <= pop_out_vc;
        trav_first_q     <= pop_first;
        trav_route_q     <= pop_route;
        capture_reason_q <= pop_reason;
        capture_vc_q     <= pop_vc;
        capture_report_q <= pop_report;
      end
    end
  end

  // Traverse: a head leaving on a mesh port takes the next router's route
  always_comb begin
    trav_data = read_data.data;
    if (trav_first_q && (trav_port_q != PORT_L)) begin
      trav_data[RouteBits-1:0] = trav_route_q;
    end
  end

  assign trav_valid_o = trav_valid_q;
  assign trav_port_o = trav_port_q;
  assign trav_flit_o = '{
          vc: trav_vc_q,
          head: read_data.head,
          tail: read_data.tail,
          data: trav_data
      };

  assign credit_o = credit_q;
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_occupancy
    assign occupancy_o[vc] = count_q[vc];
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> (free_count_q != '0))
  else $error("lny_in %0d: flit arrived with no free slot", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> (int'(arrive_vc) < VcCount))
  else $error("lny_in %0d: flit on VC %0d", InPort, arrive_vc);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (arrive && !vc_is_sched(
      arrive_vc
  )) |-> (in_flit_i.head || open_q[arrive_vc]))
  else $error("lny_in %0d: body flit outside a packet on VC %0d", InPort, arrive_vc);

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> pick_valid_i)
  else $error("lny_in %0d: grant without a pick", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_i |-> (count_q[pick_vc_i] != '0))
  else $error("lny_in %0d: pick of an empty VC", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_i && req_spec_o[pick_vc_i]) |-> va_grant_i[pick_vc_i])
  else $error("lny_in %0d: speculative grant without a VC", InPort);

`ifndef SYNTHESIS
  // Free list model: every slot is either free or held by one VC
  logic [BufferFlits-1:0] slot_used_q;
  int                     held_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
    end else begin
      if (pop) slot_used_q[freed_slot] <= 1'b0;
      if (arrive) slot_used_q[arrive_slot] <= 1'b1;
    end
  end

  always_comb begin
    held_total = int'(free_count_q);
    for (int vc = 0; vc < VcCount; vc++) held_total += int'(count_q[vc]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) held_total == BufferFlits)
  else $error("lny_in %0d: free %0d plus held slots is %0d", InPort, free_count_q, held_total);

  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> !slot_used_q[arrive_slot])
  else $error("lny_in %0d: slot %0d handed out twice", InPort, arrive_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> slot_used_q[freed_slot])
  else $error("lny_in %0d: freed slot %0d was not held", InPort, freed_slot);
`endif

endmodule
