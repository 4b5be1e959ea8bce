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

// Order across the bypass: flits on consecutive slots behind a demoted flit
// of the same input must not overtake it, and the bypass resumes after a
// free slot
task automatic test_sched_order();
  int           output_port;
  int           port;
  int           held;
  longint       cycle;
  switch_packet flits[$];
  switch_packet after;

  set_sinks(100, 0);
  sched_setup();
  output_port = $urandom_range(MeshPorts - 1);
  port = $urandom_range(1) ? PORT_L : (output_port + 1 + $urandom_range(2)) % MeshPorts;
  slot_length(0, output_port, 16, 0);
  cycles(env.slots.StartCycles + 2);
  for (int slot = 0; slot < 16; slot++) slot_entry(0, output_port, slot, port);

  // The output is not ready for the first flit
  held = env.slots.held_behind;
  cycle = env.cycle + 8;
  for (int index = 0; index < 5; index++) flits.push_back(plan_sched(port, output_port, cycle + index));
  after = plan_sched(port, output_port, cycle + 10);
  wait_cycle(cycle - 1);
  env.sinks[output_port].ready_low = 1'b1;
  wait_cycle(cycle + 1);
  env.sinks[output_port].ready_low = 1'b0;
  wait_quiet(5000);
  check(!flits[0].bypass && !flits[1].bypass, "flit bypassed a demoted flit of its input");
  check(env.slots.held_behind >= held + 2,
        $sformatf("only %0d flits held behind a demoted flit", env.slots.held_behind - held));
  check(after.bypass, "no bypass after the input's scheduled VC drained");

  // A late flit first, then flits on the next slots, a free slot and one more
  flits.delete();
  held = env.slots.held_behind;
  cycle = env.cycle + 8;
  flits.push_back(plan_sched(port, output_port, cycle, 1'b0, 1'b1));
  for (int index = 1; index < 4; index++) flits.push_back(plan_sched(port, output_port, cycle + index));
  after = plan_sched(port, output_port, cycle + 5);
  wait_quiet(5000);
  check(env.slots.held_behind == held + 3,
        $sformatf("%0d flits held behind a late flit, expected 3", env.slots.held_behind - held));
  check(after.bypass, "no bypass one free slot after the held flits");
endtask

