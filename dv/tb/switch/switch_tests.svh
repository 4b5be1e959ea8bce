// Directed and random tests, selected with +test=

// Common steps

function automatic route_t route_of(port_set_t ports, int primary);
  route_t route;
  route.port_set = ports;
  route.primary = port_e'(primary);
  return route;
endfunction

function automatic port_set_t port_bit(int port);
  return port_set_t'(1) << port;
endfunction

// A packet for one output: XY towards it, or this tile for L
function automatic switch_packet packet_to(int port, int vc, int output_port, int length,
                                           bit ordered = 1'b0, bit poisoned_tail = 1'b0);
  switch_packet pkt;
  tile_xy_t     dst;
  dst = env.model.destination_through(output_port);
  pkt = env.make_packet(port, vc, dst, route_of(port_bit(output_port), output_port), length,
                        ordered, 1'b0, poisoned_tail);
  env.sources[port].add(pkt);
  return pkt;
endfunction

function automatic switch_packet packet_with_route(int port, int vc, port_set_t ports, int primary,
                                                   int length, bit ordered = 1'b0);
  switch_packet pkt;
  tile_xy_t     dst;
  dst = env.model.destination_through(primary);
  pkt = env.make_packet(port, vc, dst, route_of(ports, primary), length, ordered);
  env.sources[port].add(pkt);
  return pkt;
endfunction

task automatic cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic apply_reset(int length);
  @(posedge clk);
  #1 bus.rst_n = 1'b0;
  repeat (length) @(posedge clk);
  #1 bus.rst_n = 1'b1;
endtask

task automatic start_test(tile_xy_t tile = DefaultTile, tile_xy_t mesh_max = DefaultMax);
  bus.tile_xy = tile;
  bus.mesh_max = mesh_max;
  bus.link_up = '1;
  bus.link_masked = '0;
  bus.bank_live = 2'b00;
  bus.bank_released = 2'b00;
  bus.early_valid = '0;
  bus.early_flit = '0;
  bus.time_value = '0;
  bus.time_valid = 1'b0;
  bus.time_load = 1'b0;
  bus.epoch = 1'b0;
  bus.slot_reg_req = '0;
  env.model.here = tile;
  env.model.mesh_max = mesh_max;
  env.model.link_up = '1;
  env.model.link_masked = '0;
  env.model.bank_live = 2'b00;
  env.model.bank_released = 2'b00;
  apply_reset(4);
  cycles(2);
endtask

// Waits until nothing is pending, failing when nothing moves for stall cycles
task automatic wait_quiet(int limit, int stall = 3000);
  int     quiet_for = 0;
  int     waited = 0;
  int     idle = 0;
  longint progress;
  longint seen;
  seen = -1;
  while (quiet_for < 4) begin
    @(posedge clk);
    waited++;
    quiet_for = env.quiet() ? quiet_for + 1 : 0;
    progress = env.sb.flits_checked + env.sb.drops;
    foreach (env.sources[port]) progress += env.sources[port].total;
    idle = progress == seen ? idle + 1 : 0;
    seen = progress;
    if (waited > limit || idle > stall) begin
      fail($sformatf("traffic did not drain: %0d cycles, %0d without progress", waited, idle));
      env.sb.report_pending();
      finish_test();
    end
  end
endtask

task automatic wait_received(int output_port, int count, int limit = 2000);
  int waited = 0;
  while (env.sinks[output_port].received < count) begin
    @(posedge clk);
    if (++waited > limit) begin
      fail($sformatf("output %s received %0d flits, expected %0d", port_name(output_port),
                     env.sinks[output_port].received, count));
      return;
    end
  end
endtask

task automatic wait_delivered(switch_packet pkt, int limit = 2000);
  int waited = 0;
  while (pkt.received < pkt.length()) begin
    @(posedge clk);
    if (++waited > limit) begin
      fail($sformatf("%s not delivered within %0d cycles", pkt.describe(), limit));
      return;
    end
  end
endtask

task automatic finish_test();
  env.sb.report_pending();
  $display("test %s: %0d packets delivered, %0d dropped, %0d flits checked, %0d cycles", test_name,
           env.sb.delivered, env.sb.drops, env.sb.flits_checked, env.cycle);
  if (env.slots.bypasses != 0) begin
    $display("scheduled: %0d bypasses, %0d demotions, %0d of them behind an earlier flit",
             env.slots.bypasses, env.slots.demotions, env.slots.held_behind);
  end
  if (failures == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d failures", failures);
  $finish;
endtask

function automatic void set_sinks(int ready_rate, int delay_max, int credit_rate = 100);
  foreach (env.sinks[port]) begin
    env.sinks[port].ready_rate = ready_rate;
    env.sinks[port].credit_delay_min = 0;
    env.sinks[port].credit_delay_max = delay_max;
    env.sinks[port].credit_rate = credit_rate;
  end
endfunction

// Register bus

task automatic reg_access(bit write, reg_addr_t addr, reg_data_t wdata, output reg_data_t rdata,
                          output bit error);
  switch_reg_access access;
  access = env.regbus.start(write, addr, wdata);
  while (!access.done) @(posedge clk);
  check(access.wait_cycles == 1, $sformatf("register access %h answered after %0d cycles", addr,
                                           access.wait_cycles));
  rdata = access.rdata;
  error = access.error;
endtask

task automatic reg_write(reg_addr_t addr, reg_data_t value, bit expect_error = 1'b0);
  reg_data_t rdata;
  bit        error;
  reg_access(1'b1, addr, value, rdata, error);
  check(error == expect_error, $sformatf("register write %h of %h: error %b, expected %b", addr,
                                         value, error, expect_error));
endtask

task automatic reg_expect(reg_addr_t addr, reg_data_t value, bit expect_error = 1'b0);
  reg_data_t rdata;
  bit        error;
  reg_access(1'b0, addr, '0, rdata, error);
  check(error == expect_error, $sformatf("register read %h: error %b, expected %b", addr, error,
                                         expect_error));
  if (!expect_error) begin
    check(rdata == value, $sformatf("register %h reads %h, expected %h", addr, rdata, value));
  end
endtask

// Both banks get the same masks unless one bank is named
task automatic set_turn_masks(logic [15:0] request_mask, logic [15:0] response_mask,
                              int only_bank = -1);
  for (int bank = 0; bank < 2; bank++) begin
    if (only_bank >= 0 && bank != only_bank) continue;
    reg_write(turn_register(bank, CLASS_REQ), 32'(request_mask));
    reg_write(turn_register(bank, CLASS_RSP), 32'(response_mask));
    env.model.turn_mask[bank][CLASS_REQ] = request_mask;
    env.model.turn_mask[bank][CLASS_RSP] = response_mask;
  end
endtask

task automatic set_reserve(int vc, int flits);
  reg_write(RegReserve + reg_addr_t'(vc), 32'(flits));
  env.model.reserve[vc] = flits;
endtask

task automatic set_dead_mask(logic [3:0] mask);
  reg_write(RegDeadMask, 32'(mask));
  env.model.dead_software = mask;
endtask

task automatic set_link_up(logic [3:0] up);
  @(posedge clk);
  #1;
  for (int port = 0; port < MeshPorts; port++) begin
    if (bus.link_up[port] && !up[port]) env.sinks[port].link_lost();
  end
  bus.link_up = up;
  env.model.link_up = up;
  cycles(2);
endtask

task automatic set_banks(logic [1:0] live, logic [1:0] released);
  @(posedge clk);
  #1 bus.bank_live = live;
  bus.bank_released = released;
  env.model.bank_live = live;
  env.model.bank_released = released;
  cycles(2);
endtask

task automatic write_entry(int bank, int table_index, int entry, logic [31:0] bounds,
                           logic [31:0] target, bit expect_error = 1'b0);
  reg_write(switch_model::table_address(bank, table_index, entry, 0), bounds, expect_error);
  reg_write(switch_model::table_address(bank, table_index, entry, 1), target, expect_error);
  if (!expect_error) begin
    env.model.write_table(bank, table_index, entry, 0, bounds);
    env.model.write_table(bank, table_index, entry, 1, target);
  end
endtask

function automatic logic [31:0] entry_bounds(int x_lo, int x_hi, int y_lo, int y_hi);
  return {8'(y_hi), 8'(y_lo), 8'(x_hi), 8'(x_lo)};
endfunction

function automatic logic [31:0] entry_target(port_set_t ports, int primary, bit valid = 1'b1);
  return {valid, 20'd0, 3'(primary), 3'd0, ports};
endfunction

// Every input, VC and output

task automatic test_pairs();
  int count = 0;
  set_turn_masks('0, '0);
  set_sinks(80, 4);
  for (int port = 0; port < PortCount; port++) begin
    for (int vc = 0; vc < VcCount; vc++) begin
      for (int output_port = 0; output_port < PortCount; output_port++) begin
        if (output_port == port) continue;
        void'(packet_to(port, vc, output_port, vc_is_sched(vc_t'(vc)) ? 1 : $urandom_range(1, 4)));
        count++;
      end
    end
  end
  wait_quiet(20000);
  check(env.sb.delivered == count, $sformatf("%0d of %0d packets delivered", env.sb.delivered,
                                             count));
endtask

// Zero-load latency of every pair and VC, then one flit per cycle per port

task automatic test_latency();
  int           worst = 0;
  int           best = 1000;
  int           inject_worst = 0;
  int           inject_best = 1000;
  int           stream[PortCount];
  int           length;
  switch_packet pkt;

  set_turn_masks('0, '0);
  for (int port = 0; port < PortCount; port++) begin
    for (int vc = 0; vc < VcCount; vc++) begin
      for (int output_port = 0; output_port < PortCount; output_port++) begin
        if (output_port == port) continue;
        pkt = packet_to(port, vc, output_port, 1);
        wait_quiet(200);
        check(env.credit_cycle[port] == pkt.sent_cycle[0] + (port == PORT_L ? 3 : 2),
              $sformatf("credit for a flit from %s came %0d cycles after it", port_name(port),
                        env.credit_cycle[port] - pkt.sent_cycle[0]));
        if (port == PORT_L) begin
          inject_worst = pkt.latency(0) > inject_worst ? pkt.latency(0) : inject_worst;
          inject_best = pkt.latency(0) < inject_best ? pkt.latency(0) : inject_best;
          check(pkt.latency(0) == 4, $sformatf("injection latency %0d cycles to %s on VC %0d",
                                               pkt.latency(0), port_name(output_port), vc));
        end else begin
          worst = pkt.latency(0) > worst ? pkt.latency(0) : worst;
          best = pkt.latency(0) < best ? pkt.latency(0) : best;
          check(pkt.latency(0) == 3, $sformatf("latency %0d cycles from %s to %s on VC %0d",
                                               pkt.latency(0), port_name(port),
                                               port_name(output_port), vc));
        end
      end
    end
  end
  $display("zero-load latency %0d cycles", worst);
  $display("zero-load latency from in_valid_i to out_valid_o: %0d to %0d cycles over every pair and VC",
           best, worst);
  $display("zero-load latency from inject_valid_i: %0d to %0d cycles", inject_best, inject_worst);

  // A permutation at full rate, single-flit packets on one VC, then long packets on mixed VCs
  stream[PORT_N] = PORT_S;
  stream[PORT_S] = PORT_N;
  stream[PORT_E] = PORT_W;
  stream[PORT_W] = PORT_L;
  stream[PORT_L] = PORT_E;
  for (int round = 0; round < 2; round++) begin
    foreach (env.sinks[port]) env.sinks[port].received = 0;
    for (int port = 0; port < PortCount; port++) begin
      for (int index = 0; index < (round == 0 ? 100 : 20); index++) begin
        length = round == 0 ? 1 : 5;
        void'(packet_to(port, round == 0 ? 0 : (index % 2 == 0 ? VcRspBase : VcReqEscape),
                        stream[port], length));
      end
    end
    wait_quiet(2000);
    foreach (env.sinks[port]) begin
      check(env.sinks[port].received == 100 &&
            env.sinks[port].last_cycle - env.sinks[port].first_cycle == 99,
            $sformatf("output %s: %0d flits in %0d cycles, expected 100 in 100", port_name(port),
                      env.sinks[port].received,
                      env.sinks[port].last_cycle - env.sinks[port].first_cycle + 1));
    end
  end
endtask

// One VC at one flit per cycle, across packet boundaries: flowing freely,
// then draining a queue that built up behind a stalled output

task automatic stream_one_vc(int port, int vc, int output_port, bit stall);
  int           lengths[$];
  int           total;
  int           expected;
  switch_packet packets[$];

  if (vc_is_sched(vc_t'(vc))) lengths = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  else lengths = '{1, 1, 3, 1, 2, 1, 1, 5, 1, 2, 2, 1, 4, 1, 1, 1, 3, 1, 1, 2};
  total = 0;
  foreach (lengths[index]) total += lengths[index];

  foreach (env.sinks[sink]) env.sinks[sink].received = 0;
  if (stall) env.sinks[output_port].ready_low = 1'b1;
  foreach (lengths[index]) packets.push_back(packet_to(port, vc, output_port, lengths[index]));

  // The input buffer may take fewer flits than the stream, so the rest
  // follows as credits return
  if (stall) begin
    cycles(total + 8);
    check(env.sinks[output_port].received == 0,
          $sformatf("output %s sent while out_ready_i was low", port_name(output_port)));
    env.sinks[output_port].ready_low = 1'b0;
  end
  wait_quiet(2000);

  check(env.sinks[output_port].received == total &&
        env.sinks[output_port].last_cycle - env.sinks[output_port].first_cycle == total - 1,
        $sformatf("%s to %s on VC %0d%s: %0d flits in %0d cycles, expected %0d in %0d",
                  port_name(port), port_name(output_port), vc, stall ? " after a stall" : "",
                  env.sinks[output_port].received,
                  env.sinks[output_port].last_cycle - env.sinks[output_port].first_cycle + 1,
                  total, total));

  // Flowing freely, every flit also keeps the zero-load latency
  if (!stall) begin
    expected = port == PORT_L ? 4 : 3;
    foreach (packets[index]) begin
      for (int flit = 0; flit < packets[index].length(); flit++) begin
        check(packets[index].latency(flit) == expected,
              $sformatf("%s to %s on VC %0d: flit %0d of %s took %0d cycles", port_name(port),
                        port_name(output_port), vc, flit, packets[index].describe(),
                        packets[index].latency(flit)));
      end
    end
  end
  $display("stream: %s to %s on VC %0d%s, %0d flits in %0d packets, %0d cycles from first to last",
           port_name(port), port_name(output_port), vc, stall ? " after a stall" : "", total,
           lengths.size(), env.sinks[output_port].last_cycle - env.sinks[output_port].first_cycle + 1);
endtask

task automatic test_stream();
  int cases[$][3];

  set_turn_masks('0, '0);
  cases.push_back('{PORT_N, 0, PORT_S});
  cases.push_back('{PORT_E, int'(VcReqEscape), PORT_W});
  cases.push_back('{PORT_S, int'(VcRspBase), PORT_L});
  cases.push_back('{PORT_W, int'(VcRspEscape), PORT_E});
  cases.push_back('{PORT_L, int'(VcSched), PORT_N});
  cases.push_back('{PORT_L, 0, PORT_S});
  for (int stall = 0; stall < 2; stall++) begin
    foreach (cases[index]) begin
      // A stalled local output would need withheld credits, not out_ready_i
      if (stall && cases[index][2] == PORT_L) continue;
      stream_one_vc(cases[index][0], cases[index][1], cases[index][2], stall[0]);
    end
  end
endtask

// Backpressure: credits withheld, then out_ready_i low

task automatic test_backpressure();
  int source_port;
  int budget;
  int previous;
  int stable;

  for (int output_port = 0; output_port < PortCount; output_port++) begin
    source_port = output_port == PORT_L ? PORT_N : int'(opposite_port(port_e'(output_port)));
    budget = output_port == PORT_L ? NiEjectDepth :
        env.model.reserve[VcReqEscape] + env.model.pool();
    env.sinks[output_port].withhold = 1'b1;
    env.sinks[output_port].received = 0;
    for (int index = 0; index < budget + 6; index++) begin
      void'(packet_to(source_port, VcReqEscape, output_port, 1));
    end
    stable = 0;
    while (stable < 40) begin
      previous = env.sinks[output_port].received;
      @(posedge clk);
      stable = env.sinks[output_port].received == previous ? stable + 1 : 0;
    end
    check(env.sinks[output_port].received == budget,
          $sformatf("output %s sent %0d flits on one VC without credits back, expected %0d",
                    port_name(output_port), env.sinks[output_port].received, budget));
    env.sinks[output_port].withhold = 1'b0;
    wait_quiet(2000);
  end

  // Random and long ready-low windows on every mesh output
  set_sinks(40, 10);
  for (int output_port = 0; output_port < MeshPorts; output_port++) begin
    for (int index = 0; index < 40; index++) begin
      do source_port = $urandom_range(0, PortCount - 1); while (source_port == output_port);
      void'(packet_to(source_port, $urandom_range(0, VcSched - 1), output_port,
                      $urandom_range(1, 5)));
    end
  end
  for (int window = 0; window < 12; window++) begin
    int output_port;
    output_port = window % MeshPorts;
    cycles($urandom_range(10, 40));
    env.sinks[output_port].ready_low = 1'b1;
    cycles($urandom_range(20, 60));
    env.sinks[output_port].ready_low = 1'b0;
  end
  wait_quiet(20000);
endtask

// Multi-flit packets from every input interleaved on different VCs

task automatic test_wormhole();
  int output_port;
  int vc;
  set_sinks(70, 6);
  for (int port = 0; port < PortCount; port++) begin
    for (int index = 0; index < 16; index++) begin
      do output_port = $urandom_range(0, PortCount - 1); while (output_port == port);
      vc = $urandom_range(0, VcSched - 1);
      void'(packet_to(port, vc, output_port, $urandom_range(3, 8)));
    end
  end
  wait_quiet(20000);
  $display("wormhole: %0d output flits followed a flit of another open packet",
           env.sb.interleaved);
  check(env.sb.interleaved > 0, "no packets interleaved at any output");
endtask

// Adaptive choice by credit level

task automatic expect_port(switch_packet pkt, int output_port, string what);
  wait_delivered(pkt);
  check(pkt.out_port == output_port && pkt.out_vc == vc_adaptive(CLASS_REQ, 0),
        $sformatf("%s: %s left on %s VC %0d, expected %s VC %0d", what, pkt.describe(),
                  port_name(pkt.out_port), pkt.out_vc, port_name(output_port),
                  vc_adaptive(CLASS_REQ, 0)));
endtask

// Fill the shared pool at one output to leave a credit level of 8 plus the
// adaptive reservations, below the saturation at 15
task automatic congest(int output_port);
  int source_port;
  int count;
  source_port = int'(opposite_port(port_e'(output_port)));
  count = env.model.pool() - 6;
  env.sinks[output_port].withhold = 1'b1;
  env.sinks[output_port].received = 0;
  repeat (count) void'(packet_to(source_port, VcRspEscape, output_port, 1));
  wait_received(output_port, count);
  cycles(6);
endtask

// Single flits on one VC that stay downstream until released
task automatic fill_output(int output_port, int vc, int count);
  int source_port;
  int previous;
  source_port = int'(opposite_port(port_e'(output_port)));
  env.sinks[output_port].withhold = 1'b1;
  previous = env.sinks[output_port].received;
  repeat (count) void'(packet_to(source_port, vc, output_port, 1));
  wait_received(output_port, previous + count);
  cycles(6);
