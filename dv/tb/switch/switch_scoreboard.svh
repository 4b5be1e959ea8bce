// Delivery, drop, event and error-head checks

// Heads leaving the switch, with the slot outcome of every scheduled flit
covergroup switch_cover with function sample (int in_port, int out_port, int out_vc, int traffic,
                                              bit sched, bit bypass);
  in_point: coverpoint in_port {bins port[] = {[0 : PortCount - 1]};}
  out_point: coverpoint out_port {bins port[] = {[0 : PortCount - 1]};}
  vc_point: coverpoint out_vc {bins vc[] = {[0 : VcCount - 1]};}
  class_point: coverpoint traffic {bins request = {0}; bins response = {1}; bins scheduled = {2};}
  slot_point: coverpoint bypass iff (sched) {bins demoted = {0}; bins hit = {1};}
  port_pair: cross in_point, out_point;
  class_vc: cross class_point, vc_point;
endgroup

class switch_scoreboard;
  switch_cover  points;
  switch_model  model;
  switch_packet live[int unsigned];
  switch_packet dropped[int unsigned];
  switch_packet open_packet[PortCount][VcCount];
  int           last_arrival[string];
  switch_packet expected_events[PortCount][VcCount][$];
  switch_packet expected_errors[PortCount][VcCount][$];
  switch_packet delivered_log[$];
  bit           keep_log;
  int           delivered;
  int           drops;
  int           flits_checked;
  int           lost_to_reset;
  int           interleaved;
  int           fallbacks;
  int unsigned  last_id[PortCount];
  int unsigned  next_id;

  function new(switch_model model_value);
    model = model_value;
    next_id = 1;
    points = new();
  endfunction

  function int unsigned allocate_id();
    int unsigned id;
    do begin
      id = next_id;
      next_id = next_id == (1 << IdTagBits) - 1 ? 1 : next_id + 1;
    end while (live.exists(id) || dropped.exists(id));
    return id;
  endfunction

  // Head entered the switch: predict and record
  function void head_sent(switch_packet pkt);
    model.predict(pkt);
    pkt.escape_wait = model.escape_wait;
    if (pkt.drop == EVENT_NONE) begin
      live[pkt.id] = pkt;
    end else begin
      dropped[pkt.id] = pkt;
      expected_events[pkt.port][pkt.vc].push_back(pkt);
      if (pkt.error_head) expected_errors[pkt.port][pkt.vc].push_back(pkt);
      drops++;
    end
  endfunction

  // A head that has not left when its output dies is judged again
  function void predict_again(switch_packet pkt);
    if (!live.exists(pkt.id) || pkt.received != 0) return;
    live.delete(pkt.id);
    head_sent(pkt);
  endfunction

  // Expected output flit: new VC, and the next-hop route in a head
  function flit_t expected_flit(switch_packet pkt, int index, int output_port, vc_t out_vc);
    flit_t flit;
    flit = pkt.flits[index];
    flit.vc = out_vc;
    if (index == 0) flit.data[RouteBits-1:0] = pkt.next_route[output_port];
    // A scheduled flit that left through the crossbar carries the late mark
    if (pkt.sched && !pkt.bypass) flit.tail = 1'b1;
    return flit;
  endfunction

  function void receive(int output_port, flit_t flit, longint cycle);
    int unsigned  id;
    int           index;
    switch_packet pkt;
    flit_t        expected;
    string        key;

    flits_checked++;
    id = int'(flit.data[DataBits-1-:IdTagBits]);
    index = int'(flit.data[DataBits-IdTagBits-1-:TagBits-IdTagBits]);
    if (flit.vc >= VcCount) begin
      fail($sformatf("output %s: flit on VC %0d", port_name(output_port), flit.vc));
      return;
    end
    if (dropped.exists(id)) begin
      fail($sformatf("output %s: flit %0d of dropped %s", port_name(output_port), index,
                     dropped[id].describe()));
      return;
    end
    if (!live.exists(id)) begin
      fail($sformatf("output %s VC %0d: flit of unknown or finished packet %0d index %0d",
                     port_name(output_port), flit.vc, id, index));
      return;
    end
    pkt = live[id];
    if (last_id[output_port] != id && live.exists(last_id[output_port])) interleaved++;
    last_id[output_port] = id;
    if (index != pkt.received || index >= pkt.length()) begin
      fail($sformatf("output %s: flit %0d of %s, expected flit %0d", port_name(output_port), index,
                     pkt.describe(), pkt.received));
      return;
    end

    if (index == 0) begin
      if (!pkt.allowed[output_port][flit.vc]) begin
        fail($sformatf("%s left on output %s VC %0d, not allowed", pkt.describe(),
                       port_name(output_port), flit.vc));
      end
      if (open_packet[output_port][flit.vc] != null) begin
        fail($sformatf("%s started on output %s VC %0d inside open packet %0d", pkt.describe(),
                       port_name(output_port), flit.vc, open_packet[output_port][flit.vc].id));
      end
      pkt.out_port = output_port;
      pkt.out_vc = flit.vc;
      if (!pkt.sched && !pkt.head.ordered && !vc_is_escape(pkt.vc) && vc_is_escape(flit.vc)) begin
        longint arrived;
        fallbacks++;
        arrived = pkt.sent_cycle[0] + (pkt.port == PORT_L ? 1 : 0);
        if (cycle < arrived + 3 + longint'(pkt.escape_wait)) begin
          fail($sformatf("%s fell back %0d cycles after arrival, escape wait %0d", pkt.describe(),
                         cycle - arrived, pkt.escape_wait));
        end
      end
      key = $sformatf("%0d.%0d.%0d.%0d", pkt.port, pkt.vc, output_port, flit.vc);
      if (last_arrival.exists(key) && last_arrival[key] >= pkt.arrival_index) begin
        fail($sformatf("%s overtook arrival_index %0d on output %s VC %0d", pkt.describe(),
                       last_arrival[key], port_name(output_port), flit.vc));
      end
      last_arrival[key] = pkt.arrival_index;
      points.sample(pkt.port, output_port, int'(flit.vc),
                    pkt.sched ? 2 : int'(vc_class(vc_t'(flit.vc))), pkt.sched, pkt.bypass);
      if (!pkt.sched && pkt.length() > 1) open_packet[output_port][flit.vc] = pkt;
    end else if (output_port != pkt.out_port || flit.vc != pkt.out_vc) begin
      fail($sformatf("flit %0d of %s on output %s VC %0d, head left on %s VC %0d", index,
                     pkt.describe(), port_name(output_port), flit.vc, port_name(pkt.out_port),
                     pkt.out_vc));
    end

    expected = expected_flit(pkt, index, pkt.out_port, pkt.out_vc);
    if (flit !== expected) begin
      fail($sformatf("flit %0d of %s on output %s: head %b tail %b vc %0d route %h, expected head %b tail %b vc %0d route %h%s",
                     index, pkt.describe(), port_name(output_port), flit.head, flit.tail, flit.vc,
                     flit.data[RouteBits-1:0], expected.head, expected.tail, expected.vc,
                     expected.data[RouteBits-1:0],
                     flit.data[DataBits-1:RouteBits] !== expected.data[DataBits-1:RouteBits] ?
                     ", data differs" : ""));
    end
    // An injected flit reaches the local input one cycle after it is sent
    if (pkt.sched) begin
      longint arrived;
      arrived = pkt.sent_cycle[0] + (pkt.port == PORT_L ? 1 : 0);
      if (pkt.bypass && cycle != arrived + 2) begin
        fail($sformatf("%s took the bypass and left %0d cycles after arrival, expected 2",
                       pkt.describe(), cycle - arrived));
      end
      if (!pkt.bypass && cycle < arrived + 3) begin
        fail($sformatf("%s was demoted and left %0d cycles after arrival", pkt.describe(),
                       cycle - arrived));
      end
    end
    pkt.out_cycle.push_back(cycle);
    pkt.received++;
    if (pkt.received == pkt.length()) begin
      pkt.done_cycle = cycle;
      if (open_packet[output_port][flit.vc] == pkt) open_packet[output_port][flit.vc] = null;
      live.delete(id);
      delivered++;
      if (keep_log) delivered_log.push_back(pkt);
    end
  endfunction

  // Drops of one input VC are reported in order, VCs in any order
  function void event_seen(int port, log_event_t event_value);
    switch_packet pkt;
    int           vc;
    vc = int'(event_value.vc);
    if (vc >= VcCount || expected_events[port][vc].size() == 0) begin
      fail($sformatf("input %s: unexpected event reason %0d vc %0d dst (%0d,%0d)", port_name(port),
                     event_value.reason, event_value.vc, event_value.head.dst.x,
                     event_value.head.dst.y));
      return;
    end
    pkt = expected_events[port][vc].pop_front();
    pkt.done_cycle = now;
    check(event_value.reason == pkt.drop && event_value.port == port_e'(port) &&
          event_value.head == pkt.seen_head.base,
          $sformatf("input %s: event reason %0d port %0d vc %0d head %h, expected reason %0d head %h for %s",
                    port_name(port), event_value.reason, event_value.port, event_value.vc,
                    event_value.head, pkt.drop, pkt.seen_head.base, pkt.describe()));
  endfunction

  function void error_head_seen(head_t head);
    for (int port = 0; port < PortCount; port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        if (expected_errors[port][vc].size() != 0 && expected_errors[port][vc][0].seen_head == head) begin
          void'(expected_errors[port][vc].pop_front());
          return;
        end
      end
    end
    fail($sformatf("guard error head for addr %h dst (%0d,%0d) kind %0d matches no expected head",
                   head.addr, head.base.dst.x, head.base.dst.y, head.base.kind));
  endfunction

  function int errors_waiting(int port);
    int count = 0;
    foreach (expected_errors[port][vc]) count += expected_errors[port][vc].size();
    return count;
  endfunction

  function int pending();
    int count;
    count = live.size();
    foreach (expected_events[port, vc]) count += expected_events[port][vc].size();
    foreach (expected_errors[port, vc]) count += expected_errors[port][vc].size();
    return count;
  endfunction

  function void report_pending();
    foreach (live[id]) begin
      fail($sformatf("%s not delivered, %0d of %0d flits out", live[id].describe(),
                     live[id].received, live[id].length()));
    end
    foreach (expected_events[port, vc]) begin
      foreach (expected_events[port][vc][index]) begin
        fail($sformatf("no event for dropped %s, reason %0d",
                       expected_events[port][vc][index].describe(),
                       expected_events[port][vc][index].drop));
      end
    end
    foreach (expected_errors[port, vc]) begin
      foreach (expected_errors[port][vc][index]) begin
        fail($sformatf("no guard error head for dropped %s",
                       expected_errors[port][vc][index].describe()));
      end
    end
  endfunction

  function void reset();
    lost_to_reset += live.size();
    live.delete();
    dropped.delete();
    foreach (open_packet[o, v]) open_packet[o][v] = null;
    last_arrival.delete();
    foreach (expected_events[port, vc]) expected_events[port][vc].delete();
    foreach (expected_errors[port, vc]) expected_errors[port][vc].delete();
  endfunction
endclass
