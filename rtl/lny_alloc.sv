// Allocation: output VC state, credits and the switch allocator
//
// We keep per output and VC whether a packet holds the VC and how many flits
// sit in the downstream buffer, plus each mesh output's use of the shared
// pool. The inputs check their requests against flags registered in the
// previous cycle, which output VCs are free and which have a credit. Those
// flags are worked out from the next counts without this cycle's grant, so
// they assume that a VC or credit that could be taken now has been taken.
// The counts themselves stay exact and take the grant one cycle late.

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
    input port_set_t [PortCount-1:0][VcCount-1:0] req_port_i,
    input vc_t [PortCount-1:0][VcCount-1:0] req_out_vc_i,
    input logic [PortCount-1:0][VcCount-1:0] req_last_i,
    input logic [PortCount-1:0][VcCount-1:0] req_drop_i,
    input logic [PortCount-1:0][VcCount-1:0] req_aged_i,

    // Results per input
    output logic [PortCount-1:0]              pick_valid_o,
    output logic [PortCount-1:0][VcCount-1:0] pick_o,
    output logic [PortCount-1:0]              grant_o,

    // Flags of the next cycle for the inputs' requests, and the outputs that
    // requests may name in this cycle
    output logic [PortCount-1:0][VcCount-1:0] ready_next_o,
    output logic [PortCount-1:0][VcCount-1:0] credit_next_o,
    output logic [PortCount-1:0]              request_open_o,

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

  // Exact output state, and the same with the previous cycle's sends counted
  grid_t                                      busy_q;
  occupancy_t    [PortCount-1:0][VcCount-1:0] occupied_q;
  occupancy_t    [MeshPorts-1:0]              shared_q;
  logic          [MeshPorts-1:0]              reload_q;
  logic          [MeshPorts-1:0]              down_q;
  vc_occupancy_t [MeshPorts-1:0]              reload_occupancy_q;
  occupancy_t    [MeshPorts-1:0]              reload_shared;
  occupancy_t    [PortCount-1:0][VcCount-1:0] base_occupied;
  occupancy_t    [MeshPorts-1:0]              base_shared;
  grid_t                                      busy;
  grid_t                                      below_q;
  occupancy_t    [PortCount-1:0][VcCount-1:0] occupied_next;
  occupancy_t    [MeshPorts-1:0]              shared_next;

  // Flags for the next cycle, and as registered
  grid_t                                      below_next;
  grid_t                                      two_below_next;
  logic          [MeshPorts-1:0]              shared_below_next;
  logic          [MeshPorts-1:0]              shared_two_below_next;
  logic          [PortCount-1:0]              asked;
  grid_t                                      taking;
  grid_t                                      credit_next;
  grid_t                                      ready_next;
  logic          [MeshPorts-1:0]              shared_ok_next;
  grid_t                                      credit_q;
  grid_t                                      ready_q;
  logic          [MeshPorts-1:0]              shared_ok_q;

  // Requests
  logic          [PortCount-1:0]              out_open;
  logic          [PortCount-1:0]              out_ready_q;
  logic          [PortCount-1:0]              request_open;
  vc_set_t       [PortCount-1:0][VcCount-1:0] send_vc;
  logic          [PortCount-1:0]              pick_take;
  logic          [PortCount-1:0][VcCount-1:0] sa_request;
  logic          [PortCount-1:0][VcCount-1:0] sa_nonspec;

  // Sends: picks of this cycle, and the grants of the previous one
  logic          [PortCount-1:0]              pick_drop;
  logic          [PortCount-1:0]              pick_last;
  port_set_t     [PortCount-1:0]              pick_port;
  logic          [PortCount-1:0][VcCount-1:0] pick_out_vc;
  logic          [PortCount-1:0]              send_q;
  grid_t         [PortCount-1:0]              target;
  grid_t         [PortCount-1:0]              target_q;
  grid_t         [PortCount-1:0]              ending_q;
  logic          [PortCount-1:0]              send;
  grid_t                                      granted;
  grid_t                                      sent;
  grid_t                                      ended;
  grid_t                                      took;
  logic          [PortCount-1:0]              take_q;
  grid_t                                      returned;

  // Exact counts for the assertions and the level summary
  occupancy_t    [PortCount-1:0][VcCount-1:0] occupied;
  occupancy_t    [MeshPorts-1:0]              shared;
  grid_t                                      exact_credit;

  // Outputs that best-effort flits may take. The requests see last cycle's
  // out_ready_i, to keep it out of the input arbiters, and the output
  // arbiters mask with this cycle's. The scheduled mask comes from flops, so
  // the requests take this cycle's. Last cycle's would hold a demoted flit
  // back a second cycle after every bypass to its output.
  assign out_open = out_ready_i & ~sched_out_mask_i;
  assign request_open = out_ready_q & ~sched_out_mask_i;
  assign request_open_o = request_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ready_q <= '0;
    end else begin
      out_ready_q <= out_ready_i;
    end
  end

  // Requests come complete from the inputs, which checked them against the
  // flags registered there
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_request
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      assign sa_request[in_port][vc] = req_valid_i[in_port][vc] || req_drop_i[in_port][vc];
      assign sa_nonspec[in_port][vc] = req_drop_i[in_port][vc] ||
          (req_valid_i[in_port][vc] && !req_spec_i[in_port][vc]);
      for (genvar other = 0; other < VcCount; other++) begin : g_send_vc
        assign send_vc[in_port][vc][other] = req_out_vc_i[in_port][vc] == vc_t'(other);
      end
    end
  end

  // VC allocation rides on the switch allocator. A head names one output
  // VC, and the output arbiter of that port grants the VC with the port, so
  // no head holds a VC before it has left and two heads never take one VC
  // in one cycle. A one-flit packet never holds a VC.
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
      .pick_valid_o(pick_valid_o),
      .pick_o      (pick_o),
      .success_o   (grant_o)
  );

  // Fields of each input's pick, selected while the output arbiters run
  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      pick_drop[in_port]   = 1'b0;
      pick_take[in_port]   = 1'b0;
      pick_last[in_port]   = 1'b0;
      pick_port[in_port]   = '0;
      pick_out_vc[in_port] = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        pick_drop[in_port] |= pick_o[in_port][vc] && req_drop_i[in_port][vc];
        pick_take[in_port] |= pick_o[in_port][vc] && req_spec_i[in_port][vc] &&
            !req_last_i[in_port][vc];
        pick_last[in_port] |= pick_o[in_port][vc] && req_last_i[in_port][vc];
        pick_port[in_port] |= pick_o[in_port][vc] ? req_port_i[in_port][vc] : '0;
        pick_out_vc[in_port] |= pick_o[in_port][vc] ? send_vc[in_port][vc] : '0;
      end
    end
  end

  // A grant that sends a flit goes into one flop per input, beside the
  // output VC that the pick would send on and whether it starts a packet
  // that holds the VC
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
      take_q   <= '0;
    end else begin
      send_q   <= grant_o & ~pick_drop;
      target_q <= target;
      take_q   <= pick_take;
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        ending_q[in_port] <= pick_last[in_port] ? target[in_port] : grid_t'(0);
      end
    end
  end

  // Sends granted in the previous cycle, at most one per output
  always_comb begin
    sent  = '0;
    ended = '0;
    took  = '0;
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      sent |= send_q[in_port] ? target_q[in_port] : grid_t'(0);
      ended |= send_q[in_port] ? ending_q[in_port] : grid_t'(0);
      took |= (send_q[in_port] && take_q[in_port]) ? target_q[in_port] : grid_t'(0);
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

  // Output VC ownership: taken with the head of a packet longer than one
  // flit, free once the packet's last flit has been granted. Both count
  // from the cycle after the grant.
  assign busy = (busy_q | took) & ~ended;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy;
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

  // Limit compares on the next counts, which lack this cycle's send. A
  // reservation write reaches them one cycle later.
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        occupancy_t limit;
        limit = (port == int'(PORT_L)) ? EjectDepth : reservation_i[vc];
        below_next[port][vc] = occupied_next[port][vc] < limit;
        two_below_next[port][vc] = (limit != '0) && (occupied_next[port][vc] < limit - 1'b1);
      end
    end
    for (int port = 0; port < MeshPorts; port++) begin
      shared_below_next[port] = shared_next[port] < shared_size_i;
      shared_two_below_next[port] = (shared_size_i != '0) &&
          (shared_next[port] < shared_size_i - 1'b1);
    end
  end

  // Flags for the next cycle. A VC could send in this cycle only if its
  // credit flag is set and some request names its output, and then we
  // count one more flit. A VC could be taken only by a head that its input
  // picked, and then we count it held. Either guess costs at most one cycle
  // and only when the last credit or the VC itself is contested.
  always_comb begin
    asked = '0;
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        asked |= req_valid_i[in_port][vc] ? req_port_i[in_port][vc] : '0;
      end
    end

    taking = '0;
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      taking |= pick_take[in_port] ? target[in_port] : grid_t'(0);
    end

    for (int port = 0; port < MeshPorts; port++) begin
      shared_ok_next[port] = (shared_ok_q[port] && asked[port]) ? shared_two_below_next[port] :
          shared_below_next[port];
    end

    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        credit_next[port][vc] = (credit_q[port][vc] && asked[port]) ?
            two_below_next[port][vc] : below_next[port][vc];
      end
    end
    for (int port = 0; port < MeshPorts; port++) begin
      credit_next[port] |= {VcCount{shared_ok_next[port]}};
    end

    ready_next = credit_next & ~busy & ~taking;
  end

  assign ready_next_o  = ready_next;
  assign credit_next_o = credit_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q    <= '1;
      ready_q     <= '1;
      shared_ok_q <= '1;
    end else begin
      credit_q    <= credit_next;
      ready_q     <= ready_next;
      shared_ok_q <= shared_ok_next;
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
      occupied_q <= '0;
      shared_q   <= '0;
      below_q    <= '1;
    end else begin
      occupied_q <= occupied_next;
      shared_q   <= shared_next;
      below_q    <= below_next;
    end
  end

  // Summary for the input stage: the flags of the next cycle, and credit
  // levels from the counts held now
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
          space = (port == int'(PORT_L)) ? 0 : int'(shared_size_i) - int'(shared_q[port]);
          for (int index = 0; index < AdaptiveVcs; index++) begin
            vc_t vc;
            vc = vc_adaptive(msg_class, index);
            any_free |= ready_next[port][vc];
            if (port == int'(PORT_L)) begin
              space += int'(EjectDepth) - int'(occupied_q[port][vc]);
            end else if (occupied_q[port][vc] < reservation_i[vc]) begin
              space += int'(reservation_i[vc]) - int'(occupied_q[port][vc]);
            end
          end
          adaptive_free_o[class_index][port] <= any_free;
          escape_free_o[class_index][port] <= ready_next[port][vc_escape(msg_class)];
          level_o[class_index][port] <= (space > LevelMax) ? level_t'(LevelMax) :
              (space < 0) ? '0 : level_t'(space);
        end
      end
    end
  end

  // Exact counts of this cycle, read only by the assertions
  function automatic logic credit_at(grid_t credit, port_set_t ports, vc_t vc);
    logic found;
    found = 1'b0;
    for (int port = 0; port < PortCount; port++) found |= ports[port] && credit[port][vc];
    return found;
  endfunction

  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        occupancy_t limit;
        limit = (port == int'(PORT_L)) ? EjectDepth : reservation_i[vc];
        occupied[port][vc] = base_occupied[port][vc] + occupancy_t'(sent[port][vc]);
        exact_credit[port][vc] = occupied[port][vc] < limit;
      end
    end
    for (int port = 0; port < MeshPorts; port++) begin
      logic grown;
      grown = 1'b0;
      for (int vc = 0; vc < VcCount; vc++) grown |= sent[port][vc] && !below_q[port][vc];
      shared[port] = base_shared[port] + occupancy_t'(grown);
      for (int vc = 0; vc < VcCount; vc++) begin
        exact_credit[port][vc] |= shared[port] < shared_size_i;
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
        send[port] |-> ((granted[port] & ~exact_credit[port]) == '0))
    else $error("lny_alloc: flit sent to output %0d without a credit", port);

    // The registered flags may only understate what the exact state allows.
    // They take the reservations and the pool size a cycle late, so they may
    // overstate it in a cycle in which either has just changed, which is the
    // two cycles after a reservation write. No flit is in flight then, and
    // the send check above holds in every cycle.
    assert property (@(posedge clk_i) disable iff (!rst_ni || reload_q != '0) $stable(
        reservation_i
    ) && $stable(
        shared_size_i
    ) |-> (credit_q[port] & ~exact_credit[port]) == '0)
    else $error("lny_alloc: credit flag of output %0d set without a credit", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_q[port] & busy[port]) == '0)
    else $error("lny_alloc: free flag of output %0d set for a held VC", port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & sched_in_mask_i) == '0)
  else $error("lny_alloc: best-effort grant from an input held for a scheduled flit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (send & sched_out_mask_i) == '0)
  else $error("lny_alloc: best-effort flit sent to an output held for a scheduled flit");

  // A VC is taken only while free, or again by the input whose packet
  // released it in the cycle before
  assert property (@(posedge clk_i) disable iff (!rst_ni) (took & busy_q) == '0)
  else $error("lny_alloc: output VC taken while another packet holds it");

  // Every request is checked against the flags
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_check_request
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          req_valid_i[in_port][vc] |-> ((req_port_i[in_port][vc] & request_open) != '0) &&
          credit_at(
          credit_q, req_port_i[in_port][vc], req_out_vc_i[in_port][vc]
      ))
      else
        $error(
            "lny_alloc: request of input %0d VC %0d without an open output and credit", in_port, vc
        );
    end
  end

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