endtask

task automatic release_output(int output_port);
  env.sinks[output_port].withhold = 1'b0;
  wait_quiet(4000);
endtask

task automatic test_adaptive();
  switch_packet pkt;
  port_set_t    east_south;
  east_south = port_bit(PORT_E) | port_bit(PORT_S);

  pkt = packet_with_route(PORT_W, vc_adaptive(CLASS_REQ, 0), east_south, PORT_S, 2);
  expect_port(pkt, PORT_S, "tie, primary S");
  wait_quiet(500);
  pkt = packet_with_route(PORT_W, vc_adaptive(CLASS_REQ, 0), east_south, PORT_E, 2);
  expect_port(pkt, PORT_E, "tie, primary E");
  wait_quiet(500);

  congest(PORT_E);
  pkt = packet_with_route(PORT_W, vc_adaptive(CLASS_REQ, 0), east_south, PORT_E, 2);
  expect_port(pkt, PORT_S, "E congested, primary E");
  pkt = packet_with_route(PORT_N, vc_adaptive(CLASS_REQ, 0), east_south, PORT_S, 2);
  expect_port(pkt, PORT_S, "E congested, primary S");
  release_output(PORT_E);

  congest(PORT_S);
  pkt = packet_with_route(PORT_W, vc_adaptive(CLASS_REQ, 0), east_south | port_bit(PORT_N),
                          PORT_S, 2);
  expect_port(pkt, PORT_N, "S congested, N and E tied");
  release_output(PORT_S);

  // A waiting head moves to another port of its set once that port has
  // credits. The adaptive request VCs keep one reserved flit each, which a
  // single flit per VC takes once the pool is full.
  for (int a = 0; a < AdaptiveVcs; a++) set_reserve(vc_adaptive(CLASS_REQ, a), 1);
  fill_output(PORT_E, VcRspEscape, env.model.pool() + env.model.reserve[VcRspEscape]);
  fill_output(PORT_E, VcReqEscape, env.model.reserve[VcReqEscape]);
  fill_output(PORT_E, vc_adaptive(CLASS_REQ, 0), AdaptiveVcs);
  fill_output(PORT_S, VcRspEscape, env.model.pool() + env.model.reserve[VcRspEscape]);
  fill_output(PORT_S, vc_adaptive(CLASS_REQ, 0), AdaptiveVcs);
  pkt = packet_with_route(PORT_W, vc_adaptive(CLASS_REQ, 0), east_south, PORT_E, 2);
  cycles(40);
  check(pkt.received == 0, $sformatf("%s left with no credit at E or S", pkt.describe()));
  env.sinks[PORT_S].withhold = 1'b0;
  expect_port(pkt, PORT_S, "waiting head, credits back at S only");
  env.sinks[PORT_E].withhold = 1'b0;
  wait_quiet(4000);
  for (int a = 0; a < AdaptiveVcs; a++) set_reserve(vc_adaptive(CLASS_REQ, a), 2);
