// Link mask: a port stays dead while its link's mask bit is set

function automatic bit route_names(route_t route, int output_port);
  return route.port_set[output_port] || int'(route.primary) == output_port;
endfunction

// Packets in the switch whose fate still depends on the output. A drop
// counts until its event is out, because a head queued behind others is
// only checked when it reaches the front of its VC.
function automatic int in_flight_through(int output_port);
  int count = 0;
  foreach (env.sb.live[id]) count += route_names(env.sb.live[id].seen_head.base.route, output_port);
  foreach (env.sb.expected_events[port, vc]) begin
    foreach (env.sb.expected_events[port][vc][index]) begin
      count += route_names(env.sb.expected_events[port][vc][index].seen_head.base.route,
                           output_port);
    end
  end
  return count;
endfunction

// Traffic that does not name the output keeps flowing while we wait
task automatic fence_port(int output_port, int limit = 40000);
  int waited = 0;
  foreach (env.sources[port]) env.sources[port].fence_port = output_port;
  while (in_flight_through(output_port) != 0) begin
    @(posedge clk);
    if (++waited > limit) begin
      fail($sformatf("%0d packets through %s still in the switch after %0d cycles",
                     in_flight_through(output_port), port_name(output_port), limit));
      finish_test();
    end
  end
endtask

task automatic wait_sent(switch_packet packets[$], int limit = 40000);
  int waited = 0;
  foreach (packets[index]) begin
    while (packets[index].sent < packets[index].length()) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail($sformatf("%s not sent within %0d cycles", packets[index].describe(), limit));
        return;
      end
    end
  end
endtask

task automatic open_fence();
  foreach (env.sources[port]) env.sources[port].fence_port = -1;
endtask

// Link state and mask change in one cycle, as at a link-down
task automatic set_link_state(logic [3:0] up, logic [3:0] masked);
  @(posedge clk);
  #1;
  for (int port = 0; port < MeshPorts; port++) begin
    if (bus.link_up[port] && !up[port]) env.sinks[port].link_lost();
  end
  bus.link_up = up;
  bus.link_masked = masked;
  env.model.link_up = up;
  env.model.link_masked = masked;
  cycles(2);
endtask

