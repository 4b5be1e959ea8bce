// Scheduled senders, hop tracking and latency histograms

virtual class sched_base_test extends time_base_test;
  lny_schedule schedule;
  string       schedule_path = "tests/sched/ring4.slt";
  int          reservation;
  int          flit_target = 200;
  int          next_serial;

  // Launch and path of every flit in flight, by serial number
  typedef struct {
    int              flow;
    int              bank;
    int              src;
    int              dst;
    longint unsigned launch;
    int              here;
    int              input_port;
    bit              late_mark;
    longint unsigned arrival;
    longint          arrival_ps;
    int              hops;
    bit              delivered;
    bit              delivered_late;
    bit              handed_late;
    bit              injected_late;
    int              from_tile;
    int              from_output;
    bit              marked;
  } sched_flit_t;

  // Scheduled flits of one router input in arrival order, until they and
  // every flit ahead of them have left
  typedef struct {
    int              serial;
    longint unsigned arrival;
    longint unsigned departure;
    bit              left;
    bit              behind;
  } input_entry_t;

  // Scheduled flits sent on one output, until their credit is surely back
  typedef struct {
    int              serial;
    longint unsigned departure;
    bit              released;
    longint unsigned release_time;
  } output_entry_t;

  sched_flit_t flits     [int];
  int          injected;
  int          delivered;
  int          hops_measured;
  int          deviations;
  int          demoted;
  int          late;
  int          excused;
  int          model_checked;
  int          histogram [int][int];
  int          best_effort_seen;
  longint      head_arrival[longint];

  // Order of every flow and every router input, and the demotions seen
  longint unsigned last_launch [longint];
  input_entry_t    input_queue [int][$];
  output_entry_t   output_queue[int][$];
  int              credit_demotions;
  int              order_checks;
  int              order_errors;
  int              demotions_at   [int];
  int              injected_at    [int];
  int              late_at        [int];
  int              delivered_at   [int];
  int              cascades;
  bit              taken_as_dropped [int];

  // Scheduled flits of each local input while they may hold one of the
  // NI's credits of the scheduled VC, by tile and serial
  typedef struct {
    longint unsigned arrival;
    longint unsigned departure;
    bit              left;
  } local_entry_t;

  local_entry_t    local_held [int][int];

  localparam int ClassScheduled = 0;
  localparam int ClassRequest = 1;
  localparam int ClassResponse = 2;

  // The cycles a credit of a departed flit may still take to reach the NI
  localparam int CreditReturn = 2;

  bit          trace_sched;

  virtual function void configure();
    load_permille = 1000;
    txns_per_tile = 1 << 30;
    void'($value$plusargs("sched=%s", schedule_path));
    void'($value$plusargs("sched_flits=%d", flit_target));
    trace_sched = $test$plusargs("sched_trace");
  endfunction

  virtual function void prepare();
    int limit = BufferFlits - 2 * (VcCount - 1);
    super.prepare();
    schedule = new(rows, cols, link_latency);
    for (int bank = 0; bank < 2; bank++) begin
      if (!schedule.load(schedule_path, bank)) $fatal(1, "%s", schedule.error_text);
      if (!schedule.derive(route, bank)) $fatal(1, "%s", schedule.error_text);
    end
    reservation = schedule.reservation(0);
    if (reservation > limit)
      $fatal(1, "%s needs a scheduled reservation of %0d at L = %0d, the build gives %0d",
             schedule_path, reservation, link_latency, limit);
    $display("schedule %s: %0d flows, length %0d, L %0d, scheduled reservation %0d",
             schedule_path, schedule.flows[0].size(), schedule.length[0], link_latency,
             reservation);
  endfunction

  // Slot tables and lengths of one bank on every live tile
  task write_slots(int bank);
    for (int tile = 0; tile < tiles; tile++) begin
      if (!map.tile_alive(tile)) continue;
      for (int output_port = 0; output_port < OutputCount; output_port++) begin
        for (int slot = 0; slot < SlotEntries; slot++) begin
          int owner = schedule.owner_of(bank, tile, output_port, slot);
          if (owner != Unowned)
            post_write(tile, slot_entry_register(bank, output_port, slot), reg_data_t'(owner));
        end
        post_write(tile, slot_length_register(bank, output_port),
                   reg_data_t'(schedule.length[bank]));
      end
    end
    wait_posted();
  endtask

  task check_ready();
    wait_cycles(80);
    for (int t = 0; t < tiles; t++) begin
      reg_data_t ready;
      if (!map.tile_alive(t)) continue;
      read_register(t, RegSlotReady, ready);
      if (ready[4:0] != 5'h1F || ready[12:8] != 5'h1F)
        fail($sformatf("tile %0d: SLOT_READY %h after the lengths were written", t, ready));
    end
  endtask

  virtual task setup();
    sync_with_cut();
    write_all(RegRouterBase + reg_addr_t'(VcSched), reg_data_t'(reservation));
    write_slots(0);
    write_slots(1);
    check_ready();
  endtask

  // The flits of one period of a bank's schedule, handed to the cores'
  // senders in tb_mesh, which give each to the NI shortly before its launch
  // time. Only launch times below limit are sent.
  function void feed(int bank, longint unsigned period, longint unsigned limit = '1);
    foreach (schedule.flows[bank][i]) begin
      sched_flow_t     flow = schedule.flows[bank][i];
      longint unsigned launch = period * longint'(schedule.length[bank]) + longint'(flow.slot);
      sched_flit_t     flit;
      sched_send_t     send;
      if (launch >= limit || !keep_flit(bank, flow, launch)) continue;
      flit.flow = flow.index;
      flit.bank = bank;
      flit.src = flow.src;
      flit.dst = flow.dst;
      flit.launch = launch;
      flit.here = -1;
      flit.from_tile = -1;
      send.launch = launch;
      send.dst = flow.dst;
      send.serial = next_serial;
      send.lead = handover_lead(bank, flow, launch);
      flit.handed_late = send.lead != 0;
      flits[next_serial] = flit;
      begin
        int place = sched_sends[flow.src].size();
        while (place > 0 && sched_sends[flow.src][place-1].launch > launch) place--;
        sched_sends[flow.src].insert(place, send);
      end
      next_serial++;
    end
  endfunction

  // Flits go out two periods ahead, until enough have been delivered
  task send_periods(int bank, longint unsigned first, longint unsigned last,
                    longint unsigned limit = '1);
    for (longint unsigned period = first; period < last; period++) begin
      if (delivered >= flit_target || cycle >= cycle_limit - 2000) break;
      if (period * longint'(schedule.length[bank]) < time_of(root) + 64) continue;
      wait_time(root, (period > 2) ? (period - 2) * longint'(schedule.length[bank]) : 0);
      feed(bank, period, limit);
      between_periods();
    end
  endtask

  virtual task between_periods();
  endtask

  // Flits that a test leaves out of a period
  virtual function bit keep_flit(int bank, sched_flow_t flow, longint unsigned launch);
    return 1;
  endfunction

  // Cycles before its launch time that the core hands a flit to the NI, or
  // 0 for the sender's usual lead
  virtual function int handover_lead(int bank, sched_flow_t flow, longint unsigned launch);
    return 0;
  endfunction

  // Flits that a test allows to miss their schedule
  virtual function bit excused_flit(int serial);
    return 0;
  endfunction

  function void deviation(int serial, string text);
    if (excused_flit(serial)) begin
      excused++;
      return;
    end
    deviations++;
    if (deviations <= 10) fail(text);
  endfunction

  function void count_latency(int class_index, longint value);
    if (!histogram[class_index].exists(int'(value))) histogram[class_index][int'(value)] = 0;
    histogram[class_index][int'(value)]++;
  endfunction

  // A scheduled flit seen at a router input boundary: one hop after its
  // previous boundary, in the two routers' own times
  function void arrive(int serial, int tile, int input_port, bit late_mark, longint unsigned now,
                       longint now_ps, string where);
    sched_flit_t  flit;
    input_entry_t entry;
    if (!flits.exists(serial)) begin
      fail($sformatf("tile %0d %s: scheduled flit with unknown serial %0d", tile, where, serial));
      return;
    end
    flit = flits[serial];
    if (trace_sched)
      $display("cycle %0d: flit %0d (flow %0d, tile %0d to %0d, launch %0d) arrives at tile %0d %s at %0d%s",
               cycle, serial, flit.flow, flit.src, flit.dst, flit.launch, tile, where, now,
               late_mark ? ", late" : "");
    check_order(flit, serial, tile, $sformatf("reached tile %0d", tile));
    entry.serial = serial;
    entry.arrival = now;
    input_queue[tile*PortCount+input_port].push_back(entry);
    if (flit.here >= 0) begin
      longint hop = longint'(now - flit.arrival);
      hops_measured++;
      count_latency(ClassScheduled, hop);
      if (hop != schedule.hop_cycles())
        deviation(serial, $sformatf(
                  "flit %0d (tile %0d to %0d): hop from %0d to %0d took %0d cycles, expected %0d",
                  serial, flit.src, flit.dst, flit.here, tile, hop, schedule.hop_cycles()));
      if (!time_model.near_cut(tile) && !time_model.near_cut(flit.here)) begin
        longint expected = time_model.hop_time(flit.here, tile, schedule.hop_cycles());
        model_checked++;
        if (now_ps - flit.arrival_ps != expected)
          deviation(serial, $sformatf("flit %0d: hop from %0d to %0d took %0d ps, the model says %0d ps",
                                      serial, flit.here, tile, now_ps - flit.arrival_ps, expected));
      end
    end else if (now != flit.launch) begin
      late++;
      // Nested, because the simulator may call a function of an && before
      // testing the operands ahead of it
      if (late_mark && !flit.handed_late) begin
        if (late_injection(serial, tile, local_credits(tile, flit.launch) >= reservation)) begin
          flit.marked = 1;
          flits[serial].marked = 1;
        end
      end
      deviation(serial, $sformatf("flit %0d (tile %0d to %0d) entered tile %0d at time %0d, its launch time is %0d",
                                  serial, flit.src, flit.dst, tile, now, flit.launch));
    end
    if (flit.here < 0) begin
      local_entry_t held;
      held.arrival = now;
      held.left = 0;
      local_held[tile][serial] = held;
      flit.injected_late = late_mark;
    end
    flit.here = tile;
    flit.input_port = input_port;
    flit.late_mark = late_mark;
    flit.arrival = now;
    flit.arrival_ps = now_ps;
    flit.hops++;
    flits[serial] = flit;
  endfunction

  // Flits of one flow (source, destination) reach every router and the
  // destination core in launch order. Place -1 is the core.
  function void check_order(sched_flit_t flit, int serial, int place, string what);
    longint key = (longint'(flit.src) * 65536 + longint'(flit.dst)) * 65536 + longint'(place + 1);
    order_checks++;
    if (last_launch.exists(key) && flit.launch <= last_launch[key]) begin
      order_errors++;
      if (order_errors <= 10)
        fail($sformatf("flit %0d (tile %0d to %0d, launch %0d) %s after a flit of its flow launched at %0d",
                       serial, flit.src, flit.dst, flit.launch, what, last_launch[key]));
    end else begin
      last_launch[key] = flit.launch;
    end
  endfunction

  // Scheduled flits of one router input leave in arrival order, the bypass
  // included. A flit that leaves while a flit that arrived after it has
  // already left was overtaken.
  function void input_departure(int serial, int tile, int input_port, longint unsigned now,
                                output bit behind_waiting, output bit behind_departed,
                                output int ahead[$]);
    int index = tile * PortCount + input_port;
    int found = -1;
    behind_waiting = 0;
    behind_departed = 0;
    ahead.delete();
    foreach (input_queue[index][i])
      if (input_queue[index][i].serial == serial && !input_queue[index][i].left) found = i;
    if (found < 0) return;
    for (int i = found + 1; i < input_queue[index].size(); i++)
      if (input_queue[index][i].left) begin
        order_errors++;
        if (order_errors <= 10)
          fail($sformatf("tile %0d input %s: flit %0d (arrived at %0d) left at %0d, after flit %0d that arrived at %0d and left at %0d",
                         tile, port_name(input_port), serial, input_queue[index][found].arrival, now,
                         input_queue[index][i].serial, input_queue[index][i].arrival,
                         input_queue[index][i].departure));
        break;
      end

    // This flit arrived behind one still waiting for its grant when a flit
    // ahead leaves two or more cycles after that arrival (condition 9).
    // Each departure marks the flits behind it that it held up.
    behind_departed = input_queue[index][found].behind;
    behind_waiting = behind_departed;
    for (int i = 0; i < found; i++)
      if (!input_queue[index][i].left) begin
        behind_waiting = 1;
        ahead.push_back(input_queue[index][i].serial);
      end
    input_queue[index][found].left = 1;
    input_queue[index][found].departure = now;
    for (int i = found + 1; i < input_queue[index].size(); i++)
      if (now >= input_queue[index][i].arrival + BypassCycles) input_queue[index][i].behind = 1;

    // Entries that left behind everything ahead of them are done. A flit
    // that never leaves (lost in a reset) is let go after a long wait.
    while (input_queue[index].size() > 0 &&
           (input_queue[index][0].left || now > input_queue[index][0].arrival + 20000))
      void'(input_queue[index].pop_front());
  endfunction

  // Flits sent on an output whose credit may still be out. The credit of
  // such a flit is released downstream at its arrival when it takes the
  // bypass there, and otherwise when it leaves that router, and it is back
  // within one scheduled credit loop (L + 9 cycles) after that.
  function void output_departure(int serial, int tile, int output_port, longint unsigned now);
    int            index = tile * PortCount + output_port;
    output_entry_t entry;
    entry.serial = serial;
    entry.departure = now;

    // The NI frees a slot of its ejection buffer as the core takes the
    // flit, at once here
    entry.released = output_port == int'(PORT_L);
    entry.release_time = now + 1;
    output_queue[index].push_back(entry);
    while (output_queue[index].size() > 0 &&
           ((output_queue[index][0].released &&
             now > output_queue[index][0].release_time + longint'(link_latency + 9)) ||
            now > output_queue[index][0].departure + 20000))
      void'(output_queue[index].pop_front());
  endfunction

  function void credit_release(int serial, int tile, int output_port,
                              longint unsigned release_time);
    int index = tile * PortCount + output_port;
    foreach (output_queue[index][i])
      if (output_queue[index][i].serial == serial) begin
        output_queue[index][i].released = 1;
        output_queue[index][i].release_time = release_time;
      end
  endfunction

  // The NI finds no scheduled credit only while at least its reserved
  // flits of that VC are in the local input. Flits that have left are
  // counted until their credit is surely back.
  function int local_credits(int tile, longint unsigned due);
    int held = 0;
    int done[$];
    if (!local_held.exists(tile)) return 0;
    foreach (local_held[tile][serial]) begin
      local_entry_t entry = local_held[tile][serial];
      if (entry.arrival >= due) continue;
      if (entry.left && entry.departure + CreditReturn < due) done.push_back(serial);
      else if (!entry.left && due > entry.arrival + 20000) done.push_back(serial);
      else held++;
    end
    foreach (done[i]) local_held[tile].delete(done[i]);
    return held;
  endfunction

  // Condition 7 can fail for a flit arriving in cycle t only when the
  // flits sent on its output with credits possibly still out reach the
  // bypass limit (R - min(R, 2) on a mesh output, the NI's four on L)
  function bit credits_short(int tile, int output_port, longint unsigned t);
    int index = tile * PortCount + output_port;
    int limit = (output_port == int'(PORT_L)) ? 4 : reservation - ((reservation < 2) ? reservation : 2);
    int out = 0;
    foreach (output_queue[index][i]) begin
      output_entry_t entry = output_queue[index][i];
      if (entry.departure > t + 1) continue;
      if (!entry.released || t <= entry.release_time + longint'(link_latency + 9)) out++;
    end
    return out >= limit;
  endfunction

  // A scheduled flit leaving a router must leave two cycles after it came.
  // One that arrived without the late mark and leaves later was demoted
  // there, which the router counts.
  function void leave(int serial, int tile, int output_port, longint unsigned now, string where);
    sched_flit_t flit;
    bit          behind_waiting;
    bit          behind_departed;
    int          ahead[$];
    bit          credit_short;
    if (taken_as_dropped.exists(serial))
      fail($sformatf("tile %0d %s: flit %0d leaves, but a flit behind it took the bypass as if it had been dropped",
                     tile, where, serial));
    if (!flits.exists(serial) || flits[serial].here != tile) begin
      deviation(serial, $sformatf("tile %0d %s: scheduled flit %0d leaves without having arrived",
                                  tile, where, serial));
      return;
    end
    flit = flits[serial];
    if (trace_sched)
      $display("cycle %0d: flit %0d leaves tile %0d %s at %0d", cycle, serial, tile, where, now);
    input_departure(serial, tile, flit.input_port, now, behind_waiting, behind_departed, ahead);
    if (flit.input_port == int'(PORT_L) && local_held.exists(tile) &&
        local_held[tile].exists(serial)) begin
      local_held[tile][serial].left = 1;
      local_held[tile][serial].departure = now;
    end
    credit_short = credits_short(tile, output_port, flit.arrival);
    output_departure(serial, tile, output_port, now);
    if (flit.from_tile >= 0)
      credit_release(serial, flit.from_tile, flit.from_output,
                     (now == flit.arrival + BypassCycles) ? flit.arrival + 1 : now);
    flits[serial].from_tile = tile;
    flits[serial].from_output = output_port;
    if (now == flit.arrival + BypassCycles) begin
      if (must_demote(serial, tile))
        fail($sformatf("flit %0d took the bypass at tile %0d, where its slot is withheld", serial,
                       tile));
      if (behind_departed || (ahead.size() > 0 && !dropped_ahead(serial, tile, flit, ahead)))
        fail($sformatf("flit %0d took the bypass at tile %0d while an earlier flit of input %s waited",
                       serial, tile, port_name(flit.input_port)));
      return;
    end
    if (ahead.size() > 0) void'(dropped_ahead(serial, tile, flit, ahead));
    if (!flit.late_mark) begin
      demoted++;
      demotions_at[tile] = demotions_at.exists(tile) ? demotions_at[tile] + 1 : 1;
      if (!must_demote(serial, tile)) begin
        if (behind_waiting) cascades++;
        else if (credit_short) credit_demotions++;
      end
      demotion(serial, tile, must_demote(serial, tile) || behind_waiting || credit_short);
    end
    deviation(serial, $sformatf("flit %0d left tile %0d %s %0d cycles after it arrived%s", serial,
                                tile, where, now - flit.arrival,
                                flit.late_mark ? " with the late mark" : ""));
  endfunction

  // Flits still ahead of a departing flit in its input's order. Only a
  // guard drop removes a flit without a departure. A test that allows drops
  // takes them as dropped here and confirms each one later from the error
  // log, and from then on they count as gone. Otherwise a bypass past them
  // fails, and a demoted flit past them fails once they leave.
  virtual function bit dropped_ahead(int serial, int tile, sched_flit_t flit, int ahead[$]);
    return 0;
  endfunction

  function void take_as_dropped(int tile, int input_port, int serial, longint unsigned now);
    int index = tile * PortCount + input_port;
    foreach (input_queue[index][i])
      if (input_queue[index][i].serial == serial && !input_queue[index][i].left) begin
        input_queue[index][i].left = 1;
        input_queue[index][i].departure = now;
      end
    taken_as_dropped[serial] = 1;
  endfunction

  // Demotions that a test plans, by flit and router
  virtual function bit must_demote(int serial, int tile);
    return 0;
  endfunction

  // A demotion that the schedule, the order rule or the credits explain
  virtual function void demotion(int serial, int tile, bit explained);
  endfunction

  // A flit that its NI injected late with the late mark although the core
  // handed it over in time. It is excused from there on when the test
  // returns 1.
  virtual function bit late_injection(int serial, int tile, bit explained);
    return 0;
  endfunction

  function int serial_of(flit_t flit);
    sched_head_t head = sched_head_t'(flit.data);
    return int'(head.payload[31:0]);
  endfunction

  // Best-effort heads, keyed by source, destination, kind, tag and generation
  function void best_effort(int tile, flit_t flit, longint unsigned now);
    head_t  head = unpack_head(flit.data);
    longint key = {head.base.src, head.base.dst, 4'(head.base.kind), head.tag, head.gen};
    if (head_arrival.exists(key)) begin
      longint hop = longint'(now) - head_arrival[key];
      count_latency((head.base.kind < KIND_READ_RSP) ? ClassRequest : ClassResponse, hop);
      best_effort_seen++;
    end
    if (head.base.dst == tile_xy_t'({coord_t'(map.tile_y(tile)), coord_t'(map.tile_x(tile))}))
      head_arrival.delete(key);
    else head_arrival[key] = longint'(now);
  endfunction

  // Time of every tile at its previous edge, to report loads
  longint unsigned last_time[int];

  virtual function void tile_edge(int tile);
    longint unsigned now = tile_view[tile].time_value;
    super.tile_edge(tile);

    // A reset empties the router. The views skip the reset itself, so the
    // queues are emptied from the edge that starts it until the tile has
    // been brought up again, and no scheduled flit reaches it meanwhile.
    if (tile_in_reset.exists(tile)) begin
      for (int port = 0; port < PortCount; port++) begin
        input_queue.delete(tile * PortCount + port);
        output_queue.delete(tile * PortCount + port);
      end
      local_held.delete(tile);
      return;
    end
    if (last_time.exists(tile) && tile_view[tile].time_valid && now != last_time[tile] + 1)
      $display("cycle %0d: tile %0d time moved from %0d to %0d", cycle, tile, last_time[tile], now);
    last_time[tile] = tile_view[tile].time_valid ? now : '1;

    // Local input, one cycle after the injection port shows the flit
    if (tile_view[tile].inject_valid) begin
      if (vc_is_sched(tile_view[tile].inject_flit.vc)) begin
        injected++;
        injected_at[tile] = injected_at.exists(tile) ? injected_at[tile] + 1 : 1;
        if (tile_view[tile].inject_flit.tail)
          late_at[tile] = late_at.exists(tile) ? late_at[tile] + 1 : 1;
        arrive(serial_of(tile_view[tile].inject_flit), tile, int'(PORT_L),
               tile_view[tile].inject_flit.tail, now + 1, longint'($time) + Period, "local input");
      end else if (tile_view[tile].inject_flit.head) begin
        best_effort(tile, tile_view[tile].inject_flit, now + 1);
      end
    end

    // Mesh inputs and outputs
    for (int port = 0; port < MeshPorts; port++) begin
      if (tile_view[tile].rx_valid[port]) begin
        if (vc_is_sched(tile_view[tile].rx_flit[port].vc))
          arrive(serial_of(tile_view[tile].rx_flit[port]), tile, port,
                 tile_view[tile].rx_flit[port].tail, now, longint'($time), port_name(port));
        else if (tile_view[tile].rx_flit[port].head)
          best_effort(tile, tile_view[tile].rx_flit[port], now);
      end
      if (tile_view[tile].tx_valid[port] && vc_is_sched(tile_view[tile].tx_flit[port].vc))
        leave(serial_of(tile_view[tile].tx_flit[port]), tile, port, now, port_name(port));
    end

    // Ejection and delivery to the core
    if (tile_view[tile].eject_valid && vc_is_sched(tile_view[tile].eject_flit.vc))
      leave(serial_of(tile_view[tile].eject_flit), tile, int'(PORT_L), now, "to the NI");
    if (tile_view[tile].sched_rx_valid && tile_view[tile].sched_rx_ready) deliver(tile);
  endfunction

  function void deliver(int tile);
    int          serial = int'(tile_view[tile].sched_rx.payload[31:0]);
    sched_flit_t flit;
    if (!flits.exists(serial)) begin
      fail($sformatf("tile %0d received scheduled flit %0d that was never sent", tile, serial));
      return;
    end
    flit = flits[serial];
    if (flit.dst != tile)
      fail($sformatf("flit %0d for tile %0d delivered at tile %0d", serial, flit.dst, tile));
    if (tile_view[tile].sched_rx.src != tile_xy_t'({coord_t'(map.tile_y(flit.src)),
                                                 coord_t'(map.tile_x(flit.src))}))
      fail($sformatf("flit %0d delivered with source %h", serial, tile_view[tile].sched_rx.src));
    check_order(flit, serial, -1, "was delivered");
    delivered_at[tile] = delivered_at.exists(tile) ? delivered_at[tile] + 1 : 1;
    flit.delivered_late = tile_view[tile].sched_rx.late;
    if (tile_view[tile].sched_rx.late) begin
      late++;
      deviation(serial, $sformatf("flit %0d delivered with the late mark", serial));
    end
    if (flit.hops != route.hops(flit.src, flit.dst) + 1 && route.xy_mode)
      deviation(serial, $sformatf("flit %0d crossed %0d routers, its path has %0d", serial, flit.hops,
                     route.hops(flit.src, flit.dst) + 1));
    delivered++;
    delivered_flit(flit);
    flits.delete(serial);
  endfunction

  virtual function void delivered_flit(sched_flit_t flit);
  endfunction

  // Flits still in flight, and the figures of the run
  function void report();
    int lost = 0;
    foreach (flits[serial]) if (flits[serial].here >= 0) lost++;
    $display("scheduled: %0d injected, %0d delivered, %0d hops measured (%0d also in ps), %0d deviations, %0d demoted, %0d late, %0d in flight at the end",
             injected, delivered, hops_measured, model_checked, deviations, demoted, late, lost);
    $display("scheduled order: %0d flow positions checked, %0d out of order, %0d demotions behind a waiting flit, %0d more with the output's bypass credits possibly out",
             order_checks, order_errors, cascades, credit_demotions);
  endfunction

  function int min_hop();
    foreach (histogram[ClassScheduled][value]) return value;
    return 0;
  endfunction

  function int max_hop();
    int high = 0;
    foreach (histogram[ClassScheduled][value]) high = value;
    return high;
  endfunction

  function void print_histograms();
    int low = 1 << 30;
    int high = 0;
    for (int class_index = 0; class_index < 3; class_index++)
      foreach (histogram[class_index][value]) begin
        if (value < low) low = value;
        if (value > high) high = value;
      end
    $display("hop latency histogram, router input boundary to the next one, in cycles");
    $display("%8s %10s %10s %10s", "cycles", "scheduled", "request", "response");
    for (int value = low; value <= high; value++) begin
      int counts[3];
      bit any = 0;
      for (int class_index = 0; class_index < 3; class_index++) begin
        counts[class_index] = histogram[class_index].exists(value) ?
            histogram[class_index][value] : 0;
        if (counts[class_index] != 0) any = 1;
      end
      if (any) $display("%8d %10d %10d %10d", value, counts[0], counts[1], counts[2]);
    end
  endfunction
endclass