endtask

// Escape fallback at a turn the escape mask forbids

task automatic test_fallback();
  switch_packet probe;
  switch_packet held[$];

  // Adaptive VCs without credit: a full pool, and one flit in each
  // adaptive reservation
  for (int a = 0; a < AdaptiveVcs; a++) set_reserve(vc_adaptive(CLASS_REQ, a), 1);
  env.sinks[PORT_E].withhold = 1'b1;
  repeat (env.model.pool() + env.model.reserve[VcRspEscape]) begin
    void'(packet_to(PORT_W, VcRspEscape, PORT_E, 1));
  end
  wait_received(PORT_E, env.model.pool() + env.model.reserve[VcRspEscape]);
  fill_output(PORT_E, vc_adaptive(CLASS_REQ, 0), AdaptiveVcs);
  cycles(4);
  probe = packet_to(PORT_N, vc_adaptive(CLASS_REQ, 0), PORT_E, 2);
  wait_delivered(probe);
  check(probe.out_port == PORT_E && probe.out_vc == VcReqEscape,
        $sformatf("credits gone: %s left on %s VC %0d, expected E VC %0d", probe.describe(),
                  port_name(probe.out_port), probe.out_vc, VcReqEscape));
  release_output(PORT_E);
  for (int a = 0; a < AdaptiveVcs; a++) set_reserve(vc_adaptive(CLASS_REQ, a), 2);

  // Adaptive VCs held by open packets
  for (int a = 0; a < AdaptiveVcs; a++) begin
    env.sources[PORT_W].hold_at[vc_adaptive(CLASS_REQ, a)] = 1;
    held.push_back(packet_to(PORT_W, vc_adaptive(CLASS_REQ, a), PORT_E, 4));
    while (held[a].received == 0) @(posedge clk);
    cycles(3);
  end
  foreach (held[index]) begin
    check(held[index].out_vc == vc_adaptive(CLASS_REQ, index),
          $sformatf("held %s took VC %0d", held[index].describe(), held[index].out_vc));
  end
  probe = packet_to(PORT_N, vc_adaptive(CLASS_REQ, 0), PORT_E, 3);
  wait_delivered(probe);
  check(probe.out_port == PORT_E && probe.out_vc == VcReqEscape,
        $sformatf("VCs held: %s left on %s VC %0d, expected E VC %0d", probe.describe(),
                  port_name(probe.out_port), probe.out_vc, VcReqEscape));
  foreach (held[index]) check(held[index].received == 1, "held packet moved past its head");
  for (int a = 0; a < AdaptiveVcs; a++) env.sources[PORT_W].hold_at[vc_adaptive(CLASS_REQ, a)] = -1;
  wait_quiet(2000);
