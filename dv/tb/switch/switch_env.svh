// Sources, sinks, register bus and scoreboard, stepped once per cycle

class switch_env;
  virtual tb_switch_if vif;
  switch_model         model;
  switch_scoreboard    sb;
  switch_source        sources[PortCount];
  switch_sink          sinks[PortCount];
  switch_regbus        regbus;
  switch_slots         slots;
  int                  guard_ready_rate;
  longint              cycle;
  int                  cycles_after_reset;
  bit                  in_reset;
  longint              release_cycle;
  longint              credit_cycle[PortCount];
  longint              event_cycle[PortCount];
  longint              error_rise_cycle;
  bit                  error_valid_before;

  function new(virtual tb_switch_if vif_value);
    vif = vif_value;
    model = new();
    sb = new(model);
    regbus = new(vif);
    slots = new(vif, model);
    for (int port = 0; port < PortCount; port++) begin
      sources[port] = new(port, vif, model, sb);
      sinks[port] = new(port, vif, model, sb);
      slots.sources[port] = sources[port];
    end
    guard_ready_rate = 100;
    in_reset = 1'b1;
  endfunction

  // Everything in flight is lost when the switch resets
  function void reset();
    sb.reset();
    regbus.reset();
    model.reset_registers();
    slots.reset();
    foreach (sources[port]) sources[port].reset();
    foreach (sinks[port]) sinks[port].reset();
  endfunction

  function void drive_idle();
    foreach (sources[port]) sources[port].drive_idle();
    foreach (sinks[port]) sinks[port].drive_idle();
    vif.reg_req = '0;
    vif.guard_error_ready = 1'b0;
  endfunction

  // Outputs that must stay quiet in reset and in the first cycle after it
  function void check_quiet();
    check(vif.out_valid == '0 && !vif.eject_valid && !vif.inject_credit.valid &&
          !vif.guard_error_valid && !vif.reg_rsp.ready,
          $sformatf("output active %0d cycles after reset: out_valid %b eject %b", cycles_after_reset,
                    vif.out_valid, vif.eject_valid));
    foreach (vif.credit_out[port]) begin
      check(!vif.credit_out[port].valid, $sformatf("credit on input %s %0d cycles after reset",
                                                   port_name(port), cycles_after_reset));
    end
    foreach (vif.events[port]) begin
      check(!vif.events[port].valid, $sformatf("event on input %s %0d cycles after reset",
                                               port_name(port), cycles_after_reset));
    end
  endfunction

  function void step();
    cycle++;
    now = cycle;
    if (!vif.rst_n) begin
      if (!in_reset) reset();
      in_reset = 1'b1;
      cycles_after_reset = 0;
      drive_idle();
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      cycles_after_reset = 0;
      release_cycle = cycle;
    end else begin
      cycles_after_reset++;
    end
    if (cycles_after_reset < 2) check_quiet();

    // Outputs of this cycle
    foreach (sinks[port]) sinks[port].step(cycle);
    for (int port = 0; port < PortCount; port++) begin
      if (vif.events[port].valid) sb.event_seen(port, vif.events[port]);
    end
    vif.guard_error_ready = $urandom_range(99) < guard_ready_rate;
    if (vif.guard_error_valid && vif.guard_error_ready) sb.error_head_seen(vif.guard_error_head);
    if (vif.guard_error_valid && !error_valid_before) error_rise_cycle = cycle;
    error_valid_before = vif.guard_error_valid && !vif.guard_error_ready;
    for (int port = 0; port < PortCount; port++) begin
      if (vif.events[port].valid) event_cycle[port] = cycle;
    end
    for (int port = 0; port < MeshPorts; port++) begin
      if (vif.credit_out[port].valid) credit_cycle[port] = cycle;
    end
    if (vif.inject_credit.valid) credit_cycle[PORT_L] = cycle;

    // Inputs of this cycle
    slots.drive_time(cycle);
    slots.decide(cycle);
    foreach (sources[port]) begin
      sources[port].step(cycle);
      sources[port].sample(1'b1);
    end
    slots.finish(cycle);
    regbus.step();
  endfunction

  function bit quiet();
    int busy;
    busy = sb.pending() + slots.pending();
    foreach (sources[port]) busy += sources[port].queued() + sources[port].in_buffer();
    foreach (sinks[port]) if (!sinks[port].withhold) busy += sinks[port].held_total();
    return busy == 0 && regbus.idle();
  endfunction

  // Packet builder. The tag in the top bits names the packet and flit.
  function switch_packet make_packet(int port, int vc, tile_xy_t dst, route_t route, int length,
                                     bit ordered = 1'b0, bit epoch = 1'b0,
                                     bit poisoned_tail = 1'b0);
    switch_packet pkt;
    head_t        head;
    data_t        data;
    msg_class_e   cls;
    pkt = new();
    pkt.id = sb.allocate_id();
    pkt.port = port;
    pkt.vc = vc_t'(vc);
    pkt.sched = vc_is_sched(vc_t'(vc));
    cls = vc_class(vc_t'(vc));
    head = '0;
    head.base.epoch = epoch;
    if (pkt.sched) head.base.kind = KIND_SCHED;
    else if (cls == CLASS_RSP) head.base.kind = kind_e'($urandom_range(0, 1) ? 8 : 9);
    else if (ordered) head.base.kind = kind_e'($urandom_range(1, 2));
    else head.base.kind = KIND_READ_REQ;
    head.base.src.x = coord_t'($urandom_range(0, int'(model.mesh_max.x)));
    head.base.src.y = coord_t'($urandom_range(0, int'(model.mesh_max.y)));
    head.base.dst = dst;
    head.base.route = route;
    head.ordered = ordered;
    head.id = IdBits'($urandom);
    head.tag = TagBits'($urandom);
    head.len = LenBits'(length - 1);
    head.addr = AddrBits'({$urandom, $urandom});
    head.addr[IdTagBits-1:0] = IdTagBits'(pkt.id);
    pkt.head = head;
    for (int index = 0; index < length; index++) begin
      flit_t flit;
      for (int word = 0; word < DataBits / 32; word++) data[word*32+:32] = $urandom;
      if (index == 0 && pkt.sched) data[HeadBaseBits-1:0] = head.base;
      else if (index == 0) data[HeadBits-1:0] = head;
      data[DataBits-1-:TagBits] = {IdTagBits'(pkt.id), 8'(index)};
      flit.vc = vc_t'(vc);
      flit.data = data;
      flit.head = index == 0 || (pkt.sched) || (poisoned_tail && index == length - 1);
      flit.tail = index == length - 1;
      if (pkt.sched) flit.tail = $urandom_range(0, 1);
      pkt.flits.push_back(flit);
    end
    return pkt;
  endfunction
endclass
