// Router output side: packets per VC, credit counters and the ready pipeline

class tb_link_source;

  virtual tb_link_port_if vif;
  tb_link_reference       outbound;
  tb_link_scoreboard      board;
  int                     side;

  // Traffic settings
  int  rate_percent;
  int  vc_weight[VcCount];
  int  max_packet;
  int  late_percent;
  bit  running;
  bit  start_while_down;
  int  ready_lag;
  int  credit_lag;
  int  reserve[VcCount];
  int  shared_capacity;
  bit  first_cycle_flit;

  // Credit counters: count is the exact view, usable_at delays returned credits
  int  count[VcCount];
  int  returning[$];
  longint returning_due[$];

  // Packets in progress
  int  remaining[VcCount];
  int  flit_number[VcCount];
  int  packet_number[VcCount];
  int  next_packet;

  bit  ready_history[$];
  longint cycle;
  bit  was_up;
  int  sent;
  int  sent_vc[VcCount];

  function new(int side, virtual tb_link_port_if vif, tb_link_reference outbound, tb_link_scoreboard board);
    this.side     = side;
    this.vif      = vif;
    this.outbound = outbound;
    this.board    = board;
    rate_percent     = 60;
    max_packet       = 9;
    late_percent     = 10;
    running          = 1'b0;
    start_while_down = 1'b0;
    ready_lag        = 2;
    credit_lag       = 1;
    shared_capacity  = BufferFlits - ReservedDefault * VcCount;
    foreach (vc_weight[v]) begin
      vc_weight[v] = 1;
      reserve[v]   = ReservedDefault;
    end
    next_packet = 0;
    cycle       = 0;
    reset();
  endfunction

  function void reset();
    foreach (count[v]) begin
      count[v]         = 0;
      remaining[v]     = 0;
      flit_number[v]   = 0;
      packet_number[v] = 0;
    end
    returning.delete();
    returning_due.delete();
    ready_history.delete();
    repeat (ready_lag) ready_history.push_back(1'b0);
    was_up = 1'b0;
  endfunction

  function int pending_return(int vc);
    int pending;
    pending = 0;
    foreach (returning[i]) if (returning[i] == vc) pending++;
    return pending;
  endfunction

  function bit has_room(int vc);
    int shared_used;
    int seen;
    shared_used = 0;
    foreach (count[v]) begin
      seen = count[v] + pending_return(v);
      if (seen > reserve[v]) shared_used += seen - reserve[v];
    end
    seen = count[vc] + pending_return(vc);
    return seen < reserve[vc] || shared_used < shared_capacity;
  endfunction

  function flit_t make_flit(int vc);
    flit_t flit;
    for (int word = 0; word < DataBits / 32; word++) flit.data[word*32 +: 32] = $urandom();
    flit.data[63:0] = {4'(side), 4'(vc), 32'(packet_number[vc]), 8'(flit_number[vc]), 16'(next_packet)};
    flit.vc         = vc_t'(vc);
    if (vc == VcSched) begin
      flit.head = 1'b1;
      flit.tail = $urandom_range(99) < late_percent;
    end else begin
      flit.head = flit_number[vc] == 0;
      flit.tail = remaining[vc] == 1;
    end
    return flit;
  endfunction

  // Start a packet on a VC that has none open
  function void start_packet(int vc);
    packet_number[vc] = next_packet++;
    flit_number[vc]   = 0;
    if (vc == VcSched) remaining[vc] = 1;
    else if ($urandom_range(3) == 0) remaining[vc] = 1;
    else remaining[vc] = $urandom_range(max_packet, 2);
  endfunction

  function int pick_vc(bit up);
    int candidates[$];
    int total;
    int draw;
    total = 0;
    foreach (remaining[v]) begin
      if (!has_room(v)) continue;
      if (remaining[v] > 0 || (vc_weight[v] > 0 && running && (up || start_while_down))) begin
        candidates.push_back(v);
        total += remaining[v] > 0 ? 4 : vc_weight[v];
      end
    end
    if (candidates.size() == 0) return -1;
    draw = $urandom_range(total - 1);
    foreach (candidates[i]) begin
      int weight;
      weight = remaining[candidates[i]] > 0 ? 4 : vc_weight[candidates[i]];
      if (draw < weight) return candidates[i];
      draw -= weight;
    end
    return candidates[0];
  endfunction

  // One cycle, called in the middle of it; edge is the time of the edge that ends it
  function void tick(real edge_time);
    bit    allowed;
    bit    reload_now;
    int    vc;
    flit_t flit;

    cycle++;
    vif.tx_valid = 1'b0;
    vif.tx_flit  = '0;
    if (!vif.rst_n) return;

    // Credits and reload seen in this cycle
    reload_now = vif.reload;
    if (reload_now) begin
      if (vif.credit_out.valid) begin
        board.fail($sformatf("%s: credit on credit_o in the reload cycle, which the counters ignore",
                             outbound.name));
      end
      foreach (count[v]) count[v] = int'(vif.reload_occupancy[v]);
      returning.delete();
      returning_due.delete();
    end else if (vif.credit_out.valid) begin
      int v;
      v = int'(vif.credit_out.vc);
      if (v >= VcCount) begin
        board.fail($sformatf("%s: credit_o names VC %0d", outbound.name, v));
      end else begin
        count[v]--;
        if (count[v] < 0) board.fail($sformatf("%s: sender counter of VC %0d below zero", outbound.name, v));
        outbound.credit_returned(v, vif.link_up);
        if (credit_lag > 1) begin
          returning.push_back(v);
          returning_due.push_back(cycle + credit_lag - 1);
        end
      end
    end
    while (returning_due.size() > 0 && returning_due[0] <= cycle) begin
      void'(returning.pop_front());
      void'(returning_due.pop_front());
    end

    // A flit may follow only if ready was high ready_lag cycles ago
    allowed = ready_history.pop_front();
    ready_history.push_back(vif.tx_ready);
    if (first_cycle_flit) begin
      allowed          = 1'b1;
      first_cycle_flit = 1'b0;
      if (remaining[VcReqEscape] == 0) begin
        packet_number[VcReqEscape] = next_packet++;
        flit_number[VcReqEscape]   = 0;
        remaining[VcReqEscape]     = 1;
      end
      vc = VcReqEscape;
    end else begin
      vc = -1;
      if (allowed && !reload_now && $urandom_range(99) < rate_percent) vc = pick_vc(vif.link_up);
    end
    if (vc < 0) return;

    if (remaining[vc] == 0) start_packet(vc);
    flit = make_flit(vc);
    remaining[vc]--;
    flit_number[vc]++;
    count[vc]++;
    sent++;
    sent_vc[vc]++;
    vif.tx_valid = 1'b1;
    vif.tx_flit  = flit;
    void'(outbound.present(flit, edge_time, vif.link_up));
  endfunction

  function bit idle();
    foreach (remaining[v]) if (remaining[v] != 0) return 1'b0;
    return 1'b1;
  endfunction

endclass