endtask

// Escape wait: a fall-back head waits for an adaptive VC first

// Heads already waiting keep the lowest wait they have seen, for the
// scoreboard's bound
task automatic set_escape_wait(int value);
  reg_write(RegEscapeWait, 32'(value));
  env.model.escape_wait = value;
  foreach (env.sb.live[id]) begin
    if (env.sb.live[id].escape_wait > value) env.sb.live[id].escape_wait = value;
  end
endtask

// The probe must leave on the request escape VC at E, exactly when the
// model says for a fall-back at zero load, or inside [earliest, latest]
task automatic expect_fallback(switch_packet probe, longint earliest, longint latest, string what);
  longint arrived;
  wait_delivered(probe, 1000);
  arrived = probe.sent_cycle[0];
  check(probe.out_port == PORT_E && probe.out_vc == VcReqEscape,
        $sformatf("%s: %s left on %s VC %0d, expected E VC %0d", what, probe.describe(),
                  port_name(probe.out_port), probe.out_vc, VcReqEscape));
  check(probe.out_cycle.size() != 0 && probe.out_cycle[0] >= earliest &&
        probe.out_cycle[0] <= latest,
        $sformatf("%s: fell back %0d cycles after arrival, expected %0d to %0d", what,
                  probe.out_cycle.size() != 0 ? probe.out_cycle[0] - arrived : -1,
                  earliest - arrived, latest - arrived));
endtask

task automatic wait_head_sent(switch_packet pkt);
  while (pkt.sent == 0) @(posedge clk);
endtask

task automatic test_escape_wait();
  switch_packet probe;
  switch_packet held[$];
  longint       arrived;
  longint       written;
  longint       fallback;

  reg_expect(RegEscapeWait, 0);
  reg_write(RegEscapeWait, 32'hFFFF_FF1F);
  reg_expect(RegEscapeWait, 32'h1F);
  set_escape_wait(0);

  // Every adaptive request VC at E held by an open packet from W
  for (int a = 0; a < AdaptiveVcs; a++) begin
    env.sources[PORT_W].hold_at[vc_adaptive(CLASS_REQ, a)] = 1;
    held.push_back(packet_to(PORT_W, vc_adaptive(CLASS_REQ, a), PORT_E, 4));
    while (held[a].received == 0) @(posedge clk);
    cycles(3);
  end

  // Reset value 0 falls back at once, and a wait of N delays it by N
  foreach (held[index]) begin
    check(held[index].out_vc == vc_adaptive(CLASS_REQ, index),
          $sformatf("held %s took VC %0d", held[index].describe(), held[index].out_vc));
  end
  for (int step = 0; step < 4; step++) begin
    int wait_value;
    wait_value = step == 0 ? 0 : step == 1 ? 1 : step == 2 ? 8 : $urandom_range(2, 40);
    set_escape_wait(wait_value);
    cycles(2);
    probe = packet_to(PORT_N, vc_adaptive(CLASS_REQ, 0), PORT_E, 1 + step % 2);
    wait_head_sent(probe);
    fallback = env.model.fallback_cycle(probe.sent_cycle[0]);
    expect_fallback(probe, fallback, fallback, $sformatf("wait %0d", wait_value));
    cycles(4);
  end

  // An adaptive VC that frees during the wait is taken instead
  set_escape_wait(60);
  probe = packet_to(PORT_N, vc_adaptive(CLASS_REQ, 0), PORT_E, 2);
  wait_head_sent(probe);
  arrived = probe.sent_cycle[0];
  cycles(12);
  check(probe.received == 0, $sformatf("wait 60: %s left after %0d cycles", probe.describe(),
                                       env.cycle - arrived));
  env.sources[PORT_W].hold_at[vc_adaptive(CLASS_REQ, 0)] = -1;
  wait_delivered(held[0]);
  wait_delivered(probe, 200);
  check(probe.out_port == PORT_E && probe.out_vc == vc_adaptive(CLASS_REQ, 0) &&
        probe.out_cycle[0] < env.model.fallback_cycle(arrived),
        $sformatf("wait 60, A0 freed: %s left on %s VC %0d after %0d cycles, expected E VC %0d",
                  probe.describe(), port_name(probe.out_port), probe.out_vc,
                  probe.out_cycle[0] - arrived, vc_adaptive(CLASS_REQ, 0)));
  env.sources[PORT_W].hold_at[vc_adaptive(CLASS_REQ, 0)] = 1;
  held[0] = packet_to(PORT_W, vc_adaptive(CLASS_REQ, 0), PORT_E, 4);
  while (held[0].received == 0) @(posedge clk);
  cycles(3);

  // A write while the head waits. Lowered below the time already waited,
  // the head falls back within a few cycles of the answer. Raised before
  // the old wait ends, the head waits for the new value.
  set_escape_wait(200);
  probe = packet_to(PORT_N, vc_adaptive(CLASS_REQ, 0), PORT_E, 1);
  wait_head_sent(probe);
  cycles(20);
  check(probe.received == 0, "wait 200: probe left early");
  set_escape_wait(5);
  written = env.cycle;
  expect_fallback(probe, written - 1, written + 3, "wait 200 lowered to 5");

  set_escape_wait(12);
  probe = packet_to(PORT_N, vc_adaptive(CLASS_REQ, 0), PORT_E, 1);
  wait_head_sent(probe);
  set_escape_wait(30);
  fallback = env.model.fallback_cycle(probe.sent_cycle[0]);
  expect_fallback(probe, fallback, fallback, "wait 12 raised to 30");

  // Back to an immediate fall-back
  set_escape_wait(0);
  foreach (held[index]) env.sources[PORT_W].hold_at[vc_adaptive(CLASS_REQ, index)] = -1;
  wait_quiet(2000);
endtask

// Guard drops

task automatic expect_drop(switch_packet pkt, event_reason_e reason);
  wait_quiet(2000);
  check(pkt.drop == reason, $sformatf("model predicts reason %0d for %s, test expects %0d",
                                      pkt.drop, pkt.describe(), reason));
endtask

task automatic test_guard();
  switch_packet pkt;
  switch_packet blocked;
  switch_packet others[$];
  longint       sent;

  // Escape-to-escape turn N to E, at zero load for the drop timing
  pkt = packet_to(PORT_N, VcReqEscape, PORT_E, 1, 1'b1);
  wait_quiet(200);
  sent = pkt.sent_cycle[0];
  check(pkt.drop == EVENT_TURN_DENIED && env.credit_cycle[PORT_N] == sent + 2 &&
        env.event_cycle[PORT_N] == sent + 3 && env.error_rise_cycle == sent + 4,
        $sformatf("drop timing: credit %0d event %0d error head %0d cycles after the head, expected 2, 3, 4",
                  env.credit_cycle[PORT_N] - sent, env.event_cycle[PORT_N] - sent,
                  env.error_rise_cycle - sent));
  pkt = packet_to(PORT_N, VcReqEscape, PORT_W, 4, 1'b1);
  expect_drop(pkt, EVENT_TURN_DENIED);
  pkt = packet_to(PORT_S, VcRspEscape, PORT_W, 3);
  expect_drop(pkt, EVENT_TURN_DENIED);
  pkt = packet_to(PORT_W, VcRspEscape, PORT_S, 3);
  expect_drop(pkt, EVENT_NONE);

  // U-turn
  pkt = packet_with_route(PORT_E, vc_adaptive(CLASS_REQ, 0), port_bit(PORT_E) | port_bit(PORT_S),
                          PORT_E, 2);
  expect_drop(pkt, EVENT_TURN_DENIED);

  // Dead primary for an ordered request, by register and by link
  set_dead_mask(4'b1000);
  pkt = packet_to(PORT_E, VcReqEscape, PORT_W, 3, 1'b1);
  expect_drop(pkt, EVENT_DEAD_OUTPUT);
  pkt = packet_with_route(PORT_N, vc_adaptive(CLASS_REQ, 0), port_bit(PORT_W) | port_bit(PORT_S),
                          PORT_W, 2, 1'b1);
  expect_drop(pkt, EVENT_DEAD_OUTPUT);
  pkt = packet_to(PORT_E, VcSched, PORT_W, 1);
  expect_drop(pkt, EVENT_DEAD_OUTPUT);
  set_dead_mask(4'b0000);
  set_link_up(4'b1011);
  pkt = packet_to(PORT_N, VcReqEscape, PORT_S, 2, 1'b1);
  expect_drop(pkt, EVENT_DEAD_OUTPUT);

  // Port set emptied by the dead mask, and one that keeps a live port
  pkt = packet_to(PORT_W, vc_adaptive(CLASS_REQ, 0), PORT_S, 5);
  expect_drop(pkt, EVENT_EMPTY_SET);
  pkt = packet_to(PORT_W, vc_adaptive(CLASS_RSP, 0), PORT_S, 2);
  expect_drop(pkt, EVENT_EMPTY_SET);
  pkt = packet_with_route(PORT_W, vc_adaptive(CLASS_REQ, 0), port_bit(PORT_S) | port_bit(PORT_E),
                          PORT_S, 2);
  expect_drop(pkt, EVENT_NONE);
  set_link_up(4'b1111);

  // Released bank
  set_banks(2'b01, 2'b10);
  pkt = env.make_packet(PORT_E, vc_adaptive(CLASS_REQ, 0), env.model.destination_through(PORT_W),
                        route_of(port_bit(PORT_W), PORT_W), 3, 1'b0, 1'b1);
  env.sources[PORT_E].add(pkt);
  expect_drop(pkt, EVENT_RELEASED_BANK);
  pkt = packet_to(PORT_E, vc_adaptive(CLASS_REQ, 0), PORT_W, 2);
  expect_drop(pkt, EVENT_NONE);
  set_banks(2'b00, 2'b00);

  // A dropped packet ended by a poisoned tail, then a good one on its VC
  pkt = packet_to(PORT_S, VcReqEscape, PORT_E, 4, 1'b1, 1'b1);
  void'(packet_to(PORT_S, VcReqEscape, PORT_N, 3, 1'b1));
  expect_drop(pkt, EVENT_TURN_DENIED);

  // Error heads wait while the NI does not take them
  env.guard_ready_rate = 0;
  set_dead_mask(4'b1000);
  repeat (3) void'(packet_to(PORT_E, VcReqEscape, PORT_W, 2, 1'b1));
  blocked = packet_to(PORT_E, VcReqEscape, PORT_S, 2, 1'b1);
  repeat (3) others.push_back(packet_to(PORT_E, vc_adaptive(CLASS_REQ, 0), PORT_N, 2));
  cycles(60);
  foreach (others[index]) check(others[index].received == others[index].length(),
                                "packet on another VC waited for a held error head");
  check(blocked.received == 0, "packet behind a held error head left previous the head was taken");
  check(env.sb.errors_waiting(PORT_E) == 3, $sformatf(
        "%0d error heads of input E outstanding while the NI holds ready low, expected 3",
        env.sb.errors_waiting(PORT_E)));
  env.guard_ready_rate = 60;
  wait_quiet(2000);
  set_dead_mask(4'b0000);

  // Tile in the north-west corner: N and W lead off the mesh
  start_test('{y: CoordBits'(0), x: CoordBits'(0)}, DefaultMax);
  pkt = env.make_packet(PORT_E, vc_adaptive(CLASS_REQ, 0), '{y: CoordBits'(0), x: CoordBits'(0)},
                        route_of(port_bit(PORT_N), PORT_N), 2);
  env.sources[PORT_E].add(pkt);
  expect_drop(pkt, EVENT_EMPTY_SET);
  pkt = env.make_packet(PORT_E, VcRspEscape, '{y: CoordBits'(0), x: CoordBits'(0)},
                        route_of(port_bit(PORT_W), PORT_W), 1);
  env.sources[PORT_E].add(pkt);
  expect_drop(pkt, EVENT_DEAD_OUTPUT);
  pkt = packet_to(PORT_S, VcReqEscape, PORT_E, 2, 1'b1);
  expect_drop(pkt, EVENT_TURN_DENIED);
  pkt = packet_to(PORT_E, VcReqEscape, PORT_S, 2, 1'b1);
  expect_drop(pkt, EVENT_NONE);
endtask

// Turn masks banked with the tables. Bank 1 forbids the escape turn E to
// S, which bank 0 allows, and each packet is checked against its own
// epoch's mask while both banks are live.

task automatic test_turn_banks();
  localparam logic [15:0] OldMask = 16'h0A0A;
  localparam logic [15:0] NewMask = 16'h0A0A | (16'h1 << (4 * PORT_E + PORT_S));
  switch_packet pkt;
  switch_packet old_request;
  switch_packet old_response;
  switch_packet new_request;
  switch_packet new_response;
  int           drops_before;

  set_turn_masks(NewMask, NewMask, 1);
  reg_expect(RegTurnReq, 32'(OldMask));
  reg_expect(RegTurnReqBank1, 32'(NewMask));
  reg_expect(RegTurnRspBank1, 32'(NewMask));

  // Live banks refuse mask writes, and a refused write changes nothing
  set_banks(2'b11, 2'b00);
  reg_write(RegTurnReq, 32'h0, 1'b1);
  reg_write(RegTurnRsp, 32'h0, 1'b1);
  reg_write(RegTurnReqBank1, 32'h0, 1'b1);
  reg_write(RegTurnRspBank1, 32'h0, 1'b1);
  reg_expect(RegTurnReq, 32'(OldMask));
  reg_expect(RegTurnRsp, 32'(OldMask));
  reg_expect(RegTurnReqBank1, 32'(NewMask));
  reg_expect(RegTurnRspBank1, 32'(NewMask));

  // Old-epoch packets make the turn, new-epoch ones are dropped
  drops_before = env.sb.drops;
  old_request = env.make_packet(PORT_E, VcReqEscape, env.model.destination_through(PORT_S),
                                route_of(port_bit(PORT_S), PORT_S), 3, 1'b1, 1'b0);
  env.sources[PORT_E].add(old_request);
  old_response = env.make_packet(PORT_E, VcRspEscape, env.model.destination_through(PORT_S),
                                 route_of(port_bit(PORT_S), PORT_S), 2, 1'b0, 1'b0);
  env.sources[PORT_E].add(old_response);
  new_request = env.make_packet(PORT_E, VcReqEscape, env.model.destination_through(PORT_S),
                                route_of(port_bit(PORT_S), PORT_S), 3, 1'b1, 1'b1);
  env.sources[PORT_E].add(new_request);
  new_response = env.make_packet(PORT_E, VcRspEscape, env.model.destination_through(PORT_S),
                                 route_of(port_bit(PORT_S), PORT_S), 2, 1'b0, 1'b1);
  env.sources[PORT_E].add(new_response);
  wait_quiet(2000);
  check(old_request.drop == EVENT_NONE && old_response.drop == EVENT_NONE &&
        old_request.received == old_request.length() &&
        old_response.received == old_response.length(),
        "turn banks: an old-epoch packet on a turn that only bank 1 forbids was not delivered");
  check(new_request.drop == EVENT_TURN_DENIED && new_response.drop == EVENT_TURN_DENIED &&
        new_request.received == 0 && new_response.received == 0,
        "turn banks: a new-epoch packet on a turn that bank 1 forbids was not dropped");
  check(env.sb.drops == drops_before + 2,
        $sformatf("turn banks: %0d drops, expected 2", env.sb.drops - drops_before));

  // A turn that both banks forbid, and one that neither does
  pkt = env.make_packet(PORT_N, VcReqEscape, env.model.destination_through(PORT_E),
                        route_of(port_bit(PORT_E), PORT_E), 2, 1'b1, 1'b0);
  env.sources[PORT_N].add(pkt);
  expect_drop(pkt, EVENT_TURN_DENIED);
  pkt = env.make_packet(PORT_W, VcRspEscape, env.model.destination_through(PORT_S),
                        route_of(port_bit(PORT_S), PORT_S), 2, 1'b0, 1'b1);
  env.sources[PORT_W].add(pkt);
  expect_drop(pkt, EVENT_NONE);

  // After the release of bank 0 its mask can be written again
  set_banks(2'b10, 2'b01);
  reg_write(RegTurnReq, 32'(NewMask));
  reg_write(RegTurnReqBank1, 32'h0, 1'b1);
  reg_expect(RegTurnReq, 32'(NewMask));
  env.model.turn_mask[0][CLASS_REQ] = NewMask;
  set_banks(2'b00, 2'b00);
  pkt = env.make_packet(PORT_E, VcReqEscape, env.model.destination_through(PORT_S),
                        route_of(port_bit(PORT_S), PORT_S), 2, 1'b1, 1'b0);
  env.sources[PORT_E].add(pkt);
  expect_drop(pkt, EVENT_TURN_DENIED);
endtask

// Ordered requests stay on the primary escape VC and in order

task automatic test_ordered();
  int       port;
  int       primary;
  int       vc;
  port_set_t ports;
  set_sinks(60, 8);
  for (int index = 0; index < 300; index++) begin
    port = $urandom_range(0, PortCount - 1);
    vc = $urandom_range(0, 3) == 0 ? vc_adaptive(CLASS_REQ, 0) : VcReqEscape;
    // Escape hops may turn only where the reset mask allows
    do primary = $urandom_range(0, PortCount - 1);
    while (primary == port || (vc == VcReqEscape && port < MeshPorts && primary < MeshPorts &&
                               env.model.turn_mask[0][CLASS_REQ][4*port+primary]));
    ports = port_bit(primary) | (port_set_t'($urandom) & ~port_bit(port));
    void'(packet_with_route(port, vc, ports, primary, $urandom_range(1, 5), 1'b1));
    if ($urandom_range(0, 2) == 0) begin
      void'(packet_to(port, vc_adaptive(CLASS_REQ, AdaptiveVcs - 1), primary, $urandom_range(1, 3)));
    end
  end
  wait_quiet(40000);
endtask

// Register map and routing tables in both banks

task automatic test_tables();
  int           hits[2];
  int           misses[2];
  int           port;
  int           epoch;
  int           entry;
  int           table_index;
  int           count;
  tile_xy_t     dst;
  logic  [31:0] bounds;
  logic  [31:0] target;
  switch_packet sent[$];

  // Reset values and refusals
  for (int vc = 0; vc < VcCount; vc++) reg_expect(RegReserve + reg_addr_t'(vc), 2);
  for (int vc = VcCount; vc < 8; vc++) reg_expect(RegReserve + reg_addr_t'(vc), 0, 1'b1);
  reg_expect(RegTurnReq, 32'h0A0A);
  reg_expect(RegTurnRsp, 32'h0A0A);
  reg_expect(RegTurnReqBank1, 32'h0A0A);
  reg_expect(RegTurnRspBank1, 32'h0A0A);
  reg_expect(RegDeadMask, 0);
  reg_expect(RegAgeLimit, 32);
  reg_expect(RegPortStatus, 32'h00);
  reg_expect(RegSharedSize, BufferFlits - 2 * VcCount);
  reg_expect(RegEscapeWait, 0);
  reg_expect(RegRouterBase + 14'h11, 0, 1'b1);
  reg_expect(RegRouterBase + 14'hFF, 0, 1'b1);
  reg_write(RegPortStatus, 32'h5, 1'b1);
  reg_write(RegSharedSize, 32'h5, 1'b1);
  reg_expect(RegSharedSize, BufferFlits - 2 * VcCount);
  reg_write(RegReserve, 32'(BufferFlits - 2 * (VcCount - 1) + 1), 1'b1);
  reg_expect(RegReserve, 2);
  reg_write(RegReserve, 32'(BufferFlits - 2 * (VcCount - 1)));
  reg_expect(RegSharedSize, 0);
  reg_write(RegReserve, 2);
  reg_write(RegDeadMask, 32'hFFFF_FFF2);
  reg_expect(RegDeadMask, 32'h2);
  reg_expect(RegPortStatus, 32'h02);
  reg_write(RegDeadMask, 0);
  reg_write(RegTurnReq, 32'hFFFF_1234);
  reg_expect(RegTurnReq, 32'h1234);
  reg_write(RegTurnReq, 32'h0A0A);
  reg_write(RegTurnRspBank1, 32'hFFFF_4321);
  reg_expect(RegTurnRspBank1, 32'h4321);
  reg_expect(RegTurnRsp, 32'h0A0A);
  reg_write(RegTurnRspBank1, 32'h0A0A);
  reg_write(RegAgeLimit, 32'h1FF);
  reg_expect(RegAgeLimit, 32'hFF);
  reg_write(RegAgeLimit, 32);
  reg_expect(switch_model::table_address(1, TableCount - 1, RectCount - 1, 1) + 1, 0, 1'b1);

  // Live banks refuse table writes
  set_banks(2'b11, 2'b00);
  reg_expect(RegPortStatus, 32'h30);
  write_entry(0, 1, 0, entry_bounds(1, 2, 1, 2), entry_target(5'b00110, 2), 1'b1);
  write_entry(1, 4, RectCount - 1, entry_bounds(1, 2, 1, 2), entry_target(5'b00110, 2), 1'b1);
  reg_expect(switch_model::table_address(0, 1, 0, 0), 0);
  reg_expect(switch_model::table_address(1, 4, RectCount - 1, 1), 0);

  // Fill both banks while neither is live
  set_banks(2'b00, 2'b00);
  for (int bank = 0; bank < 2; bank++) begin
    for (int table_index = 0; table_index < TableCount; table_index++) begin
      for (int entry = 0; entry < RectCount; entry++) begin
        int x_lo;
        int y_lo;
        int primary;
        port_set_t ports;
        x_lo = $urandom_range(0, int'(DefaultMax.x));
        y_lo = $urandom_range(0, int'(DefaultMax.y));
        if (table_index == PORT_L) begin
          do primary = $urandom_range(0, MeshPorts - 1);
          while (primary == xy_port(DefaultTile, '{y: coord_t'(y_lo), x: coord_t'(x_lo)}));
          ports = port_bit(primary) | (port_set_t'($urandom) & 5'b01111);
        end else begin
          primary = $urandom_range(0, PortCount - 1);
          ports = port_bit(primary) | port_set_t'($urandom);
        end
        bounds = entry_bounds(x_lo, $urandom_range(x_lo, int'(DefaultMax.x)), y_lo,
                              $urandom_range(y_lo, int'(DefaultMax.y)));
        if (entry == 0) bounds = $urandom;
        write_entry(bank, table_index, entry, bounds, entry_target(ports, primary,
                                                                   $urandom_range(0, 3) != 0));
      end
    end
  end
  for (int entry = 0; entry < RectCount; entry++) begin
    for (int word = 0; word < 2; word++) begin
      reg_expect(switch_model::table_address(0, 1, entry, word), env.model.table_word[0][1][entry][word]);
      reg_expect(switch_model::table_address(1, 4, entry, word), env.model.table_word[1][4][entry][word]);
    end
  end

  // One bank live at a time
  set_banks(2'b01, 2'b00);
  write_entry(0, 2, 3, entry_bounds(0, 1, 0, 1), entry_target(5'b00001, 0), 1'b1);
  write_entry(1, 2, 3, entry_bounds(0, 1, 0, 1), entry_target(5'b00001, 0));
  set_banks(2'b10, 2'b00);
  write_entry(1, 2, 3, entry_bounds(1, 1, 1, 1), entry_target(5'b00001, 0), 1'b1);
  write_entry(0, 2, 3, entry_bounds(0, 1, 0, 1), entry_target(5'b00001, 0));
  reg_expect(switch_model::table_address(1, 2, 3, 0), env.model.table_word[1][2][3][0]);
  set_banks(2'b11, 2'b00);

  // Traffic: half the destinations inside a rectangle of some table
  env.sb.keep_log = 1'b1;
  set_sinks(80, 4);
  count = 0;
  for (int index = 0; index < 400; index++) begin
    switch_packet pkt;
    route_t       route;
    port = $urandom_range(0, PortCount - 1);
    epoch = $urandom_range(0, 1);
    if ($urandom_range(0, 1) == 0) begin
      table_index = $urandom_range(0, TableCount - 1);
      entry = $urandom_range(0, RectCount - 1);
      bounds = env.model.table_word[epoch][table_index][entry][0];
      dst.x = coord_t'($urandom_range(int'(bounds[7:0]), int'(bounds[15:8])));
      dst.y = coord_t'($urandom_range(int'(bounds[23:16]), int'(bounds[31:24])));
    end else begin
      dst.x = coord_t'($urandom_range(0, int'(DefaultMax.x)));
      dst.y = coord_t'($urandom_range(0, int'(DefaultMax.y)));
    end
    if (dst == DefaultTile) continue;
    route.primary = port_e'(port == PORT_W ? PORT_E : PORT_W);
    route.port_set = port_bit(route.primary) | (port_set_t'($urandom) & ~port_bit(port));
    pkt = env.make_packet(port, $urandom_range(0, 1) ? vc_adaptive(CLASS_REQ, 0) :
                          vc_adaptive(CLASS_RSP, 0), dst, route, $urandom_range(1, 3), 1'b0,
                          epoch[0]);
    env.sources[port].add(pkt);
    sent.push_back(pkt);
  end
  wait_quiet(40000);
  foreach (sent[index]) begin
    switch_packet pkt;
    bit           hit;
    pkt = sent[index];
    if (pkt.out_port < 0 || pkt.out_port == PORT_L) continue;
    hit = 1'b0;
    for (int entry = 0; entry < RectCount; entry++) begin
      bounds = env.model.table_word[pkt.head.base.epoch][pkt.out_port][entry][0];
      target = env.model.table_word[pkt.head.base.epoch][pkt.out_port][entry][1];
      if (target[31] && pkt.head.base.dst.x >= bounds[7:0] && pkt.head.base.dst.x <= bounds[15:8] &&
          pkt.head.base.dst.y >= bounds[23:16] && pkt.head.base.dst.y <= bounds[31:24])
        hit = 1'b1;
    end
    if (hit) hits[pkt.head.base.epoch]++;
    else misses[pkt.head.base.epoch]++;
  end
  $display("tables: next-hop hits %0d and %0d, misses %0d and %0d in banks 0 and 1", hits[0],
           hits[1], misses[0], misses[1]);
  check(hits[0] > 0 && hits[1] > 0 && misses[0] > 0 && misses[1] > 0,
        "tables: a bank saw no hit or no miss");
endtask

// Poisoned tails inside open packets

task automatic test_poison();
  int output_port;
  int vc;
  set_sinks(70, 5);
  for (int port = 0; port < PortCount; port++) begin
    for (int index = 0; index < 30; index++) begin
      do output_port = $urandom_range(0, PortCount - 1); while (output_port == port);
      vc = $urandom_range(0, VcSched - 1);
      if (vc_is_escape(vc_t'(vc)) && port < MeshPorts && output_port < MeshPorts &&
          env.model.turn_mask[0][vc_class(vc_t'(vc))][4*port+output_port])
        vc = vc_adaptive(vc_class(vc_t'(vc)), 0);
      void'(packet_to(port, vc, output_port, $urandom_range(2, 5), 1'b0, $urandom_range(0, 1)));
    end
  end
  wait_quiet(20000);
endtask

// Credit reload from the downstream occupancy

task automatic test_reload();
  int budget;
  int stable;
  int previous;
  budget = env.model.reserve[VcReqEscape] + env.model.pool();

  // Credits lost downstream, then reloaded with the true occupancy
  for (int output_port = 0; output_port < MeshPorts; output_port++) begin
    int source_port;
    int lost;
    source_port = int'(opposite_port(port_e'(output_port)));
    env.sinks[output_port].withhold = 1'b1;
    repeat (20) void'(packet_to(source_port, VcReqEscape, output_port, 1));
    wait_received(output_port, 20);
    lost = output_port == 0 ? 20 : 5 * output_port;
    env.sinks[output_port].lose_credits(VcReqEscape, lost);
    env.sinks[output_port].request_reload();
    cycles(4);
    env.sinks[output_port].received = 0;
    repeat (budget + 4) void'(packet_to(source_port, VcReqEscape, output_port, 1));
    stable = 0;
    while (stable < 40) begin
      previous = env.sinks[output_port].received;
      @(posedge clk);
      stable = env.sinks[output_port].received == previous ? stable + 1 : 0;
    end
    check(env.sinks[output_port].received == budget - (20 - lost),
          $sformatf("output %s after reload to %0d: %0d flits sent, expected %0d",
                    port_name(output_port), 20 - lost, env.sinks[output_port].received,
                    budget - (20 - lost)));
    env.sinks[output_port].withhold = 1'b0;
    wait_quiet(3000);
  end

  // Reloads in the middle of traffic, with grants in the same cycle
  set_sinks(90, 6);
  for (int index = 0; index < 200; index++) begin
    int port;
    int output_port;
    port = $urandom_range(0, PortCount - 1);
    do output_port = $urandom_range(0, MeshPorts - 1); while (output_port == port);
    void'(packet_to(port, $urandom_range(0, 1) ? VcRspEscape : vc_adaptive(CLASS_RSP, 0),
                    output_port, $urandom_range(1, 4)));
  end
  for (int index = 0; index < 8; index++) begin
    cycles($urandom_range(10, 30));
    env.sinks[index % MeshPorts].request_reload();
  end
  wait_quiet(20000);
endtask

// A link that goes down under a packet that holds it, with the packet's
// credits lost downstream. The rest of the packet goes to the dead output
// and is discarded there, so the VC behind it moves on.
task automatic test_link_down();
  switch_packet long_packet;
  switch_packet behind;
  switch_packet dropped;
  switch_packet later;
  int           length;

  length = env.model.reserve[VcReqEscape] + env.model.pool() + 8;
  env.sinks[PORT_W].withhold = 1'b1;
  long_packet = packet_to(PORT_E, VcReqEscape, PORT_W, length, 1'b1);
  behind = packet_to(PORT_E, VcReqEscape, PORT_N, 3, 1'b1);
  wait_received(PORT_W, length - 8);
  cycles(20);
  check(long_packet.received < length, $sformatf("%s passed a sink that held its credits",
                                                 long_packet.describe()));

  set_link_up(4'b0111);
  env.sinks[PORT_W].withhold = 1'b0;
  dropped = packet_to(PORT_E, VcReqEscape, PORT_W, 4, 1'b1);
  wait_delivered(long_packet);
  wait_delivered(behind);
  expect_drop(dropped, EVENT_DEAD_OUTPUT);

  // Back up with a reload, and the output carries traffic again
  env.sinks[PORT_W].request_reload(1'b1);
  cycles(6);
  check(bus.link_up[PORT_W], "the W link did not come up with its reload");
  later = packet_to(PORT_E, VcReqEscape, PORT_W, length, 1'b1);
  wait_delivered(later, 4000);
  wait_quiet(4000);
endtask

// Reset in the middle of traffic, then flits in the first cycle after it

function automatic void random_traffic(int packets, bit sched = 1'b1);
  for (int index = 0; index < packets; index++) begin
    int port;
    int output_port;
    int vc;
    port = $urandom_range(0, PortCount - 1);
    do output_port = $urandom_range(0, PortCount - 1); while (output_port == port);
    vc = $urandom_range(0, sched ? VcCount - 1 : VcSched - 1);
    if (vc_is_escape(vc_t'(vc)) && port < MeshPorts && output_port < MeshPorts &&
        env.model.turn_mask[0][vc_class(vc_t'(vc))][4*port+output_port])
      vc = vc_adaptive(vc_class(vc_t'(vc)), 0);
    void'(packet_to(port, vc, output_port, vc_is_sched(vc_t'(vc)) ? 1 : $urandom_range(1, 6)));
  end
endfunction

task automatic test_reset();
  int           lost_before;
  switch_packet first[$];
  for (int round = 0; round < 3; round++) begin
    set_sinks(60, 8);
    write_entry(0, 1, 0, entry_bounds(0, 127, 0, 127), entry_target(5'b00100, 2));
    set_turn_masks(16'h0000, 16'hFFFF);
    set_dead_mask(4'b0001);
    random_traffic(200);
    cycles($urandom_range(20, 200));
    lost_before = env.sb.lost_to_reset;
    @(posedge clk);
    #3 bus.rst_n = 1'b0;
    cycles($urandom_range(1, 4));

    // The first cycle after reset: a flit on every input
    #1 bus.rst_n = 1'b1;
    $display("reset round %0d: %0d packets in flight dropped by reset", round,
             env.sb.lost_to_reset - lost_before);
    first.delete();
    for (int port = 0; port < PortCount; port++) begin
      first.push_back(packet_to(port, port == PORT_L ? VcRspEscape : vc_adaptive(CLASS_REQ, 0),
                                port == PORT_L ? PORT_N : (port + 1) % PortCount, 2));
    end
    cycles(3);
    foreach (first[index]) begin
      check(first[index].sent > 0 && first[index].sent_cycle[0] == env.release_cycle,
            $sformatf("%s was not presented in the first cycle after reset", first[index].describe()));
    end
    wait_quiet(2000);
    reg_expect(RegTurnReq, 32'h0A0A);
    reg_expect(RegDeadMask, 0);
    reg_expect(switch_model::table_address(0, 1, 0, 1), 0);
    random_traffic(60);
    wait_quiet(8000);
  end
endtask

// Long random run with congested adaptive VCs, which must drain

task automatic test_random(int packets);
  int rounds;
  int wait_value;
  if ($value$plusargs("escape_wait=%d", wait_value)) begin
    set_escape_wait(wait_value);
    $display("random: escape wait %0d", wait_value);
  end
  for (int bank = 0; bank < 2; bank++) begin
    for (int table_index = 0; table_index < MeshPorts; table_index++) begin
      for (int entry = 0; entry < 4; entry++) begin
        int x_lo;
        int y_lo;
        x_lo = $urandom_range(0, int'(DefaultMax.x));
        y_lo = $urandom_range(0, int'(DefaultMax.y));
        write_entry(bank, table_index, entry, entry_bounds(x_lo, x_lo + 1, y_lo, y_lo + 1),
                    entry_target(port_set_t'($urandom_range(1, 31)), $urandom_range(0, 4)));
      end
    end
  end
  set_banks(2'b11, 2'b00);
  set_sinks(70, 24, 35);
  rounds = packets / 200;
  for (int round = 0; round < rounds; round++) begin
    for (int index = 0; index < 200; index++) begin
      int           port;
      int           primary;
      int           vc;
      int           kind;
      bit           ordered;
      port_set_t    ports;
      tile_xy_t     dst;
      switch_packet pkt;
      port = $urandom_range(0, PortCount - 1);
      kind = $urandom_range(0, 19);
      ordered = 1'b0;
      if (kind < 12) vc = vc_adaptive(msg_class_e'(kind % 2), $urandom_range(0, AdaptiveVcs - 1));
      else if (kind < 16) vc = kind % 2 ? VcRspEscape : VcReqEscape;
      else if (kind < 18) begin
        vc = VcReqEscape;
        ordered = 1'b1;
      end else vc = VcSched;
      do begin
        primary = $urandom_range(0, PortCount - 1);
      end while (primary == port && (port == PORT_L || $urandom_range(0, 49) != 0));
      ports = port_bit(primary) | (port_set_t'($urandom) & ~port_bit(port));
      dst = env.model.destination_through(primary);
      pkt = env.make_packet(port, vc, dst, route_of(ports, primary),
                            vc == VcSched ? 1 : $urandom_range(1, 8), ordered,
                            $urandom_range(0, 1), vc != VcSched && $urandom_range(0, 15) == 0);
      env.sources[port].add(pkt);
    end

    // Slow every output for a while so the adaptive VCs fill up
    for (int output_port = 0; output_port < PortCount; output_port++) begin
      env.sinks[output_port].withhold = $urandom_range(0, 2) == 0;
    end
    cycles($urandom_range(100, 300));
    foreach (env.sinks[port]) env.sinks[port].withhold = 1'b0;
    cycles($urandom_range(100, 400));
  end
  wait_quiet(200000, 5000);
  $display("random: %0d adaptive packets fell back to escape VCs, %0d interleaved output flits",
           env.sb.fallbacks, env.sb.interleaved);
  check(env.sb.fallbacks > 0, "random: no adaptive packet fell back to an escape VC");
endtask

`include "switch_sched_tests.svh"
`include "switch_mask_tests.svh"
`include "switch_alloc_tests.svh"

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("test=%s", test_name)) test_name = "pairs";
  if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
  void'($urandom(seed));
  bus.rst_n = 1'b0;
  bus.tile_xy = DefaultTile;
  bus.mesh_max = DefaultMax;
  bus.link_up = '1;
  bus.link_masked = '0;
  bus.bank_live = 2'b00;
  bus.bank_released = 2'b00;
  env = new(bus);
  start_test();
  case (test_name)
    "pairs":        test_pairs();
    "latency":      test_latency();
    "stream":       test_stream();
    "backpressure": test_backpressure();
    "wormhole":     test_wormhole();
    "adaptive":     test_adaptive();
    "fallback":     test_fallback();
    "escape_wait":  test_escape_wait();
    "guard":        test_guard();
    "turn_banks":   test_turn_banks();
    "ordered":      test_ordered();
    "tables":       test_tables();
    "poison":       test_poison();
    "reload":       test_reload();
    "link_down":    test_link_down();
    "reset":        test_reset();
    "random":       test_random(2000);
    "bypass":       test_bypass(1'b0);
    "bypass_load":  test_bypass(1'b1);
    "demote":       test_demote();
    "bypass_credit": test_bypass_credit();
    "slot_wrap":    test_slot_wrap();
    "sched_order":  test_sched_order();
    "slot_regs":    test_slot_regs();
    "slot_check":   test_slot_check();
    "masked":       test_masked();
    "dead_wait":    test_dead_wait();
    "dead_busy":    test_dead_busy();
    "spec_order":   test_spec_order();
    "reserve_writes": test_reserve_writes();
    "reserve_floor": test_reserve_floor();
    default:        fail($sformatf("unknown test %s", test_name));
  endcase
  finish_test();
end
