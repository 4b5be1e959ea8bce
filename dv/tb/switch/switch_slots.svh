// Reference model of the slot logic: time, slot tables, counter starts, the
// bypass decision, bypass credits and demotion events

class switch_slots;
  localparam int StartCycles = 70;
  localparam int EntryNone = 7;

  virtual tb_switch_if vif;
  switch_model         model;
  switch_source        sources[PortCount];

  // Slot state per bank and output
  int                  entry[2][PortCount][SlotEntries];
  int                  length[2][PortCount];
  int                  offset[2][PortCount];
  longint              start_cycle[2][PortCount];
  logic   [63:0]       start_time[2][PortCount];

  // Time as driven on the switch
  bit                  running;
  logic   [63:0]       time_value;
  bit                  load_pending;
  logic   [63:0]       load_value;

  // Bypass flits outstanding per output
  int                  bypass_count[PortCount];
  bit                  bypass_now[PortCount];

  // A flit injected in one cycle reaches the local input in the next
  switch_packet        local_now;
  switch_packet        local_next;

  // Scheduled flits that entered the input buffer, per input in arrival
  // order, and per output a flit whose bypass waits on one of them
  switch_packet        stored[PortCount][$];
  switch_packet        held_back[PortCount];
  switch_packet        blocker[PortCount];

  // Demotion events expected per input, in order
  longint              event_cycle[PortCount][$];
  head_base_t          event_head[PortCount][$];

  int                  bypasses;
  int                  demotions;
  int                  late_arrivals;
  int                  held_behind;

  function new(virtual tb_switch_if vif_value, switch_model model_value);
    vif = vif_value;
    model = model_value;
    reset();
  endfunction

  function void reset();
    foreach (entry[b, o, s]) entry[b][o][s] = EntryNone;
    foreach (length[b, o]) begin
      length[b][o] = SlotEntries;
      offset[b][o] = 0;
      start_cycle[b][o] = -1;
      start_time[b][o] = '0;
    end
    running = 1'b0;
    time_value = '0;
    load_pending = 1'b0;
    foreach (bypass_count[o]) bypass_count[o] = 0;
    local_now = null;
    local_next = null;
    foreach (stored[p]) stored[p].delete();
    foreach (held_back[o]) begin
      held_back[o] = null;
      blocker[o] = null;
    end
    foreach (event_cycle[p]) begin
      event_cycle[p].delete();
      event_head[p].delete();
    end
  endfunction

  function int limit(int output_port);
    int reserve;
    if (output_port == PORT_L) return NiEjectDepth;
    reserve = model.reserve[VcSched];
    return reserve > 2 ? reserve - 2 : 0;
  endfunction

  // Slot index of an arrival cycle, counted on from the counter's start
  function int index_at(int bank, int output_port, longint cycle);
    logic [71:0] value;
    value = 72'(start_time[bank][output_port]) + 72'(cycle - start_cycle[bank][output_port]) -
        72'(offset[bank][output_port]);
    return int'(value % 72'(length[bank][output_port]));
  endfunction

  function bit ready_for(int bank, int output_port, longint cycle);
    return running && start_cycle[bank][output_port] >= 0 &&
        cycle >= start_cycle[bank][output_port] + StartCycles;
  endfunction

  // A counter start in this cycle, from the time of this cycle
  function void start(int bank, int output_port, longint cycle);
    start_cycle[bank][output_port] = cycle;
    start_time[bank][output_port] = time_value;
  endfunction

  function void start_all(longint cycle);
    foreach (length[b, o]) start(b, o, cycle);
  endfunction

  // Time of this cycle. A load shows its value with time_load high.
  function void drive_time(longint cycle);
    vif.time_load = 1'b0;
    if (!running) begin
      vif.time_valid = 1'b0;
      return;
    end
    if (load_pending) begin
      time_value = load_value;
      load_pending = 1'b0;
      vif.time_load = 1'b1;
      start_all(cycle);
    end else begin
      time_value++;
    end
    vif.time_value = time_value;
    if (!vif.time_valid) start_all(cycle);
    vif.time_valid = 1'b1;
  endfunction

  function void start_time_at(logic [63:0] value);
    running = 1'b1;
    time_value = value - 1;
  endfunction

  function void load_time(logic [63:0] value);
    load_pending = 1'b1;
    load_value = value;
  endfunction

  // Arrival at the input boundary in this cycle
  function switch_packet arrival(int port);
    if (port == PORT_L) return local_now;
    return sources[port].chosen_sched();
  endfunction

  // The head as the input stage sees it: injected heads carry the own route
  function head_base_t arriving_head(switch_packet pkt);
    head_base_t head;
    head = head_base_t'(pkt.flits[0].data[HeadBaseBits-1:0]);
    if (pkt.port == PORT_L) head.route = model.lookup(PORT_L, head.epoch, head.dst);
    return head;
  endfunction

  // A flit that does not take the bypass enters the input buffer, and a
  // demoted one raises its event in the next cycle
  function void enter_buffer(int port, switch_packet pkt, bit late, bit released, longint cycle);
    pkt.demoted = 1'b1;
    stored[port].push_back(pkt);
    if (late) begin
      late_arrivals++;
    end else if (!released) begin
      event_cycle[port].push_back(cycle + 1);
      event_head[port].push_back(arriving_head(pkt));
      demotions++;
    end
  endfunction

  // Earlier flits of the input still in the switch. One that leaves, or is
  // dropped, in the next cycle was granted before this one.
  function int waiting(int port);
    int count = 0;
    while (stored[port].size() != 0 && stored[port][0].done_cycle >= 0) void'(stored[port].pop_front());
    foreach (stored[port][index]) count += stored[port][index].done_cycle < 0;
    return count;
  endfunction

  // Verdicts of the previous cycle that waited on one earlier flit
  function void settle(longint cycle);
    for (int output_port = 0; output_port < PortCount; output_port++) begin
      switch_packet pkt;
      pkt = held_back[output_port];
      if (pkt == null) continue;
      held_back[output_port] = null;
      if (blocker[output_port].done_cycle >= 0) begin
        pkt.bypass = 1'b1;
        bypass_count[output_port]++;
        bypasses++;
      end else begin
        enter_buffer(pkt.port, pkt, 1'b0, 1'b0, cycle - 1);
        held_behind++;
      end
    end
  endfunction

  // The bypass decision for the arrivals of this cycle
  function void decide(longint cycle);
    bit  want[PortCount];
    int  target[PortCount];
    bit  epoch_of[PortCount];
    bit  late[PortCount];
    bit  released[PortCount];
    bit  old_claim[PortCount];
    bit  won[PortCount];
    int  winner[PortCount];

    settle(cycle);
    foreach (bypass_now[o]) bypass_now[o] = 1'b0;
    local_now = local_next;
    foreach (old_claim[o]) begin
      old_claim[o] = 1'b0;
      winner[o] = -1;
    end

    for (int port = 0; port < PortCount; port++) begin
      switch_packet pkt;
      head_base_t   head;
      logic [3:0]   dead;
      int           output_port;
      bit           bank;
      want[port] = 1'b0;
      pkt = arrival(port);
      if (pkt == null) continue;
      head = arriving_head(pkt);
      output_port = int'(head.route.primary);
      bank = head.epoch;
      target[port] = output_port;
      epoch_of[port] = bank;
      late[port] = pkt.flits[0].tail;
      released[port] = model.bank_released[bank];
      dead = model.dead_mask();
      want[port] = !late[port] && !released[port] && output_port < PortCount &&
          output_port != port && ready_for(bank, output_port, cycle) &&
          entry[bank][output_port][index_at(bank, output_port, cycle)] == port &&
          (output_port == PORT_L || !dead[output_port]);
      if (want[port] && bank != vif.epoch) old_claim[output_port] = 1'b1;
    end

    for (int port = 0; port < PortCount; port++) begin
      if (want[port] && (!old_claim[target[port]] || epoch_of[port] != vif.epoch)) begin
        if (winner[target[port]] >= 0) fail($sformatf("slot model: two claims of one bank on %s",
                                                     port_name(target[port])));
        winner[target[port]] = port;
      end
    end

    // A flit must not overtake an earlier one of its input. With two of them
    // still in the switch at least one leaves after the bypass would, and
    // with one the next cycle tells.
    for (int port = 0; port < PortCount; port++) begin
      switch_packet pkt;
      int           output_port;
      bit           ready;
      bit           free;
      int           ahead;
      pkt = arrival(port);
      if (pkt == null) continue;
      output_port = target[port];
      ready = output_port == PORT_L ? 1'b1 : vif.out_ready[output_port];
      free = winner[output_port] == port && bypass_count[output_port] < limit(output_port) && ready;
      ahead = waiting(port);
      pkt.bypass = 1'b0;
      pkt.demoted = 1'b0;
      if (free && ahead == 0) begin
        pkt.bypass = 1'b1;
        bypass_now[output_port] = 1'b1;
        bypasses++;
      end else if (free && ahead == 1) begin
        held_back[output_port] = pkt;
        foreach (stored[port][index]) begin
          if (stored[port][index].done_cycle < 0) blocker[output_port] = stored[port][index];
        end
      end else begin
        enter_buffer(port, pkt, late[port], released[port], cycle);
        held_behind += free;
      end
    end
  endfunction

  // Bypass counts after this cycle's bypasses, credits and reloads, and the
  // demotion events of this cycle
  function void finish(longint cycle);
    local_next = sources[PORT_L].driven_sched;
    for (int output_port = 0; output_port < PortCount; output_port++) begin
      credit_t credit;
      int      count_before;
      count_before = bypass_count[output_port];
      credit = output_port == PORT_L ? vif.eject_credit : vif.credit_in[output_port];
      if (output_port < MeshPorts && vif.reload[output_port]) begin
        bypass_count[output_port] = int'(bypass_now[output_port]);
      end else begin
        bypass_count[output_port] += int'(bypass_now[output_port]);
        if (credit.valid && credit.vc == VcSched && count_before > 0) bypass_count[output_port]--;
      end
    end

    for (int port = 0; port < PortCount; port++) begin
      log_event_t seen;
      seen = vif.sched_events[port];
      if (seen.valid) begin
        if (event_cycle[port].size() == 0 || event_cycle[port][0] != cycle) begin
          fail($sformatf("input %s: unexpected demotion event, dst (%0d,%0d)", port_name(port),
                         seen.head.dst.x, seen.head.dst.y));
        end else begin
          head_base_t head;
          void'(event_cycle[port].pop_front());
          head = event_head[port].pop_front();
          check(seen.reason == EVENT_DEMOTION && seen.port == port_e'(port) &&
                seen.vc == VcSched && seen.head == head,
                $sformatf("input %s: demotion event reason %0d port %0d vc %0d head %h, expected head %h",
                          port_name(port), seen.reason, seen.port, seen.vc, seen.head, head));
        end
      end else if (event_cycle[port].size() != 0 && event_cycle[port][0] <= cycle) begin
        fail($sformatf("input %s: no demotion event in cycle %0d", port_name(port),
                       event_cycle[port][0]));
        void'(event_cycle[port].pop_front());
        void'(event_head[port].pop_front());
      end
    end
  endfunction

  function int pending();
    int count = 0;
    foreach (event_cycle[p]) count += event_cycle[p].size();
    if (local_now != null || local_next != null) count++;
    foreach (held_back[o]) count += held_back[o] != null;
    return count;
  endfunction
endclass
