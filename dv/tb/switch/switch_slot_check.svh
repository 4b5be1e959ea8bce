// Second slot model of the switch, checked against every scheduled flit

// A scheduled flit at an input boundary, from its lookup to its departure
class slot_arrival;
  int     input_port;
  longint cycle;
  flit_t  flit;
  bit     late;
  int     primary;
  int     bank;
  bit     announced;
  bit     ready;
  bit     released;
  int     slot;
  int     owner;
  bit     fresh;
  bit     drop;
  longint departure = -1;
endclass

// What the switch saw and showed in one cycle
class slot_cycle;
  slot_arrival arrivals [PortCount];
  bit          out_ready[PortCount];
  bit          credit   [PortCount];
  bit          reload   [PortCount];
  bit          dead     [PortCount];
  bit          epoch;
  bit          released [2];
  log_event_t  events   [PortCount];
  bit          out_valid[PortCount];
  flit_t       out_flit [PortCount];
endclass

class switch_slot_check;
  localparam int LookupLead = 70;
  localparam int ReadyLead = 68;
  localparam int DropWindow = 64;

  typedef struct {
    bit                  running;
    longint              start;
    logic [TimeBits-1:0] base;
    int                  length;
    int                  offset;
  } counter_t;

  virtual tb_switch_if vif;
  longint              cycle;
  bit                  in_reset = 1'b1;

  // Registers as the switch accepted them
  int          owner        [2][PortCount][SlotEntries];
  longint      owner_written[2][PortCount][SlotEntries];
  int          length       [2][PortCount];
  int          offset       [2][PortCount];
  int          reservation;
  logic [3:0]  dead_mask;
  logic [31:0] rectangle    [2][PortCount][RectCount][2];
  longint      table_written[2][PortCount];

  // Counters, each with the one it replaced for a flit in its start cycle
  counter_t    counters     [2][PortCount];
  counter_t    previous     [2][PortCount];
  bit          time_valid_before;

  // Flits and cycles still to be judged
  slot_arrival announced    [PortCount];
  slot_cycle   history      [longint];
  int          bypass_count [PortCount];
  slot_arrival waiting      [PortCount][$];
  reg_req_t    slot_request;
  reg_req_t    switch_request;
  logic [1:0]  live_before;

  // Figures
  int          judged;
  int          bypasses;
  int          demotions;
  int          late_arrivals;
  int          open_cases;
  int          drops;
  int          departures;
  int          register_checks;
  string       open_reasons [string];

  bit                  trace;

  function new(virtual tb_switch_if vif_value);
    vif = vif_value;
    trace = $test$plusargs("slot_trace");
    clear();
  endfunction

  function void clear();
    for (int bank = 0; bank < 2; bank++) begin
      for (int port = 0; port < PortCount; port++) begin
        for (int slot = 0; slot < SlotEntries; slot++) begin
          owner[bank][port][slot] = 7;
          owner_written[bank][port][slot] = -100;
        end
        for (int entry = 0; entry < RectCount; entry++) rectangle[bank][port][entry] = '{0, 0};
        table_written[bank][port] = -100;
        length[bank][port] = SlotEntries;
        offset[bank][port] = 0;
        counters[bank][port] = '{default: '0};
        previous[bank][port] = '{default: '0};
      end
    end
    reservation = 2;
    dead_mask = '0;
    time_valid_before = 1'b0;
    history.delete();
    foreach (announced[port]) announced[port] = null;
    foreach (bypass_count[port]) bypass_count[port] = 0;
    foreach (waiting[port]) waiting[port].delete();
    slot_request = '0;
    switch_request = '0;
    live_before = '0;
  endfunction

  function void complain(string message);
    fail($sformatf("slot check: %s", message));
  endfunction

  // A flit whose outcome the slot specification leaves open, by reason
  function void leave_open(string reason);
    open_cases++;
    if (!open_reasons.exists(reason)) open_reasons[reason] = "";
    open_reasons[reason] = $sformatf("%0d", open_reasons[reason].atoi() + 1);
  endfunction

  // Routing-table lookup for the router behind output port, or this one for L
  function route_t lookup(int bank, int table_index, tile_xy_t dst);
    tile_xy_t here = vif.tile_xy;
    route_t   route;
    for (int entry = 0; entry < RectCount; entry++) begin
      logic [31:0] bounds = rectangle[bank][table_index][entry][0];
      logic [31:0] target = rectangle[bank][table_index][entry][1];
      if (!target[31]) continue;
      if (dst.x >= coord_t'(bounds[7:0]) && dst.x <= coord_t'(bounds[15:8]) &&
          dst.y >= coord_t'(bounds[23:16]) && dst.y <= coord_t'(bounds[31:24])) begin
        route.port_set = target[4:0];
        route.primary = port_e'(target[10:8]);
        return route;
      end
    end
    if (table_index < MeshPorts) here = neighbour_xy(here, port_e'(table_index));
    route.primary = xy_port(here, dst);
    route.port_set = port_set_t'(1) << route.primary;
    return route;
  endfunction

  function bit off_mesh(int port);
    case (port)
      0: return vif.tile_xy.y == 0;
      1: return vif.tile_xy.x == vif.mesh_max.x;
      2: return vif.tile_xy.y == vif.mesh_max.y;
      3: return vif.tile_xy.x == 0;
      default: return 1'b0;
    endcase
  endfunction

  function int bypass_limit(int port);
    if (port == PORT_L) return NiEjectDepth;
    return reservation - ((reservation < 2) ? reservation : 2);
  endfunction

  // Slot counters
  function void start_counter(int bank, int port);
    previous[bank][port] = counters[bank][port];
    counters[bank][port].running = 1'b1;
    counters[bank][port].start = cycle;
    counters[bank][port].base = vif.time_value;
    counters[bank][port].length = length[bank][port];
    counters[bank][port].offset = offset[bank][port];
  endfunction

  function void stop_counters();
    for (int bank = 0; bank < 2; bank++)
      for (int port = 0; port < PortCount; port++) counters[bank][port].running = 1'b0;
  endfunction

  // Counter state for a flit arriving in cycle arrival, seen at its lookup
  function bit counter_ready(counter_t counter, longint arrival);
    return counter.running && arrival >= counter.start + LookupLead;
  endfunction

  function int counter_slot(counter_t counter, longint arrival);
    logic [TimeBits+7:0] now_time;
    int                  rest;
    now_time = (TimeBits + 8)'(counter.base) + (TimeBits + 8)'(arrival - counter.start);
    rest = int'(now_time % (TimeBits + 8)'(counter.length));
    return (rest + counter.length - counter.offset) % counter.length;
  endfunction

  // Register answers of this cycle, for the request held in the cycle before
  function void registers();
    if (vif.slot_reg_rsp.ready) slot_access(slot_request, vif.slot_reg_rsp);
    if (vif.reg_rsp.ready && switch_request.valid && switch_request.write && !vif.reg_rsp.error)
      switch_write(switch_request.addr, switch_request.wdata);
    slot_request = vif.slot_reg_req;
    switch_request = vif.reg_req;
  endfunction

  function void switch_write(reg_addr_t addr, reg_data_t data);
    int word;
    int entry;
    int table_index;
    int bank;
    if (addr == RegRouterBase + reg_addr_t'(VcSched)) reservation = int'(data[OccBits-1:0]);
    if (addr == RegRouterBase + 14'hA) dead_mask = data[3:0];
    if (addr >= RegTableBase && addr < RegTableBase + reg_addr_t'(2 * PortCount * RectCount * 2)) begin
      word = int'(addr - RegTableBase);
      bank = word / (PortCount * RectCount * 2);
      table_index = (word / (RectCount * 2)) % PortCount;
      entry = (word / 2) % RectCount;
      rectangle[bank][table_index][entry][word%2] = data;
      table_written[bank][table_index] = cycle;
    end
  endfunction

  function void slot_access(reg_req_t request, reg_rsp_t response);
    int  index;
    int  bank;
    int  port;
    int  slot;
    bit  known = 1'b1;
    bit  refuse = 1'b0;
    bit  live_sure;
    bit  live;
    int  new_length;
    int  new_offset;
    reg_data_t expected = '0;
    bit  compare = 1'b0;
    if (!request.valid) begin
      complain("slot register answer with no request held");
      return;
    end
    register_checks++;
    if (trace)
      $display("slot check: cycle %0d time %0d: %s %h data %h, error %0d", cycle, vif.time_value,
               request.write ? "write" : "read", request.addr,
               request.write ? request.wdata : response.rdata, response.error);
    live_sure = live_before == vif.bank_live;
    if (request.addr >= RegSlotCtrlBase && request.addr < RegSlotCtrlBase + 14'h10) begin
      index = int'(request.addr - RegSlotCtrlBase);
      bank = index / 8;
      port = index % 8;
      live = vif.bank_live[bank];
      if (port >= PortCount) begin
        refuse = 1'b1;
      end else if (request.write) begin
        new_length = int'(request.wdata[7:0]);
        new_offset = int'(request.wdata[23:16]);
        refuse = new_length == 0 || new_length > SlotEntries || new_offset >= new_length || live;
        if (!live_sure) known = 1'b0;
        if (!response.error && new_length >= 1 && new_length <= SlotEntries &&
            new_offset < new_length) begin
          length[bank][port] = new_length;
          offset[bank][port] = new_offset;
          start_counter(bank, port);
        end
      end else begin
        compare = 1'b1;
        expected[7:0] = 8'(length[bank][port]);
        expected[23:16] = 8'(offset[bank][port]);
      end
    end else if (request.addr == RegSlotCtrlBase + 14'h10) begin
      refuse = request.write;
      if (!request.write) begin
        for (int b = 0; b < 2; b++)
          for (int p = 0; p < PortCount; p++) begin
            longint since = cycle - counters[b][p].start;
            if (!counters[b][p].running) continue;
            if (since > ReadyLead - 2 && since < ReadyLead + 2) known = 1'b0;
            expected[8*b+p] = since >= ReadyLead;
          end
        compare = 1'b1;
      end
    end else if (request.addr >= RegSlotCtrlBase + 14'h11 && request.addr <= RegSlotCtrlBase + 14'h15) begin
      // The reservation check and the NI counts are left to the switch's own tests
      known = 1'b0;
    end else if (request.addr >= RegSlotCtrlBase && request.addr < RegSlotCtrlBase + 14'h200) begin
      refuse = 1'b1;
    end else if (request.addr >= RegSlotBase && int'(request.addr) < int'(RegSlotBase) + 'h2000) begin
      index = int'(request.addr - RegSlotBase);
      bank = index / 'h1000;
      port = (index / 'h100) % 16;
      slot = index % 'h100;
      live = vif.bank_live[bank];
      if (port >= PortCount || slot >= SlotEntries) begin
        refuse = 1'b1;
      end else if (request.write) begin
        refuse = request.wdata[2:0] == 3'd5 || request.wdata[2:0] == 3'd6 || live;
        if (!live_sure) known = 1'b0;
        if (!response.error && request.wdata[2:0] != 3'd5 && request.wdata[2:0] != 3'd6) begin
          owner[bank][port][slot] = int'(request.wdata[2:0]);
          owner_written[bank][port][slot] = cycle;
        end
      end else begin
        compare = 1'b1;
        expected[2:0] = 3'(owner[bank][port][slot]);
      end
    end else begin
      known = 1'b0;
    end
    if (!known) return;
    if (response.error != refuse)
      complain($sformatf("%s of %h to %h answered error %0d, the slot registers say %0d",
                         request.write ? "write" : "read", request.wdata, request.addr,
                         response.error, refuse));
    if (compare && !refuse && response.rdata != expected)
      complain($sformatf("read of %h gave %h, expected %h", request.addr, response.rdata,
                         expected));
  endfunction

  // Starts by the time base
  function void time_starts();
    bit start_all = vif.time_load || (vif.time_valid && !time_valid_before);
    if (!vif.time_valid) stop_counters();
    else if (start_all)
      for (int bank = 0; bank < 2; bank++)
        for (int port = 0; port < PortCount; port++) start_counter(bank, port);
    time_valid_before = vif.time_valid;
  endfunction

  // Lookup in the cycle before arrival, for the flit that the early signal shows
  function slot_arrival look_up(int input_port, flit_t flit, longint arrival);
    slot_arrival entry = new();
    head_base_t  head = head_base_t'(flit.data[HeadBaseBits-1:0]);
    counter_t    counter;
    entry.input_port = input_port;
    entry.cycle = arrival;
    entry.flit = flit;
    entry.late = flit.tail;
    entry.bank = int'(head.epoch);
    entry.announced = 1'b1;
    entry.released = vif.bank_released[entry.bank];
    entry.primary = int'(head.route.primary);

    // The injection stage writes the route for this router into the head
    if (input_port == PORT_L) begin
      head.route = lookup(entry.bank, PORT_L, head.dst);
      entry.flit.data[HeadBaseBits-1:0] = head;
      entry.primary = int'(head.route.primary);
      entry.fresh = table_written[entry.bank][PORT_L] >= cycle - 4;
    end
    entry.owner = 7;
    if (entry.primary >= PortCount) return entry;
    counter = counters[entry.bank][entry.primary];
    entry.ready = counter_ready(counter, arrival) && vif.time_valid;
    if (entry.ready) begin
      entry.slot = counter_slot(counter, arrival);
      entry.owner = (entry.slot < counter.length) ? owner[entry.bank][entry.primary][entry.slot] : 7;
      if (owner_written[entry.bank][entry.primary][entry.slot] >= cycle - 1) entry.fresh = 1'b1;
    end
    return entry;
  endfunction

  function bit dead_now(int port);
    if (port == PORT_L) return 1'b0;
    return dead_mask[port] || !vif.link_up[port] || vif.link_masked[port] || off_mesh(port);
  endfunction

  function void record(slot_cycle now_cycle);
    for (int port = 0; port < PortCount; port++) begin
      bit          valid;
      flit_t       flit;
      slot_arrival entry;
      now_cycle.out_ready[port] = (port == PORT_L) ? 1'b1 : vif.out_ready[port];
      now_cycle.dead[port] = dead_now(port);
      now_cycle.events[port] = vif.sched_events[port];
      if (port == PORT_L) begin
        now_cycle.credit[port] = vif.eject_credit.valid && vc_is_sched(vif.eject_credit.vc);
        now_cycle.out_valid[port] = vif.eject_valid;
        now_cycle.out_flit[port] = vif.eject_flit;
        now_cycle.reload[port] = 1'b0;
        valid = 1'b0;
      end else begin
        now_cycle.credit[port] = vif.credit_in[port].valid && vc_is_sched(vif.credit_in[port].vc);
        now_cycle.out_valid[port] = vif.out_valid[port];
        now_cycle.out_flit[port] = vif.out_flit[port];
        now_cycle.reload[port] = vif.reload[port];
        valid = vif.in_valid[port];
        flit = vif.in_flit[port];
      end

      // Arrivals of this cycle; the local input's were taken at injection
      entry = announced[port];
      announced[port] = null;
      if (port != PORT_L && valid && vc_is_sched(flit.vc)) begin
        if (entry == null || entry.flit != flit) begin
          head_base_t head = head_base_t'(flit.data[HeadBaseBits-1:0]);
          entry = new();
          entry.input_port = port;
          entry.cycle = cycle;
          entry.flit = flit;
          entry.late = flit.tail;
          entry.primary = int'(head.route.primary);
          entry.bank = int'(head.epoch);
        end
        now_cycle.arrivals[port] = entry;
      end else if (port == PORT_L && entry != null) begin
        now_cycle.arrivals[port] = entry;
      end
    end
    now_cycle.epoch = vif.epoch;
    now_cycle.released[0] = vif.bank_released[0];
    now_cycle.released[1] = vif.bank_released[1];

    // Lookups for the flits of the next cycle
    for (int port = 0; port < MeshPorts; port++)
      if (vif.early_valid[port] && vc_is_sched(vif.early_flit[port].vc))
        announced[port] = look_up(port, vif.early_flit[port], cycle + 1);
    if (vif.inject_valid && vc_is_sched(vif.inject_flit.vc))
      announced[PORT_L] = look_up(PORT_L, vif.inject_flit, cycle + 1);
  endfunction

  // Payload, kind and end points unchanged; the route only on L
  function bit same_flit(flit_t sent, flit_t seen, bit route_kept);
    head_base_t sent_head = head_base_t'(sent.data[HeadBaseBits-1:0]);
    head_base_t seen_head = head_base_t'(seen.data[HeadBaseBits-1:0]);
    if (!vc_is_sched(seen.vc)) return 1'b0;
    if (sent.data[DataBits-1:HeadBaseBits] != seen.data[DataBits-1:HeadBaseBits]) return 1'b0;
    if (sent_head.epoch != seen_head.epoch || sent_head.kind != seen_head.kind ||
        sent_head.src != seen_head.src || sent_head.dst != seen_head.dst)
      return 1'b0;
    return !route_kept || sent_head.route == seen_head.route;
  endfunction

  // A head leaving on a mesh output carries the route of the next router
  function void check_route(slot_arrival entry, flit_t seen, int port, longint when, string how);
    head_base_t head = head_base_t'(seen.data[HeadBaseBits-1:0]);
    route_t     expected;
    if (port == PORT_L || table_written[entry.bank][port] >= entry.cycle - 4) return;
    expected = lookup(entry.bank, port, head.dst);
    if (head.route != expected)
      complain($sformatf("flit from input %s leaving %s on %s in cycle %0d with route %b/%0d, table %0d of bank %0d gives %b/%0d",
                         port_name(entry.input_port), how, port_name(port), when,
                         head.route.port_set, head.route.primary, port, entry.bank,
                         expected.port_set, expected.primary));
  endfunction

  // Judge the flits that arrived in cycle t, now that t + 2 is known
  function void judge(longint t);
    slot_cycle   here = history[t];
    slot_cycle   after = history[t+1];
    slot_cycle   later = history[t+2];
    slot_cycle   prior = history.exists(t - 1) ? history[t-1] : null;
    slot_cycle   older = history.exists(t - 2) ? history[t-2] : null;
    int          bypassed_to[PortCount];
    foreach (bypassed_to[port]) bypassed_to[port] = 0;

    for (int port = 0; port < PortCount; port++) begin
      slot_arrival entry = here.arrivals[port];
      int          o;
      string       doubt = "";
      string       reason = "";
      bit          take = 1'b0;
      bit          seen;
      bit          event_seen;
      bit          event_open = 1'b0;
      int          count;
      if (entry == null) continue;
      judged++;
      if (trace)
        $display("slot check: cycle %0d input %s: bank %0d output %0d late %0d ready %0d slot %0d owner %0d",
                 t, port_name(port), entry.bank, entry.primary, entry.late, entry.ready, entry.slot,
                 entry.owner);
      o = entry.primary;
      if (entry.late) late_arrivals++;

      // The guard drops a flit for a released bank, a U-turn or a dead output
      if (o < PortCount)
        entry.drop = entry.released || here.released[entry.bank] ||
            (port != PORT_L && o == port) || (o != PORT_L && here.dead[o]);

      // The conditions of the bypass, in the order of the specification
      if (o >= PortCount) begin
        doubt = "primary port out of range";
      end else if (!entry.announced) begin
        doubt = "flit with no early signal in the cycle before";
      end else begin
        take = 1'b1;
        if (entry.late) begin
          take = 1'b0;
          reason = "late mark";
        end else if (!entry.ready) begin
          take = 1'b0;
          reason = "counter not ready";
        end else if (entry.released || here.released[entry.bank]) begin
          take = 1'b0;
          reason = "bank released";
          if (entry.released != here.released[entry.bank]) doubt = "bank released around the arrival";
        end else if (entry.owner != port) begin
          take = 1'b0;
          reason = $sformatf("slot %0d owned by %0d", entry.slot, entry.owner);
        end else if (o == port) begin
          take = 1'b0;
          reason = "U-turn";
        end
        if (entry.fresh) doubt = "table written in the lookup cycle";

        // Claim of an old-epoch flit on the same output
        if (take && prior != null && entry.bank == int'(prior.epoch)) begin
          for (int other = 0; other < PortCount; other++) begin
            slot_arrival rival = here.arrivals[other];
            if (other == port || rival == null || !rival.announced || rival.late) continue;
            if (rival.primary != o || rival.bank == entry.bank || !rival.ready) continue;
            if (rival.owner != other || rival.released) continue;
            take = 1'b0;
            reason = $sformatf("old-epoch flit from %s claims %s", port_name(other), port_name(o));
            if (!(later.out_valid[o] && same_flit(rival.flit, later.out_flit[o], o == PORT_L)))
              doubt = "old-epoch claim whose flit did not take the bypass";
          end
        end
        if (prior != null && prior.epoch != here.epoch) doubt = "epoch changed at the arrival";

        // Dead output, over the cycles in which the switch may sample it
        if (o != PORT_L && older != null) begin
          if (older.dead[o] != here.dead[o] || prior.dead[o] != here.dead[o])
            doubt = "output died or came back at the arrival";
          if (here.dead[o] && take) begin
            take = 1'b0;
            reason = "output dead";
          end
        end

        // Bypass credits, with the credit of this cycle counted or not
        count = bypass_count[o];
        if (take && count >= bypass_limit(o)) begin
          take = 1'b0;
          reason = $sformatf("%0d bypass flits out on %s", count, port_name(o));
          if (here.credit[o] && count - 1 < bypass_limit(o)) doubt = "bypass credit in the arrival cycle";
        end
        if (take && !here.out_ready[o]) begin
          take = 1'b0;
          reason = "output not ready";
        end

        // Order: an older flit of this input not granted by t - 1
        foreach (waiting[port][i]) begin
          slot_arrival ahead = waiting[port][i];
          if (ahead.cycle >= t) continue;
          if (ahead.drop) begin
            if (t - ahead.cycle < DropWindow && take) doubt = "flit ahead being dropped";
            continue;
          end
          if (ahead.departure < 0 || ahead.departure > t + 1) begin
            if (take) reason = $sformatf("flit of cycle %0d still waits", ahead.cycle);
            take = 1'b0;
          end
        end
      end

      // What the switch did
      seen = o < PortCount && later.out_valid[o] && later.out_flit[o].tail == 1'b0 &&
          same_flit(entry.flit, later.out_flit[o], o == PORT_L);
      event_seen = after.events[port].valid && after.events[port].reason == EVENT_DEMOTION;
      if (doubt != "") begin
        leave_open(doubt);
      end else if (take && !seen) begin
        complain($sformatf("flit on input %s in cycle %0d (bank %0d, output %s, slot %0d) should take the bypass and is not on the output in cycle %0d",
                           port_name(port), t, entry.bank, port_name(o), entry.slot, t + 2));
      end else if (!take && seen) begin
        complain($sformatf("flit on input %s in cycle %0d (bank %0d, output %s) took the bypass, expected a demotion: %s",
                           port_name(port), t, entry.bank, port_name(o), reason));
      end

      // Demotion event: every flit without the late mark that stays in the input buffer
      if (entry.drop) event_open = 1'b1;
      if (!event_open && !seen && !entry.late && !event_seen)
        complain($sformatf("flit on input %s in cycle %0d was not bypassed (%s) and raised no demotion in cycle %0d",
                           port_name(port), t, (doubt != "") ? doubt : reason, t + 1));
      if (!event_open && (seen || entry.late) && event_seen)
        complain($sformatf("demotion raised on input %s in cycle %0d for a flit that %s", port_name(port),
                           t + 1, seen ? "took the bypass" : "arrived with the late mark"));
      if (event_seen) begin
        head_base_t head = head_base_t'(entry.flit.data[HeadBaseBits-1:0]);
        if (after.events[port].port != port_e'(port) || !vc_is_sched(after.events[port].vc) ||
            after.events[port].head != head)
          complain($sformatf("demotion on input %s in cycle %0d names port %0d, VC %0d, head %h, expected %h",
                             port_name(port), t + 1, after.events[port].port, after.events[port].vc,
                             after.events[port].head, head));
        after.events[port].valid = 1'b0;
      end

      if (seen) begin
        bypasses++;
        bypassed_to[o]++;
        entry.departure = t + 2;
        check_route(entry, later.out_flit[o], o, t + 2, "by the bypass");
        later.out_valid[o] = 1'b0;
      end else begin
        if (!entry.late) demotions++;
        if (entry.drop) drops++;
        waiting[port].push_back(entry);
      end
    end

    // Events that belong to no flit of cycle t
    for (int port = 0; port < PortCount; port++)
      if (after.events[port].valid && after.events[port].reason == EVENT_DEMOTION)
        complain($sformatf("demotion on input %s in cycle %0d with no scheduled flit arriving in cycle %0d",
                           port_name(port), t + 1, t));

    // Bypass counts into cycle t + 1
    for (int port = 0; port < PortCount; port++) begin
      bit taken = here.credit[port] && bypass_count[port] > 0;
      bypass_count[port] += bypassed_to[port] - int'(taken);
      if (here.reload[port]) bypass_count[port] = 0;
    end
  endfunction

  // Scheduled flits leaving from the input buffer, in arrival order per
  // input and output, with the late mark
  function void buffer_departures(slot_cycle now_cycle);
    for (int port = 0; port < PortCount; port++) begin
      flit_t flit = now_cycle.out_flit[port];
      bit    found = 1'b0;
      if (!now_cycle.out_valid[port] || !vc_is_sched(flit.vc)) continue;
      for (int input_port = 0; input_port < PortCount && !found; input_port++) begin
        foreach (waiting[input_port][i]) begin
          slot_arrival entry = waiting[input_port][i];
          if (entry.departure >= 0 || entry.primary != port ||
              !same_flit(entry.flit, flit, port == PORT_L))
            continue;
          found = 1'b1;
          departures++;
          entry.departure = cycle;
          if (!flit.tail)
            complain($sformatf("flit from input %s (arrived in cycle %0d) left %s in cycle %0d without the late mark",
                               port_name(input_port), entry.cycle, port_name(port), cycle));
          for (int j = 0; j < i; j++)
            if (waiting[input_port][j].departure < 0 && !waiting[input_port][j].drop &&
                waiting[input_port][j].primary == port)
              complain($sformatf("flit from input %s (arrived in cycle %0d) left %s in cycle %0d ahead of one that arrived in cycle %0d",
                                 port_name(input_port), entry.cycle, port_name(port), cycle,
                                 waiting[input_port][j].cycle));
          check_route(entry, flit, port, cycle, "from the buffer");
          break;
        end
      end
    end

    // Flits that left, and drops past their window
    for (int port = 0; port < PortCount; port++)
      while (waiting[port].size() > 0 &&
             (waiting[port][0].departure >= 0 && waiting[port][0].departure < cycle - 4 ||
              waiting[port][0].drop && waiting[port][0].cycle < cycle - DropWindow))
        void'(waiting[port].pop_front());
  endfunction

  // Once a cycle, after the testbench has driven this cycle's inputs
  function void step();
    slot_cycle now_cycle;
    cycle++;
    if (!vif.rst_n) begin
      if (!in_reset) clear();
      in_reset = 1'b1;
      return;
    end
    in_reset = 1'b0;
    now_cycle = new();
    registers();
    time_starts();
    record(now_cycle);
    history[cycle] = now_cycle;
    if (history.exists(cycle - 2) && history.exists(cycle - 1)) judge(cycle - 2);
    buffer_departures(now_cycle);
    live_before = vif.bank_live;
    if (history.exists(cycle - 4)) history.delete(cycle - 4);
  endfunction

  function void report();
    int held = 0;
    foreach (waiting[port]) foreach (waiting[port][i]) if (waiting[port][i].departure < 0) held++;
    $display("slot check: %0d scheduled flits judged, %0d bypassed, %0d demoted, %0d with the late mark, %0d dropped, %0d left the buffer, %0d still held, %0d left open, %0d register answers",
             judged, bypasses, demotions, late_arrivals, drops, departures, held, open_cases,
             register_checks);
    foreach (open_reasons[reason]) $display("slot check: open, %s: %s", reason, open_reasons[reason]);
  endfunction
endclass
