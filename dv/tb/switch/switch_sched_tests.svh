// Scheduled bypass tests: timing on every pair, demotion and its events,
// bypass credits, and best-effort traffic around the bypass

localparam int SchedReserve = 12;

task automatic wait_cycle(longint target);
  while (env.cycle < target) begin
    @(negedge clk);
    #1;
  end
endtask

// Slot registers, driven straight on the slot bus
task automatic slot_access(reg_addr_t addr, reg_data_t value, bit expect_error,
                           output longint answer_cycle);
  @(posedge clk);
  #1 bus.slot_reg_req = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: value};
  do begin
    @(negedge clk);
    #1;
  end while (!bus.slot_reg_rsp.ready);
  answer_cycle = env.cycle;
  check(bus.slot_reg_rsp.error == expect_error,
        $sformatf("slot register write %h of %h: error %b, expected %b", addr, value,
                  bus.slot_reg_rsp.error, expect_error));
  bus.slot_reg_req.valid = 1'b0;
endtask

task automatic slot_length(int bank, int output_port, int length, int offset);
  longint answer;
  slot_access(RegSlotCtrlBase + reg_addr_t'(8 * bank + output_port),
              32'(length) | (32'(offset) << 16), 1'b0, answer);
  env.slots.length[bank][output_port] = length;
  env.slots.offset[bank][output_port] = offset;
  if (bus.time_valid) env.slots.start(bank, output_port, answer);
endtask

