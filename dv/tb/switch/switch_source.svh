// Upstream sender of one input, within the credits of the input buffer

class switch_source;
  int                  port;
  virtual tb_switch_if vif;
  switch_model         model;
  switch_scoreboard    sb;
  switch_packet        queue[VcCount][$];
  int                  hold_at[VcCount];
  int                  rate;
  bit                  enable;

  // New packets whose route names this output wait in the queue
  int                  fence_port;
  int                  next_arrival[VcCount];

  // Scheduled flits that must arrive in a given cycle, and the flit chosen
  // for the next cycle
  switch_packet        planned[longint];
  switch_packet        next_pkt;
  longint              chosen_for;
  switch_packet        driven_sched;

  // Credit state of the buffer behind this input
  int                  outstanding[VcCount];
  int                  shared;
  int                  total;

  // Occupancy check window
  int                  arrived_before[VcCount];
  int                  arrived_now[VcCount];

  function new(int port_value, virtual tb_switch_if vif_value, switch_model model_value,
               switch_scoreboard sb_value);
    port = port_value;
    vif = vif_value;
    model = model_value;
    sb = sb_value;
    rate = 100;
    enable = 1'b1;
    fence_port = -1;
    reset();
  endfunction

  function void reset();
    foreach (queue[v]) queue[v].delete();
    foreach (hold_at[v]) hold_at[v] = -1;
    foreach (outstanding[v]) outstanding[v] = 0;
    foreach (next_arrival[v]) next_arrival[v] = 0;
    planned.delete();
    next_pkt = null;
    chosen_for = -1;
    driven_sched = null;
    foreach (arrived_before[v]) arrived_before[v] = 0;
    shared = 0;
    total = 0;
  endfunction

  function void add(switch_packet pkt);
    pkt.arrival_index = next_arrival[pkt.vc]++;
    queue[pkt.vc].push_back(pkt);
  endfunction

  // A scheduled flit for one arrival cycle, sent ahead of everything else
  function void plan(switch_packet pkt, longint cycle);
    if (planned.exists(cycle)) fail($sformatf("input %s: two flits planned for cycle %0d",
                                              port_name(port), cycle));
    pkt.planned_cycle = cycle;
    pkt.arrival_index = next_arrival[pkt.vc]++;
    planned[cycle] = pkt;
  endfunction

  // Injected heads take the own table's route, mesh heads carry theirs
  function bit names_port(switch_packet pkt, int output_port);
    route_t route;
    route = port == PORT_L ? model.lookup(PORT_L, pkt.head.base.epoch, pkt.head.base.dst) :
        pkt.head.base.route;
    return route.port_set[output_port] || int'(route.primary) == output_port;
  endfunction

  function bit fenced(switch_packet pkt);
    return fence_port >= 0 && pkt.sent == 0 && names_port(pkt, fence_port);
  endfunction

  function int queued();
    int count = planned.size() + (next_pkt != null);
    foreach (queue[v]) count += queue[v].size();
    return count;
  endfunction

  function int in_buffer();
    return total;
  endfunction

  // Same rule as the switch applies to its own outputs. The local input
  // also keeps to the total, which is all the switch asks of the NI.
  function bit has_credit(int vc);
    if (total >= BufferFlits) return 1'b0;
    return outstanding[vc] < model.reserve[vc] || shared < model.pool();
  endfunction

  function void drive_idle();
    flit_t idle;
    idle = '0;
    if (port == PORT_L) begin
      vif.inject_valid = 1'b0;
      vif.inject_flit = idle;
    end else begin
      vif.in_valid[port] = 1'b0;
      vif.in_flit[port] = idle;
      vif.early_valid[port] = 1'b0;
      vif.early_flit[port] = idle;
    end
  endfunction

  // The flit for the next cycle is chosen one cycle ahead, so the early-
  // arrival signal can show it. A planned flit goes first.
  function void choose(longint cycle);
    int choices[$];
    next_pkt = null;
    chosen_for = cycle;
    if (planned.exists(cycle)) begin
      next_pkt = planned[cycle];
      planned.delete(cycle);
      if (!has_credit(int'(next_pkt.vc)))
        fail($sformatf("input %s: planned flit without a credit", port_name(port)));
    end else if (enable && $urandom_range(99) < rate) begin
      foreach (queue[v]) begin
        if (queue[v].size() != 0 && queue[v][0].sent != hold_at[v] && has_credit(v) &&
            !fenced(queue[v][0]))
          choices.push_back(v);
      end
      if (choices.size() != 0) next_pkt = queue[choices[$urandom_range(choices.size() - 1)]][0];
    end
    if (port != PORT_L) begin
      vif.early_valid[port] = next_pkt != null;
      vif.early_flit[port] = next_pkt != null ? next_pkt.flits[next_pkt.sent] : '0;
    end
  endfunction

  // The sched flit that the switch sees at its input boundary in the cycle
  // after this step's choice (mesh ports) or after this step's drive (L)
  function switch_packet chosen_sched();
    if (next_pkt == null || !next_pkt.sched) return null;
    return next_pkt;
  endfunction

  function void step(longint cycle);
    int           vc;
    switch_packet pkt;
    flit_t        flit;

    // After a reset no choice was made ahead, so it is made now
    foreach (queue[v]) arrived_now[v] = 0;
    if (chosen_for != cycle) choose(cycle);
    driven_sched = (next_pkt != null && next_pkt.sched) ? next_pkt : null;
    if (next_pkt == null) begin
      drive_idle();
    end else begin
      pkt = next_pkt;
      vc = int'(pkt.vc);
      flit = pkt.flits[pkt.sent];
      if (pkt.sent == 0) sb.head_sent(pkt);
      pkt.sent_cycle.push_back(cycle);
      pkt.sent++;
      if (pkt.sent == pkt.length() && queue[vc].size() != 0 && queue[vc][0] == pkt)
        void'(queue[vc].pop_front());
      if (outstanding[vc] >= model.reserve[vc]) shared++;
      outstanding[vc]++;
      total++;
      arrived_now[vc] = 1;
      if (port == PORT_L) begin
        vif.inject_valid = 1'b1;
        vif.inject_flit = flit;
      end else begin
        vif.in_valid[port] = 1'b1;
        vif.in_flit[port] = flit;
      end
    end
    choose(cycle + 1);
  endfunction

  // Credits and occupancy seen in this cycle, after the send decision
  function void sample(bit check_occupancy);
    credit_t credit;
    int      vc;
    credit = port == PORT_L ? vif.inject_credit : vif.credit_out[port];
    if (credit.valid) begin
      vc = int'(credit.vc);
      if (vc >= VcCount) begin
        fail($sformatf("input %s: credit for VC %0d", port_name(port), vc));
      end else if (outstanding[vc] - arrived_now[vc] <= 0) begin
        fail($sformatf("input %s: credit on VC %0d with no flit of that VC in the buffer",
                       port_name(port), vc));
      end else begin
        if (outstanding[vc] > model.reserve[vc]) shared--;
        outstanding[vc]--;
        total--;
      end
    end

    // Occupancy counts a flit from the cycle after it arrives, and drops
    // with its credit.
    if (check_occupancy && port != PORT_L) begin
      foreach (outstanding[v]) begin
        int upper;
        int lower;
        upper = outstanding[v];
        lower = outstanding[v] - arrived_now[v];
        if (int'(vif.occupancy[port][v]) < lower || int'(vif.occupancy[port][v]) > upper) begin
          fail($sformatf("input %s: occupancy of VC %0d is %0d, expected %0d to %0d", port_name(port),
                         v, vif.occupancy[port][v], lower, upper));
        end
      end
    end
  endfunction
endclass
