// Router input side: input buffer per VC with random drain and credit return

class tb_link_sink;

  virtual tb_link_port_if vif;
  tb_link_reference       inbound;
  tb_link_scoreboard      board;
  int                     side;

  // Drain settings
  int  drain_percent;
  int  residence;
  int  reserve[VcCount];
  int  shared_capacity;
  longint stall_until;
  bit  hold_vc[VcCount];

  // Buffer contents as arrival cycles, and occupancy per VC
  longint arrived[VcCount][$];
  int     occupancy[VcCount];
  longint cycle;
  int     received;
  int     received_vc[VcCount];

  function new(int side, virtual tb_link_port_if vif, tb_link_reference inbound, tb_link_scoreboard board);
    this.side    = side;
    this.vif     = vif;
    this.inbound = inbound;
    this.board   = board;
    drain_percent   = 70;
    residence       = 2;
    shared_capacity = BufferFlits - ReservedDefault * VcCount;
    foreach (reserve[v]) begin
      reserve[v] = ReservedDefault;
      hold_vc[v] = 1'b0;
    end
    stall_until = 0;
    cycle       = 0;
    reset();
  endfunction

  function void reset();
    foreach (occupancy[v]) begin
      occupancy[v] = 0;
      arrived[v].delete();
    end
  endfunction

  function int shared_used();
    int used;
    used = 0;
    foreach (occupancy[v]) if (occupancy[v] > reserve[v]) used += occupancy[v] - reserve[v];
    return used;
  endfunction

  function int total();
    int sum;
    sum = 0;
    foreach (occupancy[v]) sum += occupancy[v];
    return sum;
  endfunction

  function void tick(real edge_time);
    int candidates[$];
    credit_t credit;

    cycle++;
    credit = '{valid: 1'b0, vc: VcNone};
    if (!vif.rst_n) begin
      vif.credit_in = credit;
      vif.occupancy = '0;
      return;
    end

    // Free at most one slot, and return its credit in the same cycle
    if (cycle >= stall_until && $urandom_range(99) < drain_percent) begin
      foreach (arrived[v]) begin
        if (!hold_vc[v] && arrived[v].size() > 0 && arrived[v][0] + residence <= cycle) candidates.push_back(v);
      end
      if (candidates.size() > 0) begin
        int v;
        v = candidates[$urandom_range(candidates.size() - 1)];
        void'(arrived[v].pop_front());
        occupancy[v]--;
        credit = '{valid: 1'b1, vc: vc_t'(v)};
        inbound.credit_issued(v);
      end
    end
    vif.credit_in = credit;
    foreach (occupancy[v]) vif.occupancy[v] = occupancy_t'(occupancy[v]);

    // A flit presented in this cycle is stored at its end
    if (vif.rx_valid) begin
      int v;
      v = int'(vif.rx_flit.vc);
      if (v < VcCount) begin
        if (occupancy[v] >= reserve[v] && shared_used() >= shared_capacity) begin
          board.fail($sformatf("%s: input buffer overflow on VC %0d (%0d held, shared pool full)",
                               inbound.name, v, occupancy[v]));
        end
        inbound.receive(vif.rx_flit, edge_time);
        occupancy[v]++;
        arrived[v].push_back(cycle);
        inbound.note_occupancy(v, occupancy[v]);
        received++;
        received_vc[v]++;
      end else begin
        inbound.receive(vif.rx_flit, edge_time);
      end
    end
  endfunction

endclass