// Time loaded just below the 64-bit wrap with length 100, then a commit that
// changes the length to 64 in the cycle where the old counter wraps
task automatic test_slot_wrap();
  int           output_port;
  int           port;
  int           other;
  int           length;
  int           new_length;
  longint       cycle;
  longint       wrap;
  switch_packet flits[$];
  switch_packet clashed[$];

  set_sinks(100, 0);
  set_reserve(VcSched, SchedReserve);
  output_port = $urandom_range(MeshPorts - 1);
  port = (output_port + 1 + $urandom_range(2)) % MeshPorts;
  other = PORT_L;
  length = SlotEntries < 100 ? SlotEntries - 3 : 100;
  new_length = SlotEntries < 64 ? SlotEntries / 2 : 64;
  env.slots.start_time_at('1 - 64'(env.slots.StartCycles + 40));
  cycles(3);
  slot_length(0, output_port, length, $urandom_range(length - 1));
  slot_length(1, output_port, new_length, 0);
  for (int slot = 0; slot < length; slot += 3) slot_entry(0, output_port, slot, port);
  for (int slot = 0; slot < new_length; slot += 2) slot_entry(1, output_port, slot, other);
  cycles(env.slots.StartCycles + 2);

  // Flits on their slots on both sides of the time wrap
  cycle = owned_cycle(port, output_port, 0, env.cycle + 6);
  while (cycle > 0 && cycle < env.cycle + 120) begin
    flits.push_back(plan_sched(port, output_port, cycle));
    cycle = owned_cycle(port, output_port, 0, cycle + 1);
  end
  wait_quiet(5000);
  check(env.slots.time_value < 64'(1000), "time did not wrap");
  foreach (flits[index]) check(flits[index].bypass, $sformatf("%s missed its slot near the wrap",
                                                              flits[index].describe()));

  // Commit in the cycle where bank 0 wraps: new-epoch flits use bank 1 from
  // that cycle on, old-epoch flits keep bank 0
  wrap = env.cycle + 10;
  while (env.slots.index_at(0, output_port, wrap) != 0) wrap++;
  wait_cycle(wrap - 3);
  @(posedge clk);
  #1 bus.epoch = 1'b1;
  // Where both banks own the slot, the old-epoch flit wins and the other
  // is demoted.
  flits.delete();
  clashed.delete();
  for (longint at = wrap; at < wrap + 8; at++) begin
    bit new_owned;
    bit old_owned;
    new_owned = env.slots.entry[1][output_port][env.slots.index_at(1, output_port, at)] == other;
    old_owned = env.slots.entry[0][output_port][env.slots.index_at(0, output_port, at)] == port;
    if (new_owned && old_owned) clashed.push_back(plan_sched(other, output_port, at, 1'b1));
    else if (new_owned) flits.push_back(plan_sched(other, output_port, at, 1'b1));
    if (old_owned) flits.push_back(plan_sched(port, output_port, at, 1'b0));
  end
  wait_quiet(5000);
  check(flits.size() != 0, "no flit planned across the commit");
  foreach (flits[index]) check(flits[index].bypass, $sformatf("%s missed its slot at the commit",
                                                              flits[index].describe()));
  foreach (clashed[index]) check(!clashed[index].bypass, $sformatf("%s won a clash with an old flit",
                                                                   clashed[index].describe()));
  @(posedge clk);
  #1 bus.epoch = 1'b0;
endtask

task automatic slot_read(reg_addr_t addr, reg_data_t expected, bit expect_error = 1'b0);
  @(posedge clk);
  #1 bus.slot_reg_req = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
  do begin
    @(negedge clk);
    #1;
  end while (!bus.slot_reg_rsp.ready);
  check(bus.slot_reg_rsp.error == expect_error,
        $sformatf("slot register read %h: error %b, expected %b", addr, bus.slot_reg_rsp.error,
                  expect_error));
  if (!expect_error) begin
    check(bus.slot_reg_rsp.rdata == expected,
          $sformatf("slot register %h reads %h, expected %h", addr, bus.slot_reg_rsp.rdata,
                    expected));
  end
  bus.slot_reg_req.valid = 1'b0;
endtask

task automatic slot_read_value(reg_addr_t addr, output reg_data_t value);
  @(posedge clk);
  #1 bus.slot_reg_req = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
  do begin
    @(negedge clk);
    #1;
  end while (!bus.slot_reg_rsp.ready);
  check(!bus.slot_reg_rsp.error, $sformatf("slot register read %h answered with an error", addr));
  value = bus.slot_reg_rsp.rdata;
  bus.slot_reg_req.valid = 1'b0;
endtask

// Slot register block: reset values, refused writes, live banks, read back
task automatic test_slot_regs();
  longint    answer;
  reg_addr_t length_addr;
  reg_addr_t entry_addr;
  int        output_port;
  int        bank;

  output_port = $urandom_range(PortCount - 1);
  bank = $urandom_range(1);
  length_addr = RegSlotCtrlBase + reg_addr_t'(8 * bank + output_port);
  entry_addr = RegSlotBase + reg_addr_t'(bank * 'h1000 + output_port * 'h100 +
                                         $urandom_range(SlotEntries - 1));

  // Reset values
  slot_read(length_addr, 32'(SlotEntries));
  slot_read(entry_addr, 32'd7);
  slot_read(RegSlotCtrlBase + 14'h10, '0);
  slot_read(RegSlotCtrlBase + 14'h11, '0);
  slot_read(RegSlotCtrlBase + 14'h13, '0);

  // Refused values leave the register as it was
  slot_access(length_addr, 32'd0, 1'b1, answer);
  slot_access(length_addr, 32'(SlotEntries + 1), 1'b1, answer);
  slot_access(length_addr, 32'd10 | (32'd10 << 16), 1'b1, answer);
  slot_read(length_addr, 32'(SlotEntries));
  slot_access(entry_addr, 32'd5, 1'b1, answer);
  slot_access(entry_addr, 32'd6, 1'b1, answer);
  slot_read(entry_addr, 32'd7);
  slot_access(RegSlotCtrlBase + 14'h13, 32'd1, 1'b1, answer);
  slot_access(RegSlotCtrlBase + 14'h11, 32'd0, 1'b1, answer);
  slot_read(RegSlotCtrlBase + 14'h1F, '0, 1'b1);
  slot_read(RegSlotBase + reg_addr_t'(bank * 'h1000 + 5 * 'h100), '0, 1'b1);

  // Accepted values read back, lengths 1 and the largest
  slot_access(length_addr, 32'd1, 1'b0, answer);
  slot_read(length_addr, 32'd1);
  slot_access(length_addr, 32'(SlotEntries) | (32'(SlotEntries - 1) << 16), 1'b0, answer);
  slot_read(length_addr, 32'(SlotEntries) | (32'(SlotEntries - 1) << 16));
  slot_access(entry_addr, 32'd4, 1'b0, answer);
  slot_read(entry_addr, 32'd4);

  // A live bank refuses writes and keeps its values
  set_banks(2'b01 << bank, 2'b00);
  slot_access(length_addr, 32'd3, 1'b1, answer);
  slot_access(entry_addr, 32'd2, 1'b1, answer);
  slot_read(length_addr, 32'(SlotEntries) | (32'(SlotEntries - 1) << 16));
  slot_read(entry_addr, 32'd4);
  set_banks(2'b00, 2'b00);
endtask

// Reservation check: peaks over every window of the periodic tables,
// counted here by brute force
task automatic test_slot_check();
  int        bank;
  int        window;
  int        peak[MeshPorts];
  longint    answer;
  reg_data_t status;
  reg_data_t peaks;
  int        waited;

  set_reserve(VcSched, $urandom_range(12, 4));
  for (int round = 0; round < 4; round++) begin
    bank = $urandom_range(1);
    window = round == 0 ? 1 : $urandom_range(63, 1);
    for (int output_port = 0; output_port < MeshPorts; output_port++) begin
      int length;
      length = round == 1 ? SlotEntries : (round == 2 ? 1 : $urandom_range(SlotEntries, 1));
      slot_length(bank, output_port, length, 0);
      for (int slot = 0; slot < length; slot++) begin
        int owner;
        owner = $urandom_range(2) == 0 ? env.slots.EntryNone : $urandom_range(PortCount - 1);
        if (owner != env.slots.entry[bank][output_port][slot]) slot_entry(bank, output_port, slot, owner);
      end
      peak[output_port] = 0;
      for (int first = 0; first < length; first++) begin
        int count = 0;
        for (int step = 0; step < window; step++) begin
          count += env.slots.entry[bank][output_port][(first + step) % length] != env.slots.EntryNone;
        end
        if (count > peak[output_port]) peak[output_port] = count;
      end
    end

    slot_access(RegSlotCtrlBase + 14'h11, 32'(bank) | (32'(window) << 8), 1'b0, answer);
    waited = 0;
    do begin
      slot_read_value(RegSlotCtrlBase + 14'h11, status);
      waited++;
    end while (!status[17] && waited < 400);
    check(status[17] && !status[16], $sformatf("check not done: status %h", status));
    slot_read_value(RegSlotCtrlBase + 14'h12, peaks);
    for (int output_port = 0; output_port < MeshPorts; output_port++) begin
      check(int'(peaks[8*output_port+:8]) == peak[output_port],
            $sformatf("round %0d bank %0d window %0d: peak of %s reads %0d, expected %0d", round,
                      bank, window, port_name(output_port), peaks[8*output_port+:8],
                      peak[output_port]));
      check(status[20+output_port] == (peak[output_port] > env.slots.limit(output_port)),
            $sformatf("fail bit of %s is %b with peak %0d and limit %0d", port_name(output_port),
                      status[20+output_port], peak[output_port], env.slots.limit(output_port)));
    end
  end
endtask