task automatic expect_port_status();
  reg_expect(RegPortStatus, (32'(env.model.bank_live) << 4) | 32'(env.model.dead_mask()));
endtask

function automatic int other_port(int avoid_first, int avoid_second = -1);
  int port;
  do port = $urandom_range(0, MeshPorts - 1);
  while (port == avoid_first || port == avoid_second);
  return port;
endfunction

// Random best-effort packets, half of them with the masked port as primary
function automatic void traffic_around(int packets, int masked_port);
  for (int index = 0; index < packets; index++) begin
    int           port;
    int           primary;
    int           kind;
    int           vc;
    bit           ordered;
    port_set_t    ports;
    switch_packet pkt;
    port = $urandom_range(0, PortCount - 1);
    kind = $urandom_range(0, 9);
    ordered = 1'b0;
    if (kind < 5) vc = vc_adaptive(msg_class_e'(kind % 2), $urandom_range(0, AdaptiveVcs - 1));
    else if (kind < 7) vc = kind % 2 ? VcRspEscape : VcReqEscape;
    else begin
      vc = VcReqEscape;
      ordered = 1'b1;
    end
    if (port != masked_port && $urandom_range(0, 1) == 0) primary = masked_port;
    else do primary = $urandom_range(0, PortCount - 1); while (primary == port);
    ports = port_bit(primary) | (port_set_t'($urandom) & ~port_bit(port));
    pkt = env.make_packet(port, vc, env.model.destination_through(primary),
                          route_of(ports, primary), $urandom_range(1, 5), ordered);
    env.sources[port].add(pkt);
  end
endfunction

// A packet that can only leave on the masked port is dropped as for a dead
// port, and an adaptive one takes another port of its set
task automatic masked_probes(int masked_port, ref switch_packet drops[$],
                             ref event_reason_e reasons[$], ref switch_packet moves[$]);
  int input_port;
  int other;
  input_port = other_port(masked_port);
  other = other_port(masked_port, input_port);
  drops.push_back(packet_to(input_port, VcReqEscape, masked_port, 3, 1'b1));
  reasons.push_back(EVENT_DEAD_OUTPUT);
  drops.push_back(packet_to(input_port, VcRspEscape, masked_port, 2));
  reasons.push_back(EVENT_DEAD_OUTPUT);
  drops.push_back(packet_to(input_port, vc_adaptive(CLASS_REQ, 0), masked_port, 2));
  reasons.push_back(EVENT_EMPTY_SET);
  drops.push_back(packet_to(input_port, vc_adaptive(CLASS_RSP, 0), masked_port, 4));
  reasons.push_back(EVENT_EMPTY_SET);
  drops.push_back(packet_to(PORT_L, vc_adaptive(CLASS_REQ, 0), masked_port, 1));
  reasons.push_back(EVENT_EMPTY_SET);
  moves.push_back(packet_with_route(input_port, vc_adaptive(CLASS_REQ, 0),
                                    port_bit(masked_port) | port_bit(other), masked_port, 2));
  moves.push_back(packet_with_route(input_port, vc_adaptive(CLASS_RSP, 0),
                                    port_bit(masked_port) | port_bit(other), other, 3));
endtask

task automatic check_probes(int masked_port, switch_packet drops[$], event_reason_e reasons[$],
                            switch_packet moves[$]);
  foreach (drops[index]) begin
    check(drops[index].drop == reasons[index] &&
          drops[index].error_head == drops[index].is_request(),
          $sformatf("masked %s: model predicts reason %0d, error head %b for %s, test expects %0d",
                    port_name(masked_port), drops[index].drop, drops[index].error_head,
                    drops[index].describe(), reasons[index]));
    check(drops[index].done_cycle >= 0, $sformatf("masked %s: no drop event for %s",
                                                  port_name(masked_port), drops[index].describe()));
  end
  foreach (moves[index]) begin
    check(moves[index].drop == EVENT_NONE && moves[index].received == moves[index].length() &&
          moves[index].out_port != masked_port,
          $sformatf("masked %s: %s left on %s", port_name(masked_port), moves[index].describe(),
                    port_name(moves[index].out_port)));
  end
endtask

task automatic test_masked();
  int            masked_port;
  int            input_port;
  int            other;
  int            slot;
  int            flits_on_port;
  int            diverted;
  int            sent_masked;
  longint        raised;
  longint        on_time;
  logic   [3:0]  mask_bit;
  switch_packet  drops[$];
  event_reason_e reasons[$];
  switch_packet  moves[$];
  switch_packet  pkt;

  masked_port = $urandom_range(0, MeshPorts - 1);
  mask_bit = 4'(port_bit(masked_port));
  input_port = other_port(masked_port);
  other = other_port(masked_port, input_port);
  $display("masked: port %s, scheduled flits from %s", port_name(masked_port),
           port_name(input_port));
  set_turn_masks('0, '0);
  expect_port_status();

  // Scheduled flits on their slot: no bypass to the masked output, the
  // bypass to another output as before, and again to it once cleared
  set_sinks(100, 0);
  sched_setup();
  slot = $urandom_range(env.slots.length[0][masked_port] - 1);
  slot_entry(0, masked_port, slot, input_port);
  slot_entry(0, other, $urandom_range(env.slots.length[0][other] - 1), input_port);
  set_link_state('1, mask_bit);
  expect_port_status();
  on_time = owned_cycle(input_port, masked_port, 0, env.cycle + 6);
  pkt = plan_sched(input_port, masked_port, on_time);
  wait_cycle(on_time + 4);
  check(!pkt.bypass && pkt.drop == EVENT_DEAD_OUTPUT,
        $sformatf("scheduled %s to the masked port: bypass %b, model reason %0d", pkt.describe(),
                  pkt.bypass, pkt.drop));
  on_time = owned_cycle(input_port, other, 0, env.cycle + 6);
  pkt = plan_sched(input_port, other, on_time);
  wait_cycle(on_time + 4);
  check(pkt.bypass, $sformatf("scheduled %s on its slot did not take the bypass beside a masked port",
                              pkt.describe()));
  wait_quiet(4000);
  check(env.sinks[masked_port].received == 0, "a scheduled flit left on the masked port");
  set_link_state('1, '0);
  expect_port_status();
  on_time = owned_cycle(input_port, masked_port, 0, env.cycle + 6);
  pkt = plan_sched(input_port, masked_port, on_time);
  wait_cycle(on_time + 4);
  check(pkt.bypass, $sformatf("scheduled %s did not take the bypass after the mask cleared",
                              pkt.describe()));
  wait_quiet(4000);
  slot_entry(0, masked_port, slot, env.slots.EntryNone);

  // Best effort: the mask rises and falls while the other ports carry traffic
  set_sinks(75, 8);
  env.guard_ready_rate = 70;
  env.sb.keep_log = 1'b1;
  diverted = 0;
  sent_masked = 0;
  for (int round = 0; round < 3; round++) begin
    // Round 1 plays a link-down that sets the mask and a retrain that leaves it set
    bit with_link_down;
    with_link_down = round == 1;
    traffic_around(150, masked_port);
    cycles($urandom_range(50, 200));
    fence_port(masked_port);
    set_link_state(with_link_down ? ~mask_bit : 4'hF, mask_bit);
    open_fence();
    raised = env.cycle;
    flits_on_port = env.sinks[masked_port].received;
    expect_port_status();
    masked_probes(masked_port, drops, reasons, moves);
    traffic_around(150, masked_port);
    if (with_link_down) begin
      cycles($urandom_range(50, 150));
      env.sinks[masked_port].request_reload(1'b1);
      cycles(6);
      check(bus.link_up[masked_port], "the masked link did not come up with its reload");
      expect_port_status();
      traffic_around(100, masked_port);
    end

    wait_sent(drops);
    wait_sent(moves);
    fence_port(masked_port);
    check(env.sinks[masked_port].received == flits_on_port,
          $sformatf("round %0d: %0d flits left on masked port %s", round,
                    env.sinks[masked_port].received - flits_on_port, port_name(masked_port)));
    check_probes(masked_port, drops, reasons, moves);
    drops.delete();
    reasons.delete();
    moves.delete();
    foreach (env.sb.delivered_log[index]) begin
      switch_packet done;
      done = env.sb.delivered_log[index];
      if (done.sent_cycle[0] > raised && done.seen_head.base.route.port_set[masked_port]) begin
        sent_masked++;
        diverted += done.out_port != masked_port;
      end
    end
    env.sb.delivered_log.delete();

    // Cleared: the port carries traffic again
    set_link_state(4'hF, '0);
    open_fence();
    expect_port_status();
    pkt = packet_to(input_port, VcReqEscape, masked_port, 2, 1'b1);
    traffic_around(100, masked_port);
    wait_delivered(pkt, 20000);
    check(pkt.out_port == masked_port, $sformatf("%s left on %s after the mask cleared",
                                                 pkt.describe(), port_name(pkt.out_port)));
  end
  wait_quiet(60000, 5000);
  $display("masked: %0d delivered packets had the masked port in their set, %0d of them left on another port",
           sent_masked, diverted);
  check(sent_masked > 0 && diverted == sent_masked, "masked: no adaptive packet went around the mask");
  check(env.sinks[masked_port].received > flits_on_port, "masked: no flit on the port after it cleared");
endtask

// A head that waits for an output VC held by another packet when the
// output's mask bit rises is dropped, answered and logged, never sent. The
// holder still ends its packet there.
task automatic test_dead_wait();
  int           budget;
  switch_packet holder;
  switch_packet waiting[$];
  switch_packet pkt;

  set_turn_masks('0, '0);
  budget = env.model.reserve[VcReqEscape] + env.model.pool();
  env.sinks[PORT_W].withhold = 1'b1;
  holder = packet_to(PORT_E, VcReqEscape, PORT_W, budget + 8, 1'b1);
  wait_received(PORT_W, budget);
  waiting.push_back(packet_to(PORT_S, VcReqEscape, PORT_W, 2, 1'b1));
  waiting.push_back(packet_to(PORT_L, VcReqEscape, PORT_W, 3, 1'b1));
  waiting.push_back(packet_to(PORT_N, VcReqEscape, PORT_W, 1, 1'b1));
  cycles(30);
  foreach (waiting[index]) begin
    check(waiting[index].sent == waiting[index].length() && waiting[index].received == 0 &&
          waiting[index].drop == EVENT_NONE,
          $sformatf("dead_wait: %s not waiting behind the holder", waiting[index].describe()));
  end

  // The mask bit rises with the link up, as after a link-down and retrain
  set_link_state(4'hF, 4'(port_bit(PORT_W)));
  foreach (waiting[index]) env.sb.predict_again(waiting[index]);
  cycles(20);
  env.sinks[PORT_W].withhold = 1'b0;
  wait_delivered(holder, 4000);
  wait_quiet(4000);
  foreach (waiting[index]) begin
    check(waiting[index].drop == EVENT_DEAD_OUTPUT && waiting[index].received == 0 &&
          waiting[index].done_cycle >= 0,
          $sformatf("dead_wait: %s reason %0d, %0d flits out, event cycle %0d",
                    waiting[index].describe(), waiting[index].drop, waiting[index].received,
                    waiting[index].done_cycle));
  end

  // Arrivals while the mask is set are dropped too, and the port carries
  // traffic again once it clears
  pkt = packet_to(PORT_S, VcReqEscape, PORT_W, 2, 1'b1);
  expect_drop(pkt, EVENT_DEAD_OUTPUT);
  set_link_state(4'hF, '0);
  pkt = packet_to(PORT_S, VcReqEscape, PORT_W, 2, 1'b1);
  wait_delivered(pkt, 2000);
  check(pkt.out_port == PORT_W, $sformatf("dead_wait: %s left on %s after the mask cleared",
                                          pkt.describe(), port_name(pkt.out_port)));
endtask

// As dead_wait, with the waiting head's input busy in every cycle. A
// single-flit packet arrives on one of the input's other VCs in each cycle,
// so its input stage always has a new head to route and no idle cycle in
// which the waiting head would be routed again. The head must still be
// dropped, answered and logged once the mask bit rises, never sent.
task automatic test_dead_busy();
  int           budget;
  int           stream_vcs[3];
  int           stream_outputs[3];
  longint       raised;
  longint       released;
  bit           arrived[longint];
  switch_packet holder;
  switch_packet waiting;
  switch_packet stream[$];

  set_turn_masks('0, '0);
  budget = env.model.reserve[VcReqEscape] + env.model.pool();
  env.sinks[PORT_W].withhold = 1'b1;
  holder = packet_to(PORT_E, VcReqEscape, PORT_W, budget + 8, 1'b1);
  wait_received(PORT_W, budget);
  waiting = packet_to(PORT_S, VcReqEscape, PORT_W, 2, 1'b1);
  cycles(30);
  check(waiting.sent == waiting.length() && waiting.received == 0 && waiting.drop == EVENT_NONE,
        $sformatf("dead_busy: %s not waiting behind the holder", waiting.describe()));

  // The stream on input S, started well before the mask rises
  stream_vcs = '{vc_adaptive(CLASS_REQ, 0), vc_adaptive(CLASS_RSP, 0), VcRspEscape};
  stream_outputs = '{PORT_N, PORT_E, PORT_L};
  for (int index = 0; index < 600; index++) begin
    stream.push_back(packet_to(PORT_S, stream_vcs[index % 3], stream_outputs[$urandom_range(0, 2)],
                               1));
  end
  cycles(20);

  // The mask bit rises with the link up, as after a link-down and retrain,
  // and the holder's credits return while the stream goes on
  set_link_state(4'hF, 4'(port_bit(PORT_W)));
  raised = env.cycle;
  env.sb.predict_again(waiting);
  cycles(10);
  env.sinks[PORT_W].withhold = 1'b0;
  wait_delivered(holder, 4000);
  released = env.cycle;
  wait_quiet(8000);

  // The stream must have covered every cycle up to the holder's end
  foreach (stream[index]) arrived[stream[index].sent_cycle[0]] = 1'b1;
  for (longint cycle = raised - 20; cycle <= released; cycle++) begin
    if (!arrived.exists(cycle)) begin
      fail($sformatf("dead_busy: no flit arrived on input S in cycle %0d", cycle));
      break;
    end
  end
  check(waiting.drop == EVENT_DEAD_OUTPUT && waiting.received == 0 && waiting.done_cycle >= 0,
        $sformatf("dead_busy: %s reason %0d, %0d flits out, event cycle %0d", waiting.describe(),
                  waiting.drop, waiting.received, waiting.done_cycle));
  check(holder.out_port == PORT_W && holder.received == holder.length(),
        $sformatf("dead_busy: holder %s did not end its packet on W", holder.describe()));
  set_link_state(4'hF, '0);
endtask
