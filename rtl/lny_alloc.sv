// Allocation: output VC state, credits and the two allocators
//
// We track per output and VC whether the VC is held by a packet and how many
// flits are in the downstream buffer, plus each mesh output's use of the
// shared pool. Heads pick their output VC here from the current state and go
// to lny_vc_alloc, while lny_sw_alloc runs in parallel. A summary of free VCs
// and credit levels is registered for the next cycle's input stage.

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

    // Inputs and outputs taken by scheduled flits this cycle
    input logic [PortCount-1:0] sched_in_mask_i,
    input logic [PortCount-1:0] sched_out_mask_i,

    // Requests per input VC
    input logic  [PortCount-1:0][VcCount-1:0] req_valid_i,
    input logic  [PortCount-1:0][VcCount-1:0] req_spec_i,
    input logic  [PortCount-1:0][VcCount-1:0] req_escape_i,
    input port_e [PortCount-1:0][VcCount-1:0] req_port_i,
    input vc_t   [PortCount-1:0][VcCount-1:0] req_out_vc_i,
    input logic  [PortCount-1:0][VcCount-1:0] req_last_i,
    input logic  [PortCount-1:0][VcCount-1:0] req_drop_i,
    input logic  [PortCount-1:0][VcCount-1:0] req_aged_i,

    // Results per input
    output logic [PortCount-1:0]              pick_valid_o,
    output vc_t  [PortCount-1:0]              pick_vc_o,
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
  localparam port_e PortLimit = port_e'(PortCount);

  typedef logic [VcCount-1:0] vc_set_t;
  typedef logic [LevelBits-1:0] level_t;

  // Output state
  logic       [PortCount-1:0][VcCount-1:0] busy_q;
  occupancy_t [PortCount-1:0][VcCount-1:0] occupied_q;
  occupancy_t [MeshPorts-1:0]              shared_q;
  logic       [PortCount-1:0][VcCount-1:0] credit_ok;
  logic       [PortCount-1:0][VcCount-1:0] vc_ready;
  logic       [PortCount-1:0]              out_open;

  // Head targets
  vc_t        [PortCount-1:0][VcCount-1:0] target_vc;
  logic       [PortCount-1:0][VcCount-1:0] target_ok;
  logic       [PortCount-1:0][VcCount-1:0] va_request;
  logic       [PortCount-1:0][VcCount-1:0] sa_request;
  logic       [PortCount-1:0][VcCount-1:0] sa_nonspec;

  // Sends
  logic       [PortCount-1:0]              pick_drop;
  port_e      [PortCount-1:0]              pick_port;
  logic       [PortCount-1:0][VcCount-1:0] pick_out_vc;
  logic       [PortCount-1:0]              send;
  logic       [PortCount-1:0][VcCount-1:0] sent;
  logic       [PortCount-1:0][VcCount-1:0] returned;

  // Credit check per output VC
  for (genvar port = 0; port < PortCount; port++) begin : g_credit
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      if (port == int'(PORT_L)) begin : g_local
        assign credit_ok[port][vc] = occupied_q[port][vc] < EjectDepth;
      end else begin : g_mesh
        assign credit_ok[port][vc] = (occupied_q[port][vc] < reservation_i[vc]) ||
            (shared_q[port] < shared_size_i);
      end
      assign vc_ready[port][vc] = !busy_q[port][vc] && credit_ok[port][vc];
    end
  end

  // Outputs that best-effort flits may take
  assign out_open = out_ready_i & ~sched_out_mask_i;

  // Output VC each head asks for
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_target
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      localparam msg_class_e Class = vc_class(vc_t'(vc));
      localparam logic Sched = vc_is_sched(vc_t'(vc));

      logic port_ready;
      logic held_credit;

      always_comb begin
        vc_set_t ready;
        ready = (req_port_i[in_port][vc] < PortLimit) ? vc_ready[req_port_i[in_port][vc]] : '0;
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
        target_ok[in_port][vc] = ready[target_vc[in_port][vc]];
      end

      assign va_request[in_port][vc] = req_valid_i[in_port][vc] && req_spec_i[in_port][vc] &&
          target_ok[in_port][vc];
      assign sa_nonspec[in_port][vc] = req_drop_i[in_port][vc] ||
          (req_valid_i[in_port][vc] && !req_spec_i[in_port][vc]);
      assign port_ready = (req_port_i[in_port][vc] < PortLimit) ?
          out_open[req_port_i[in_port][vc]] : 1'b0;
      assign held_credit = (req_port_i[in_port][vc] < PortLimit) ?
          ((req_out_vc_i[in_port][vc] < VcLimit) ?
          credit_ok[req_port_i[in_port][vc]][req_out_vc_i[in_port][vc]] : 1'b0) : 1'b0;
      assign sa_request[in_port][vc] = !sched_in_mask_i[in_port] && (req_drop_i[in_port][vc] ||
          (req_valid_i[in_port][vc] && port_ready &&
          (req_spec_i[in_port][vc] ? target_ok[in_port][vc] : held_credit)));
    end
  end

  assign va_out_vc_o = target_vc;

  lny_vc_alloc u_vc_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(va_request),
      .port_i   (req_port_i),
      .vc_i     (target_vc),
      .aged_i   (req_aged_i),
      .grant_o  (va_grant_o)
  );

  lny_sw_alloc u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (sa_request),
      .nonspec_i   (sa_nonspec),
      .drop_i      (req_drop_i),
      .aged_i      (req_aged_i),
      .port_i      (req_port_i),
      .va_grant_i  (va_grant_o),
      .pick_valid_o(pick_valid_o),
      .pick_vc_o   (pick_vc_o),
      .success_o   (grant_o)
  );

  // Flits sent this cycle, at most one per output. The picked VC's fields
  // are selected while the output arbiters run, so only the grant is late.
  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      pick_drop[in_port]   = 1'b0;
      pick_port[in_port]   = PORT_N;
      pick_out_vc[in_port] = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        if (pick_vc_o[in_port] == vc_t'(vc)) begin
          pick_drop[in_port] = req_drop_i[in_port][vc];
          pick_port[in_port] = req_port_i[in_port][vc];
          for (int other = 0; other < VcCount; other++) begin
            pick_out_vc[in_port][other] = (req_spec_i[in_port][vc] ? target_vc[in_port][vc] :
                req_out_vc_i[in_port][vc]) == vc_t'(other);
          end
        end
      end
    end
  end

  always_comb begin
    send = '0;
    sent = '0;
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        if (grant_o[in_port] && !pick_drop[in_port] && (pick_port[in_port] == port_e'(out_port)))
        begin
          send[out_port] = 1'b1;
          sent[out_port] |= pick_out_vc[in_port];
        end
      end
      for (int vc = 0; vc < VcCount; vc++) begin
        returned[out_port][vc] = credit_i[out_port].valid && (credit_i[out_port].vc == vc_t'(vc));
      end
    end
  end

  // Output VC ownership. A single-flit packet that wins both allocators in
  // one cycle never holds its VC.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int out_port = 0; out_port < PortCount; out_port++) begin
        for (int out_vc = 0; out_vc < VcCount; out_vc++) begin
          logic taken;
          logic released;
          taken    = 1'b0;
          released = 1'b0;
          for (int in_port = 0; in_port < PortCount; in_port++) begin
            for (int vc = 0; vc < VcCount; vc++) begin
              logic leaves;
              logic here;
              leaves = grant_o[in_port] && (pick_vc_o[in_port] == vc_t'(vc));
              here   = req_port_i[in_port][vc] == port_e'(out_port);
              if (va_grant_o[in_port][vc] && !(leaves && req_last_i[in_port][vc]) && here &&
                  (target_vc[in_port][vc] == vc_t'(out_vc))) begin
                taken = 1'b1;
              end
              if (leaves && !req_drop_i[in_port][vc] && !req_spec_i[in_port][vc] &&
                  req_last_i[in_port][vc] && here && (req_out_vc_i[in_port][vc] == vc_t'(out_vc)))
              begin
                released = 1'b1;
              end
            end
          end
          if (taken) begin
            busy_q[out_port][out_vc] <= 1'b1;
          end else if (released) begin
            busy_q[out_port][out_vc] <= 1'b0;
          end
        end
      end
    end
  end

  // Mesh credits and shared pool. At most one flit is sent and one credit
  // returned per output and cycle, so the pool moves by one at most, and the
  // reservation compares come straight from the registers.
  for (genvar port = 0; port < MeshPorts; port++) begin : g_mesh_credit
    logic [VcCount-1:0] at_reserve;
    logic [VcCount-1:0] over_reserve;
    logic               grow;
    logic               shrink;

    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      assign at_reserve[vc]   = occupied_q[port][vc] >= reservation_i[vc];
      assign over_reserve[vc] = occupied_q[port][vc] > reservation_i[vc];
    end

    assign grow   = (sent[port] & ~returned[port] & at_reserve) != '0;
    assign shrink = (returned[port] & ~sent[port] & over_reserve) != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occupied_q[port] <= '0;
        shared_q[port]   <= '0;
      end else if (reload_i[port]) begin
        occupancy_t shared;
        shared = '0;
        for (int vc = 0; vc < VcCount; vc++) begin
          occupied_q[port][vc] <= reload_occupancy_i[port][vc] + occupancy_t'(sent[port][vc]);
          if (reload_occupancy_i[port][vc] > reservation_i[vc]) begin
            shared += reload_occupancy_i[port][vc] - reservation_i[vc];
          end
          if (sent[port][vc] && (reload_occupancy_i[port][vc] >= reservation_i[vc])) begin
            shared += occupancy_t'(1);
          end
        end
        shared_q[port] <= shared;
      end else begin
        for (int vc = 0; vc < VcCount; vc++) begin
          if (sent[port][vc] && !returned[port][vc]) begin
            occupied_q[port][vc] <= occupied_q[port][vc] + 1'b1;
          end else if (returned[port][vc] && !sent[port][vc]) begin
            occupied_q[port][vc] <= occupied_q[port][vc] - 1'b1;
          end
        end
        if (grow && !shrink) begin
          shared_q[port] <= shared_q[port] + 1'b1;
        end else if (shrink && !grow) begin
          shared_q[port] <= shared_q[port] - 1'b1;
        end
      end
    end
  end

  // NI ejection credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q[PORT_L] <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        if (sent[PORT_L][vc] && !returned[PORT_L][vc]) begin
          occupied_q[PORT_L][vc] <= occupied_q[PORT_L][vc] + 1'b1;
        end else if (returned[PORT_L][vc] && !sent[PORT_L][vc]) begin
          occupied_q[PORT_L][vc] <= occupied_q[PORT_L][vc] - 1'b1;
        end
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
          space = (port == int'(PORT_L)) ? 0 : int'(shared_size_i) - int'(shared_q[port]);
          for (int index = 0; index < AdaptiveVcs; index++) begin
            vc_t vc;
            vc = vc_adaptive(msg_class, index);
            any_free |= vc_ready[port][vc];
            if (port == int'(PORT_L)) begin
              space += int'(EjectDepth) - int'(occupied_q[port][vc]);
            end else if (occupied_q[port][vc] < reservation_i[vc]) begin
              space += int'(reservation_i[vc]) - int'(occupied_q[port][vc]);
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
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_i[port].valid |-> ((credit_i[port].vc < VcLimit) &&
        (occupied_q[port][credit_i[port].vc] != '0)))
    else $error("lny_alloc: credit for empty VC %0d at output %0d", credit_i[port].vc, port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send[port] |-> ((sent[port] & ~credit_ok[port]) == '0))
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

  for (genvar port = 0; port < MeshPorts; port++) begin : g_check_mesh
    assert property (@(posedge clk_i) disable iff (!rst_ni) shared_q[port] <= shared_size_i)
    else $error("lny_alloc: shared pool of output %0d over its size", port);
  end

endmodule
