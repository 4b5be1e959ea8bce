// Credit, shared pool and output VC properties of lny_alloc

module alloc_check
  import lny_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input occupancy_t    [VcCount-1:0]              reservation_i,
    input occupancy_t                               shared_size_i,
    input logic          [PortCount-1:0]            send_q,
    input logic          [PortCount-1:0]            take_q,
    input logic [PortCount-1:0][PortCount-1:0][VcCount-1:0] target_q,
    input logic [PortCount-1:0][PortCount-1:0][VcCount-1:0] ending_q,
    input occupancy_t    [PortCount-1:0][VcCount-1:0] occupied_q,
    input occupancy_t    [MeshPorts-1:0]            shared_q,
    input logic          [PortCount-1:0][VcCount-1:0] ready_q,
    input logic          [PortCount-1:0][VcCount-1:0] credit_q,
    input logic          [PortCount-1:0][VcCount-1:0] below_q,
    input logic          [MeshPorts-1:0]              shared_ok_q,
    input logic          [PortCount-1:0][VcCount-1:0] busy_q
);

  localparam int EjectDepth = NiEjectDepth;

  typedef logic [PortCount-1:0][VcCount-1:0] grid_t;

  // Heads that take an output VC and last flits that free it, as granted
  // in the previous cycle, and which VCs hold a packet
  grid_t took;
  grid_t ended;
  grid_t held_q;
  grid_t held;
  logic  one_head;

  always_comb begin
    took     = '0;
    ended    = '0;
    one_head = 1'b1;
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      if (send_q[in_port] && take_q[in_port]) begin
        if ((took & target_q[in_port]) != '0) one_head = 1'b0;
        took |= target_q[in_port];
      end
      if (send_q[in_port]) ended |= ending_q[in_port];
    end
  end

  assign held = (held_q | took) & ~ended;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held;
    end
  end

  logic taken_free;
  logic ready_free;

  assign taken_free = (took & held_q) == '0;
  assign ready_free = (ready_q & held) == '0;

  // Downstream space: a mesh output's VCs stay within their reservations
  // plus the shared pool, and the pool counts exactly the flits above them
  logic counts_ok;
  logic [MeshPorts-1:0][OccBits+3:0] above;
  logic [MeshPorts-1:0][OccBits+3:0] total;
  logic [MeshPorts-1:0]              mesh_ok;
  logic [VcCount-1:0]                eject_ok;

  always_comb begin
    for (int port = 0; port < MeshPorts; port++) begin
      above[port] = '0;
      total[port] = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        total[port] += (OccBits + 4)'(occupied_q[port][vc]);
        if (occupied_q[port][vc] > reservation_i[vc]) begin
          above[port] += (OccBits + 4)'(occupied_q[port][vc] - reservation_i[vc]);
        end
      end
      mesh_ok[port] = above[port] == (OccBits + 4)'(shared_q[port]) &&
          shared_q[port] <= shared_size_i && total[port] <= (OccBits + 4)'(BufferFlits);
    end
    for (int vc = 0; vc < VcCount; vc++) begin
      eject_ok[vc] = occupied_q[PortCount-1][vc] <= occupancy_t'(EjectDepth);
    end
    counts_ok = (&mesh_ok) && (&eject_ok);
  end

  // Helpers: the registered flags and grants agree with the counts. The
  // flags reset to all set, which matches the counts only from the second
  // cycle, so in the first we check that the counts are still at reset.
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  grid_t                            sent;
  logic  [PortCount-1:0]            one_send;
  logic                             grants_ok;
  logic                             flags_ok;
  occupancy_t [PortCount-1:0][VcCount-1:0] limit;
  logic  [MeshPorts-1:0][OccBits:0] shared_now;

  always_comb begin
    sent      = '0;
    grants_ok = 1'b1;
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      logic [PortCount*VcCount-1:0] bits;
      bits = target_q[in_port];
      if ((bits & (bits - 1'b1)) != '0 || (ending_q[in_port] & ~target_q[in_port]) != '0) begin
        grants_ok = 1'b0;
      end
      if (send_q[in_port]) begin
        if ((sent & target_q[in_port]) != '0) grants_ok = 1'b0;
        sent |= target_q[in_port];
      end
    end
    for (int port = 0; port < PortCount; port++) begin
      one_send[port] = (sent[port] & (sent[port] - 1'b1)) == '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        limit[port][vc] = (port == PortCount - 1) ? occupancy_t'(EjectDepth) : reservation_i[vc];
      end
    end
  end

  always_comb begin
    flags_ok = (held_q == busy_q) && (&one_send) && grants_ok;
    if (!settled_q && (occupied_q != '0 || shared_q != '0 || send_q != '0 || held_q != '0)) begin
      flags_ok = 1'b0;
    end
    for (int port = 0; port < MeshPorts; port++) begin
      shared_now[port] = (OccBits + 1)'(shared_q[port]);
      for (int vc = 0; vc < VcCount; vc++) begin
        if (sent[port][vc] && occupied_q[port][vc] >= reservation_i[vc]) shared_now[port] += 1'b1;
      end
      if (shared_now[port] > (OccBits + 1)'(shared_size_i)) flags_ok = 1'b0;
      if (settled_q && shared_ok_q[port] && shared_now[port] >= (OccBits + 1)'(shared_size_i)) flags_ok = 1'b0;
    end
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic [OccBits:0] now;
        logic             room;
        now  = (OccBits + 1)'(occupied_q[port][vc]) + (OccBits + 1)'(sent[port][vc]);
        room = now < (OccBits + 1)'(limit[port][vc]);
        if (port < MeshPorts) room |= shared_now[port] < (OccBits + 1)'(shared_size_i);
        if (settled_q && below_q[port][vc] != (occupied_q[port][vc] < limit[port][vc])) begin
          flags_ok = 1'b0;
        end
        if (settled_q && credit_q[port][vc] && !room) flags_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (one_head);
      assert (taken_free);
      assert (ready_free);
      assert (counts_ok);
      assert (flags_ok);
    end
  end

  // Reach: a VC taken by a head while a tail frees another
  always_comb begin
    if (rst_ni) cover (took != '0 && ended != '0);
  end
`else
  cover property (@(posedge clk_i) disable iff (!rst_ni) took != '0 && ended != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) one_head)
  else $error("alloc_check: two heads took one output VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_free)
  else $error("alloc_check: output VC taken while another packet holds it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_free)
  else $error("alloc_check: free flag set for a held output VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_ok)
  else $error("alloc_check: credit count or shared pool out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_ok)
  else $error("alloc_check: registered flags or grants disagree with the counts");
`endif

endmodule