task automatic slot_entry(int bank, int output_port, int slot, int owner);
  longint answer;
  slot_access(RegSlotBase + reg_addr_t'(bank * 'h1000 + output_port * 'h100 + slot), 32'(owner),
              1'b0, answer);
  env.slots.entry[bank][output_port][slot] = owner;
endtask

// First cycle from 'from' on in which bank's table of output names owner
function automatic longint owned_cycle(int owner, int output_port, int bank, longint from);
  for (longint cycle = from; cycle < from + 4 * SlotEntries; cycle++) begin
    if (env.slots.entry[bank][output_port][env.slots.index_at(bank, output_port, cycle)] == owner)
      return cycle;
  end
  return -1;
endfunction

function automatic longint free_cycle(int owner, int output_port, int bank, longint from);
  for (longint cycle = from; cycle < from + 4 * SlotEntries; cycle++) begin
    if (env.slots.entry[bank][output_port][env.slots.index_at(bank, output_port, cycle)] != owner &&
        !env.sources[owner].planned.exists(cycle) && !env.sources[owner].planned.exists(cycle - 1))
      return cycle;
  end
  return -1;
endfunction

function automatic switch_packet plan_sched(int port, int output_port, longint cycle,
                                           bit epoch = 1'b0, bit late = 1'b0);
  switch_packet pkt;
  pkt = env.make_packet(port, VcSched, env.model.destination_through(output_port),
                        route_of(port_bit(output_port), output_port), 1, 1'b0, epoch);
  pkt.flits[0].tail = late;
  env.sources[port].plan(pkt, port == PORT_L ? cycle - 1 : cycle);
  return pkt;
endfunction

// Time running, scheduled reservation raised, random lengths and offsets in
// bank 0 and the counters ready
task automatic sched_setup(int reserve = SchedReserve);
  set_reserve(VcSched, reserve);
  env.slots.start_time_at({$urandom, $urandom});
  cycles(3);
  for (int output_port = 0; output_port < PortCount; output_port++) begin
    int length;
    length = $urandom_range(3) == 0 ? ($urandom_range(1) ? 1 : SlotEntries) :
        $urandom_range(SlotEntries, 1);
    slot_length(0, output_port, length, $urandom_range(length - 1));
  end
  cycles(env.slots.StartCycles + 2);
endtask

// A bypass credit on a quiet input appears in the cycle after arrival
task automatic expect_bypass_credit(int port, longint arrival);
  credit_t credit;
  wait_cycle(arrival + 1);
  credit = port == PORT_L ? bus.inject_credit : bus.credit_out[port];
  check(credit.valid && credit.vc == VcSched,
        $sformatf("input %s: no scheduled credit in the cycle after the bypass", port_name(port)));
endtask

task automatic test_bypass(bit loaded);
  set_sinks(100, loaded ? 6 : 0);
  sched_setup();
  if (loaded) begin
    foreach (env.sources[port]) env.sources[port].rate = 50;
  end

  for (int port = 0; port < PortCount; port++) begin
    for (int output_port = 0; output_port < PortCount; output_port++) begin
      int           slot;
      longint       on_time;
      longint       off_time;
      switch_packet on_slot;
      if (output_port == port) continue;
      if (loaded) begin
        for (int index = 0; index < 6; index++) begin
          int other;
          int target;
          other = $urandom_range(PortCount - 1);
          target = $urandom_range(PortCount - 1);
          if (other == port || target == other) continue;
          void'(packet_to(other, $urandom_range(VcSched - 1), target, $urandom_range(3, 1)));
        end
      end
      slot = $urandom_range(env.slots.length[0][output_port] - 1);
      slot_entry(0, output_port, slot, port);
      on_time = owned_cycle(port, output_port, 0, env.cycle + 6);
      on_slot = plan_sched(port, output_port, on_time);
      off_time = free_cycle(port, output_port, 0, on_time + 1);
      if (off_time >= 0) void'(plan_sched(port, output_port, off_time));
      if (!loaded) expect_bypass_credit(port, on_time);
      wait_cycle((off_time > on_time ? off_time : on_time) + 2);
      check(on_slot.bypass, $sformatf("%s on its slot did not take the bypass",
                                      on_slot.describe()));
      slot_entry(0, output_port, slot, env.slots.EntryNone);
    end
  end
  foreach (env.sources[port]) env.sources[port].rate = 100;
  wait_quiet(20000);
  check(env.slots.bypasses >= 20, $sformatf("only %0d bypasses", env.slots.bypasses));
  check(env.slots.demotions >= 1, "no demotion seen");
endtask

task automatic test_demote();
  longint       cycle;
  longint       loaded;
  switch_packet pkt;
  switch_packet old_flit;
  switch_packet new_flit;
  int           output_port;
  int           port;
  int           other;
  int           demotions;

  set_sinks(100, 0);
  sched_setup();
  output_port = $urandom_range(MeshPorts - 1);
  port = (output_port + 1 + $urandom_range(2)) % MeshPorts;
  other = PORT_L;
  slot_length(0, output_port, 16, 3);
  cycles(env.slots.StartCycles + 2);
  for (int slot = 0; slot < 16; slot += 2) slot_entry(0, output_port, slot, port);

  // Late mark: no bypass and no event
  cycle = owned_cycle(port, output_port, 0, env.cycle + 6);
  pkt = plan_sched(port, output_port, cycle, 1'b0, 1'b1);
  wait_cycle(cycle + 4);
  check(!pkt.bypass && env.slots.late_arrivals == 1, "late flit not passed as late");

  // Off its slot
  demotions = env.slots.demotions;
  cycle = free_cycle(port, output_port, 0, env.cycle + 6);
  pkt = plan_sched(port, output_port, cycle);
  wait_cycle(cycle + 4);
  check(!pkt.bypass && env.slots.demotions == demotions + 1, "off-slot flit not demoted");

  // No bypass credit while the reservation leaves none
  set_reserve(VcSched, 2);
  cycle = owned_cycle(port, output_port, 0, env.cycle + 6);
  pkt = plan_sched(port, output_port, cycle);
  wait_cycle(cycle + 4);
  check(!pkt.bypass, "bypass without a bypass credit");
  set_reserve(VcSched, SchedReserve);

  // TX not ready in the arrival cycle
  cycle = owned_cycle(port, output_port, 0, env.cycle + 6);
  pkt = plan_sched(port, output_port, cycle);
  wait_cycle(cycle - 1);
  env.sinks[output_port].ready_low = 1'b1;
  wait_cycle(cycle + 1);
  env.sinks[output_port].ready_low = 1'b0;
  wait_cycle(cycle + 4);
  check(!pkt.bypass, "bypass with the output not ready");

  // Time loaded: demoted until the counters are started again
  env.slots.load_time({$urandom, $urandom});
  wait_cycle(env.cycle + 1);
  loaded = env.slots.start_cycle[0][output_port];
  cycle = owned_cycle(port, output_port, 0, loaded + 2);
  pkt = plan_sched(port, output_port, cycle);
  cycle = owned_cycle(port, output_port, 0, loaded + env.slots.StartCycles - 1);
  void'(plan_sched(port, output_port, cycle));
  cycle = owned_cycle(port, output_port, 0, cycle + 1);
  new_flit = plan_sched(port, output_port, cycle);
  wait_cycle(cycle + 4);
  check(!pkt.bypass, "bypass before the counter was started again");
  check(new_flit.bypass == (cycle >= loaded + env.slots.StartCycles),
        "no bypass once the counter was ready");

  // Old and new epoch on one output in one slot: the old flit wins
  slot_length(1, output_port, 16, 3);
  for (int slot = 0; slot < 16; slot += 2) slot_entry(1, output_port, slot, other);
  cycles(env.slots.StartCycles + 2);
  @(posedge clk);
  #1 bus.epoch = 1'b1;
  cycle = owned_cycle(port, output_port, 0, env.cycle + 6);
  old_flit = plan_sched(port, output_port, cycle, 1'b0);
  new_flit = plan_sched(other, output_port, cycle, 1'b1);
  wait_cycle(cycle + 4);
  check(old_flit.bypass && !new_flit.bypass, "old-epoch flit did not win the clash");

  // Released bank: dropped by the guard, no demotion event
  set_banks(2'b00, 2'b10);
  cycle = owned_cycle(other, output_port, 1, env.cycle + 6);
  pkt = plan_sched(other, output_port, cycle, 1'b1);
  wait_cycle(cycle + 6);
  check(!pkt.bypass && pkt.drop == EVENT_RELEASED_BANK, "flit on a released bank not dropped");
  set_banks(2'b00, 2'b00);
  @(posedge clk);
  #1 bus.epoch = 1'b0;

  // Dead output: demoted, then dropped by the guard
  set_link_up(~(4'b1 << output_port));
  cycle = owned_cycle(port, output_port, 0, env.cycle + 6);
  pkt = plan_sched(port, output_port, cycle);
  wait_cycle(cycle + 6);
  check(!pkt.bypass && pkt.drop == EVENT_DEAD_OUTPUT, "flit to a dead output not dropped");
  set_link_up('1);

  wait_quiet(20000);
  $display("demote: %0d bypasses, %0d demotions, %0d late", env.slots.bypasses,
           env.slots.demotions, env.slots.late_arrivals);
endtask

// Bypass credits: with credits withheld downstream the bypass stops at its
// limit, the rest go through the allocator, and returned credits repay the
// bypass count first
task automatic test_bypass_credit();
  int           output_port;
  int           port;
  int           reserve;
  longint       cycle;
  switch_packet flits[$];
  int           bypassed;

  set_sinks(100, 0);
  reserve = 5;
  sched_setup(reserve);
  output_port = $urandom_range(PortCount - 1);
  port = output_port == PORT_L ? $urandom_range(MeshPorts - 1) : PORT_L;
  slot_length(0, output_port, 8, 0);
  cycles(env.slots.StartCycles + 2);
  for (int slot = 0; slot < 8; slot++) slot_entry(0, output_port, slot, port);

  env.sinks[output_port].withhold = 1'b1;
  cycle = env.cycle + 6;
  for (int index = 0; index < 8; index++) flits.push_back(plan_sched(port, output_port, cycle + index));
  wait_cycle(cycle + 12);
  bypassed = 0;
  foreach (flits[index]) bypassed += flits[index].bypass;
  check(bypassed == env.slots.limit(output_port),
        $sformatf("%0d bypasses with credits withheld, expected %0d", bypassed,
                  env.slots.limit(output_port)));
  env.sinks[output_port].withhold = 1'b0;
  wait_quiet(5000);
  check(env.slots.bypass_count[output_port] == 0, "bypass count not repaid");

  // With credits flowing every flit takes the bypass
  flits.delete();
  cycle = env.cycle + 6;
  for (int index = 0; index < 16; index++) flits.push_back(plan_sched(port, output_port, cycle + 2 * index));
  wait_quiet(5000);
  foreach (flits[index]) check(flits[index].bypass, "bypass refused with credits back");
endtask
