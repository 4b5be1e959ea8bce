// Allocation: output VC state, credits and the two allocators
//
// We track per output and VC whether the VC is held by a packet and how many
// flits are in the downstream buffer, plus each mesh output's use of the
// shared pool. Heads pick their output VC here. lny_sw_alloc picks one VC per
// input, and the picked heads go to lny_vc_alloc beside the output arbiters.
// The switch grant only goes into flops, and the sends it made are counted
// one cycle later, so the state seen here adds the previous cycle's sends on
// top of the registers. A summary of free VCs and credit levels is
// registered for the next cycle's input stage.

module lny_alloc
  import lny_pkg::*;
#(
    localparam int LevelBits  = 4,
    localparam int ClassCount = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input occupancy_t [VcCount-1:0] reservation_i,
    input occupancy_t               shared_size_i,

    // Outputs
    input logic          [PortCount-1:0] out_ready_i,
    input credit_t       [PortCount-1:0] credit_i,
    input logic          [MeshPorts-1:0] reload_i,
    input vc_occupancy_t [MeshPorts-1:0] reload_occupancy_i,
    input logic          [MeshPorts-1:0] link_down_i,

    // Inputs and outputs taken by scheduled flits this cycle
    input logic [PortCount-1:0] sched_in_mask_i,
    input logic [PortCount-1:0] sched_out_mask_i,

    // Requests per input VC
    input logic [PortCount-1:0][VcCount-1:0] req_valid_i,
    input logic [PortCount-1:0][VcCount-1:0] req_spec_i,
    input logic [PortCount-1:0][VcCount-1:0] req_escape_i,
    input port_set_t [PortCount-1:0][VcCount-1:0] req_port_i,
    input vc_t [PortCount-1:0][VcCount-1:0] req_out_vc_i,
    input logic [PortCount-1:0][VcCount-1:0] req_last_i,
    input logic [PortCount-1:0][VcCount-1:0] req_drop_i,
    input logic [PortCount-1:0][VcCount-1:0] req_aged_i,

    // Results per input
    output logic [PortCount-1:0]              pick_valid_o,
    output logic [PortCount-1:0][VcCount-1:0] pick_o,
    output logic [PortCount-1:0]              grant_o,
    output logic [PortCount-1:0][VcCount-1:0] va_grant_o,
    output vc_t  [PortCount-1:0][VcCount-1:0] va_out_vc_o,

    // Summary for the input stage
    output logic [ClassCount-1:0][PortCount-1:0]                adaptive_free_o,
    output logic [ClassCount-1:0][PortCount-1:0]                escape_free_o,
    output logic [ClassCount-1:0][PortCount-1:0][LevelBits-1:0] level_o
);

  localparam int LevelMax = (1 << LevelBits) - 1;
  localparam occupancy_t EjectDepth = occupancy_t'(NiEjectDepth);
  localparam vc_t VcLimit = vc_t'(VcCount);

  typedef logic [VcCount-1:0] vc_set_t;
  typedef logic [PortCount-1:0][VcCount-1:0] grid_t;
  typedef logic [LevelBits-1:0] level_t;

  // Output state, and the same with the previous cycle's sends counted
  logic          [PortCount-1:0][  VcCount-1:0] busy_q;
  occupancy_t    [PortCount-1:0][  VcCount-1:0] occupied_q;
  occupancy_t    [MeshPorts-1:0]                shared_q;
  logic          [MeshPorts-1:0]                reload_q;
  logic          [MeshPorts-1:0]                down_q;
  vc_occupancy_t [MeshPorts-1:0]                reload_occupancy_q;
  occupancy_t    [MeshPorts-1:0]                reload_shared;
  occupancy_t    [PortCount-1:0][  VcCount-1:0] base_occupied;
  occupancy_t    [MeshPorts-1:0]                base_shared;
  logic          [PortCount-1:0][  VcCount-1:0] busy;
  occupancy_t    [PortCount-1:0][  VcCount-1:0] occupied;
  occupancy_t    [MeshPorts-1:0]                shared;
  occupancy_t    [PortCount-1:0][  VcCount-1:0] occupied_next;
  occupancy_t    [MeshPorts-1:0]                shared_next;
  logic          [PortCount-1:0][  VcCount-1:0] below_q;
  grid_t                                        below_next;
  grid_t                                        two_below_next;
  logic          [MeshPorts-1:0]                shared_below_q;
  logic          [MeshPorts-1:0]                shared_two_below_q;
  grid_t                                        filled;
  logic          [MeshPorts-1:0]                grown;
  logic          [PortCount-1:0][  VcCount-1:0] credit_ok;
  logic          [PortCount-1:0][  VcCount-1:0] vc_ready;
  logic          [PortCount-1:0][ClassCount-1:0] adaptive_ready;
  logic          [PortCount-1:0]                out_open;
  logic          [PortCount-1:0]                out_ready_q;
  logic          [PortCount-1:0]                request_open;

  // Head targets
  vc_t           [PortCount-1:0][  VcCount-1:0] target_vc;
  logic          [PortCount-1:0][  VcCount-1:0] target_ok;
  logic          [PortCount-1:0][  VcCount-1:0] va_request;
  vc_set_t       [PortCount-1:0][  VcCount-1:0] send_vc;
  grid_t         [PortCount-1:0][  VcCount-1:0] va_target;
  grid_t         [PortCount-1:0]                va_pick;
  logic          [PortCount-1:0]                va_aged;
  logic          [PortCount-1:0]                va_won;
  grid_t                                        va_taken;
  logic          [PortCount-1:0][  VcCount-1:0] sa_request;
  logic          [PortCount-1:0][  VcCount-1:0] sa_nonspec;

  // Sends: picks of this cycle, and the grants of the previous one
  logic          [PortCount-1:0]                pick_drop;
  logic          [PortCount-1:0]                pick_last;
  port_set_t     [PortCount-1:0]                pick_port;
  logic          [PortCount-1:0][  VcCount-1:0] pick_out_vc;
  logic          [PortCount-1:0]                send_q;
  grid_t         [PortCount-1:0]                target;
  grid_t         [PortCount-1:0]                target_q;
  grid_t         [PortCount-1:0]                ending_q;
  grid_t         [PortCount-1:0]                tight_q;
  logic          [PortCount-1:0][MeshPorts-1:0] beyond_q;
  logic          [PortCount-1:0]                send;
  logic          [PortCount-1:0][  VcCount-1:0] granted;
  logic          [PortCount-1:0][  VcCount-1:0] sent;
  logic          [PortCount-1:0][  VcCount-1:0] ended;
  logic          [PortCount-1:0][  VcCount-1:0] returned;

  // Credit check per output VC. The compares against the reservation are
  // registered for both cases, and the previous cycle's send only selects.
  for (genvar port = 0; port < PortCount; port++) begin : g_credit
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      logic room;

      assign room = below_q[port][vc] && !filled[port][vc];
      assign occupied[port][vc] = base_occupied[port][vc] + occupancy_t'(sent[port][vc]);
      assign busy[port][vc] = busy_q[port][vc] && !ended[port][vc];

      if (port == int'(PORT_L)) begin : g_local
        assign credit_ok[port][vc] = room;
      end else begin : g_mesh
        logic shared_room;
        assign shared_room = shared_below_q[port] && !(grown[port] && !shared_two_below_q[port]);
        assign credit_ok[port][vc] = room || shared_room;
      end
      assign vc_ready[port][vc] = !busy[port][vc] && credit_ok[port][vc];
    end

    // A send beyond the reservation took a shared slot
    if (port != int'(PORT_L)) begin : g_shared
      assign shared[port] = base_shared[port] + occupancy_t'(grown[port]);
    end
  end

  // Outputs that best-effort flits may take. The requests see last cycle's
  // out_ready_i, to keep it out of the input arbiters, and the output
  // arbiters mask with this cycle's. The scheduled mask comes from flops, so
  // the requests take this cycle's. Last cycle's would hold a demoted flit
  // back a second cycle after every bypass to its output.
  assign out_open = out_ready_i & ~sched_out_mask_i;
  assign request_open = out_ready_q & ~sched_out_mask_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ready_q <= '0;
    end else begin
      out_ready_q <= out_ready_i;
    end
  end

  // Whether any adaptive VC of a class is ready, per output, so that a
  // head's target test needs no priority pick of its VC
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      for (int class_index = 0; class_index < ClassCount; class_index++) begin
        adaptive_ready[port][class_index] = 1'b0;
        for (int index = 0; index < AdaptiveVcs; index++) begin
          adaptive_ready[port][class_index] |=
              vc_ready[port][vc_adaptive(msg_class_e'(class_index), index)];
        end
      end
    end
  end

  // Output VC each head asks for
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_target
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      localparam msg_class_e Class = vc_class(vc_t'(vc));
      localparam logic Sched = vc_is_sched(vc_t'(vc));

      logic port_ready;
      logic held_credit;

      always_comb begin
        vc_set_t ready;
        ready = '0;
        for (int port = 0; port < PortCount; port++) begin
          ready |= req_port_i[in_port][vc][port] ? vc_ready[port] : '0;
        end
        if (Sched) begin
          target_vc[in_port][vc] = VcSched;
        end else if (req_escape_i[in_port][vc]) begin
          target_vc[in_port][vc] = vc_escape(Class);
        end else begin
          target_vc[in_port][vc] = vc_adaptive(Class, 0);
          for (int index = AdaptiveVcs - 1; index >= 0; index--) begin
            if (ready[vc_adaptive(Class, index)])
              target_vc[in_port][vc] = vc_adaptive(Class, index);
          end
        end
      end

      always_comb begin
        target_ok[in_port][vc] = 1'b0;
        for (int port = 0; port < PortCount; port++) begin
          logic port_ok;
          if (Sched) begin
            port_ok = vc_ready[port][VcSched];
          end else if (req_escape_i[in_port][vc]) begin
            port_ok = vc_ready[port][vc_escape(Class)];
          end else begin
            port_ok = adaptive_ready[port][Class];
          end
          target_ok[in_port][vc] |= req_port_i[in_port][vc][port] && port_ok;
        end
      end

      assign va_request[in_port][vc] = req_valid_i[in_port][vc] && req_spec_i[in_port][vc] &&
          target_ok[in_port][vc];
      assign sa_nonspec[in_port][vc] = req_drop_i[in_port][vc] ||
          (req_valid_i[in_port][vc] && !req_spec_i[in_port][vc]);
      assign port_ready = (req_port_i[in_port][vc] & request_open) != '0;

      always_comb begin
        held_credit = 1'b0;
        for (int port = 0; port < PortCount; port++) begin
          for (int out_vc = 0; out_vc < VcCount; out_vc++) begin
            held_credit |= req_port_i[in_port][vc][port] &&
                (req_out_vc_i[in_port][vc] == vc_t'(out_vc)) && credit_ok[port][out_vc];
          end
        end
      end
      assign sa_request[in_port][vc] = req_drop_i[in_port][vc] ||
          (req_valid_i[in_port][vc] && port_ready &&
          (req_spec_i[in_port][vc] ? target_ok[in_port][vc] : held_credit));
    end
  end

  assign va_out_vc_o = target_vc;

  // Output VC each request would send on, one-hot
  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        for (int other = 0; other < VcCount; other++) begin
          send_vc[in_port][vc][other] = (req_spec_i[in_port][vc] ? target_vc[in_port][vc] :
              req_out_vc_i[in_port][vc]) == vc_t'(other);
        end
      end
    end
  end

  // VC allocation for the head each input picked, beside the output arbiters.
  // The output VC of every head is laid out before the pick, which then only
  // selects.
  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        for (int port = 0; port < PortCount; port++) begin
          va_target[in_port][vc][port] = (va_request[in_port][vc] && req_port_i[in_port][vc][port]) ?
              send_vc[in_port][vc] : '0;
        end
      end
    end
  end

  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      va_pick[in_port] = '0;
      va_aged[in_port] = 1'b0;
      for (int vc = 0; vc < VcCount; vc++) begin
        va_pick[in_port] |= pick_o[in_port][vc] ? va_target[in_port][vc] : grid_t'(0);
        va_aged[in_port] |= pick_o[in_port][vc] && req_aged_i[in_port][vc];
      end
    end
  end

  lny_vc_alloc u_vc_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(va_pick),
      .aged_i   (va_aged),
      .grant_o  (va_won),
      .taken_o  (va_taken)
  );

  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_va_grant
    assign va_grant_o[in_port] = (pick_o[in_port] & va_request[in_port]) &
        {VcCount{va_won[in_port]}};
  end

  lny_sw_alloc u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (sa_request),
      .out_open_i  (out_open),
      .in_block_i  (sched_in_mask_i),
      .nonspec_i   (sa_nonspec),
      .drop_i      (req_drop_i),
      .aged_i      (req_aged_i),
      .port_i      (req_port_i),
      .va_won_i    (va_won),
      .pick_valid_o(pick_valid_o),
      .pick_o      (pick_o),
      .success_o   (grant_o)
  );

  // Fields of each input's pick, selected while the output arbiters run
  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      pick_drop[in_port]   = 1'b0;
      pick_last[in_port]   = 1'b0;
      pick_port[in_port]   = '0;
      pick_out_vc[in_port] = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        pick_drop[in_port] |= pick_o[in_port][vc] && req_drop_i[in_port][vc];
        pick_last[in_port] |= pick_o[in_port][vc] && req_last_i[in_port][vc];
        pick_port[in_port] |= pick_o[in_port][vc] ? req_port_i[in_port][vc] : '0;
        pick_out_vc[in_port] |= pick_o[in_port][vc] ? send_vc[in_port][vc] : '0;
      end
    end
  end

  // A grant that sends a flit goes into one flop per input. It differs from
  // the grant flops in lny_in by the drops, so synthesis keeps it apart and
  // its fan-out stays here. Beside it we register the output VC each pick
  // would send on, and whether that send would use the last reserved slot or
  // a shared one, so the next cycle only ANDs in the send.
  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      for (int port = 0; port < PortCount; port++) begin
        target[in_port][port] = (pick_port[in_port][port] && !pick_drop[in_port]) ?
            pick_out_vc[in_port] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q   <= '0;
      target_q <= '0;
      ending_q <= '0;
      tight_q  <= '0;
      beyond_q <= '0;
    end else begin
      send_q   <= grant_o & ~pick_drop;
      target_q <= target;
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        ending_q[in_port] <= pick_last[in_port] ? target[in_port] : grid_t'(0);
        tight_q[in_port]  <= target[in_port] & ~two_below_next;
        for (int port = 0; port < MeshPorts; port++) begin
          beyond_q[in_port][port] <= (target[in_port][port] & ~below_next[port]) != '0;
        end
      end
    end
  end

  // Sends granted in the previous cycle, at most one per output
  always_comb begin
    sent   = '0;
    ended  = '0;
    filled = '0;
    grown  = '0;
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      sent |= send_q[in_port] ? target_q[in_port] : grid_t'(0);
      ended |= send_q[in_port] ? ending_q[in_port] : grid_t'(0);
      filled |= send_q[in_port] ? tight_q[in_port] : grid_t'(0);
      grown |= send_q[in_port] ? beyond_q[in_port] : '0;
    end
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        returned[port][vc] = credit_i[port].valid && (credit_i[port].vc == vc_t'(vc));
      end
    end
  end

  // Grants of this cycle, for the assertions
  always_comb begin
    send    = '0;
    granted = '0;
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        if (grant_o[in_port] && !pick_drop[in_port] && pick_port[in_port][out_port]) begin
          send[out_port] = 1'b1;
          granted[out_port] |= pick_out_vc[in_port];
        end
      end
    end
  end

  // Output VC ownership: taken by a VC grant, free once the packet's last
  // flit has been granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy | va_taken;
    end
  end

  // Credits and shared pool. At most one flit is sent and one credit
  // returned per output and cycle, so the pool moves by one at most.
  // A reload is registered and replaces the counts one cycle late, and the
  // credits of that cycle count against the reloaded values. This keeps the
  // late reload port off the pool sum. No flit is sent in either cycle,
  // because the link is not ready while it reloads.
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      base_occupied[port] = occupied_q[port];
    end
    for (int port = 0; port < MeshPorts; port++) begin
      reload_shared[port] = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        if (reload_occupancy_q[port][vc] > reservation_i[vc]) begin
          reload_shared[port] += reload_occupancy_q[port][vc] - reservation_i[vc];
        end
      end
      base_shared[port] = shared_q[port];
      if (reload_q[port]) begin
        base_occupied[port] = reload_occupancy_q[port];
        base_shared[port]   = reload_shared[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        occupied_next[port][vc] = base_occupied[port][vc];
        if (sent[port][vc] && !returned[port][vc]) begin
          occupied_next[port][vc] = base_occupied[port][vc] + 1'b1;
        end else if (returned[port][vc] && !sent[port][vc]) begin
          occupied_next[port][vc] = base_occupied[port][vc] - 1'b1;
        end
      end
    end

    for (int port = 0; port < MeshPorts; port++) begin
      logic grow;
      logic shrink;
      grow   = 1'b0;
      shrink = 1'b0;
      for (int vc = 0; vc < VcCount; vc++) begin
        grow |= sent[port][vc] && !returned[port][vc] && !below_q[port][vc];
        shrink |= returned[port][vc] && !sent[port][vc] &&
            (base_occupied[port][vc] > reservation_i[vc]);
      end
      shared_next[port] = base_shared[port];
      if (grow && !shrink) begin
        shared_next[port] = base_shared[port] + 1'b1;
      end else if (shrink && !grow) begin
        shared_next[port] = base_shared[port] - 1'b1;
      end

      // A link that is down discards what it is sent and gives the credits
      // of its replay buffer up for lost, so we count nothing on it. The
      // reload sets the counts again when it comes back up.
      if (down_q[port]) begin
        occupied_next[port] = '0;
        shared_next[port]   = '0;
      end
    end
  end

  // The limit compares are taken on the next values, so a reservation write
  // reaches them one cycle later
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        occupancy_t limit;
        limit = (port == int'(PORT_L)) ? EjectDepth : reservation_i[vc];
        below_next[port][vc] = occupied_next[port][vc] < limit;
        two_below_next[port][vc] = (limit != '0) && (occupied_next[port][vc] < limit - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q           <= '0;
      reload_occupancy_q <= '0;
      down_q             <= '0;
    end else begin
      reload_q <= reload_i;
      down_q   <= link_down_i;
      for (int port = 0; port < MeshPorts; port++) begin
        if (reload_i[port]) reload_occupancy_q[port] <= reload_occupancy_i[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q         <= '0;
      shared_q           <= '0;
      below_q            <= '1;
      shared_below_q     <= '1;
      shared_two_below_q <= '1;
    end else begin
      occupied_q <= occupied_next;
      shared_q   <= shared_next;
      below_q    <= below_next;
      for (int port = 0; port < MeshPorts; port++) begin
        shared_below_q[port] <= shared_next[port] < shared_size_i;
        shared_two_below_q[port] <= (shared_size_i != '0) &&
            (shared_next[port] < shared_size_i - 1'b1);
      end
    end
  end

  // Summary for the next input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adaptive_free_o <= '0;
      escape_free_o   <= '0;
      level_o         <= '0;
    end else begin
      for (int class_index = 0; class_index < ClassCount; class_index++) begin
        msg_class_e msg_class;
        msg_class = msg_class_e'(class_index);
        for (int port = 0; port < PortCount; port++) begin
          int   space;
          logic any_free;
          any_free = 1'b0;
          space = (port == int'(PORT_L)) ? 0 : int'(shared_size_i) - int'(shared[port]);
          for (int index = 0; index < AdaptiveVcs; index++) begin
            vc_t vc;
            vc = vc_adaptive(msg_class, index);
            any_free |= vc_ready[port][vc];
            if (port == int'(PORT_L)) begin
              space += int'(EjectDepth) - int'(occupied[port][vc]);
            end else if (occupied[port][vc] < reservation_i[vc]) begin
              space += int'(reservation_i[vc]) - int'(occupied[port][vc]);
            end
          end
          adaptive_free_o[class_index][port] <= any_free;
          escape_free_o[class_index][port] <= vc_ready[port][vc_escape(msg_class)];
          level_o[class_index][port] <= (space > LevelMax) ? level_t'(LevelMax) :
              (space < 0) ? '0 : level_t'(space);
        end
      end
    end
  end

  // Assertions
  for (genvar port = 0; port < PortCount; port++) begin : g_check
    logic counted;

    if (port < MeshPorts) begin : g_mesh
      assign counted = !down_q[port];
    end else begin : g_local
      assign counted = 1'b1;
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (credit_i[port].valid && counted) |->
        ((credit_i[port].vc < VcLimit) && (occupied[port][credit_i[port].vc] != '0)))
    else $error("lny_alloc: credit for empty VC %0d at output %0d", credit_i[port].vc, port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send[port] |-> ((granted[port] & ~credit_ok[port]) == '0))
    else $error("lny_alloc: flit sent to output %0d without a credit", port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & sched_in_mask_i) == '0)
  else $error("lny_alloc: best-effort grant from an input held for a scheduled flit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (send & sched_out_mask_i) == '0)
  else $error("lny_alloc: best-effort flit sent to an output held for a scheduled flit");

  // The shared pool moves by one at most, which needs one send per output
  for (genvar port = 0; port < PortCount; port++) begin : g_check_send
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sent[port]))
    else $error("lny_alloc: two VCs sent on output %0d", port);
  end

  for (genvar port = 0; port < MeshPorts; port++) begin : g_check_reload
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (reload_i[port] || reload_q[port]) |-> (sent[port] == '0))
    else $error("lny_alloc: flit sent to output %0d while its credits reload", port);
  end

  for (genvar port = 0; port < MeshPorts; port++) begin : g_check_mesh
    assert property (@(posedge clk_i) disable iff (!rst_ni) shared_q[port] <= shared_size_i)
    else $error("lny_alloc: shared pool of output %0d over its size", port);
  end

endmodule
