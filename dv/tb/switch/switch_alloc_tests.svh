// Switch allocation order

// Non-speculative requests win both arbiters. A packet that holds its
// output VC is stopped by out_ready_i with the rest of its flits in the
// buffer. A head on another VC of its input and a head at another input
// that names its output then wait for the same release, and both may leave
// only after the holder's last flit.
task automatic test_spec_order();
  int           length;
  int           input_port;
  int           output_port;
  int           other_output;
  int           other_input;
  longint       tail_cycle;
  switch_packet holder;
  switch_packet same_input;
  switch_packet same_output;

  set_turn_masks('0, '0);
  length = 16;
  for (int round = 0; round < 6; round++) begin
    input_port = $urandom_range(0, PortCount - 1);
    output_port = other_port(input_port);
    other_output = other_port(input_port, output_port);
    do other_input = $urandom_range(0, PortCount - 1);
    while (other_input == input_port || other_input == output_port);

    // The holder's head leaves, then both outputs stop
    holder = packet_to(input_port, vc_adaptive(CLASS_REQ, 0), output_port, length);
    while (holder.received == 0) @(posedge clk);
    env.sinks[output_port].ready_low = 1'b1;
    env.sinks[other_output].ready_low = 1'b1;
    while (holder.sent < length) @(posedge clk);
    cycles(6);

    // Two heads of the other class, so neither asks for the holder's VC
    same_input = packet_to(input_port, vc_adaptive(CLASS_RSP, 0), other_output, 2);
    same_output = packet_to(other_input, vc_adaptive(CLASS_RSP, 0), output_port, 2);
    while (same_input.sent < 2 || same_output.sent < 2) @(posedge clk);
    cycles(6);
    check(holder.received <= length / 2 && same_input.received == 0 && same_output.received == 0,
          $sformatf("spec_order: %0d of %0d holder flits out before the release", holder.received,
                    length));

    // Both outputs come back in one cycle
    env.sinks[output_port].ready_low = 1'b0;
    env.sinks[other_output].ready_low = 1'b0;
    wait_quiet(2000);
    tail_cycle = holder.out_cycle[length-1];
    check(same_input.out_cycle[0] > tail_cycle,
          $sformatf("spec_order: head %s left in cycle %0d, before the last flit of %s in %0d",
                    same_input.describe(), same_input.out_cycle[0], holder.describe(), tail_cycle));
    check(same_output.out_cycle[0] > tail_cycle,
          $sformatf("spec_order: head %s left in cycle %0d, before the last flit of %s in %0d",
                    same_output.describe(), same_output.out_cycle[0], holder.describe(),
                    tail_cycle));
  end
  spec_order_drop();
endtask

// Removing a dropped flit wins the input arbiter like a non-speculative
// request. Two dropped requests fill the error head registers while the NI
// takes none, so a long dropped request waits at the front of its VC with
// all its flits in the buffer. Once it is being removed, a head on another
// VC of the same input may leave only after its last flit.
task automatic spec_order_drop();
  int           length;
  int           drop_vc;
  longint       removed_cycle;
  switch_packet filler[$];
  switch_packet dropped;
  switch_packet head;

  length = 10;
  drop_vc = int'(VcReqEscape);
  env.guard_ready_rate = 0;
  set_dead_mask(4'b1000);
  repeat (2) filler.push_back(packet_to(PORT_E, drop_vc, PORT_W, 1, 1'b1));
  wait_sent(filler);
  cycles(10);
  dropped = packet_to(PORT_E, drop_vc, PORT_W, length, 1'b1);
  env.sinks[PORT_N].ready_low = 1'b1;
  head = packet_to(PORT_E, vc_adaptive(CLASS_RSP, 0), PORT_N, 2);
  while (dropped.sent < length || head.sent < 2) @(posedge clk);
  cycles(10);
  check(env.sources[PORT_E].outstanding[drop_vc] == length && head.received == 0,
        $sformatf("spec_order: %0d flits of VC %0d held at input E before the release, expected %0d",
                  env.sources[PORT_E].outstanding[drop_vc], drop_vc, length));

  // The NI takes the error heads, and the head's output opens once the
  // first flit of the dropped packet has been removed
  env.guard_ready_rate = 100;
  while (env.sources[PORT_E].outstanding[drop_vc] == length) @(posedge clk);
  env.sinks[PORT_N].ready_low = 1'b0;
  while (env.sources[PORT_E].outstanding[drop_vc] != 0) @(posedge clk);
  removed_cycle = env.cycle;
  wait_quiet(2000);
  check(dropped.drop == EVENT_DEAD_OUTPUT && head.received == head.length(),
        $sformatf("spec_order: %s reason %0d, %s delivered %0d flits", dropped.describe(),
                  dropped.drop, head.describe(), head.received));
  check(head.out_cycle[0] > removed_cycle,
        $sformatf("spec_order: head %s left in cycle %0d, before the last flit of dropped %s was removed in %0d",
                  head.describe(), head.out_cycle[0], dropped.describe(), removed_cycle));
  set_dead_mask(4'b0000);
endtask

// Reservation writes with the links up and no traffic in flight. The credit
// flags follow a write up to two cycles late. After each write, traffic on
// the VCs that still have a credit must pass the sinks' credit check.
task automatic reserve_traffic();
  set_sinks(80, 4);
  for (int output_port = 0; output_port < MeshPorts; output_port++) begin
    int input_port;
    input_port = (output_port + 2) % MeshPorts;
    void'(packet_to(input_port, 0, output_port, 4));
    void'(packet_to(input_port, 1, output_port, 4));
    void'(packet_to(PORT_L, vc_adaptive(CLASS_RSP, 0), output_port, 4));
  end
  wait_quiet(4000);
endtask

task automatic test_reserve_writes();
  set_turn_masks('0, '0);

  // RESERVE[1] to its floor of 1, then RESERVE[0] takes every slot the
  // others leave, so VC 1 has its one reserved flit and no pool
  set_reserve(1, 1);
  set_reserve(0, BufferFlits - 2 * (VcCount - 2) - 1);
  reg_expect(RegSharedSize, 0);
  reserve_traffic();
  set_reserve(0, 2);
  reg_expect(RegSharedSize, BufferFlits - 2 * (VcCount - 1) - 1);
  reserve_traffic();
  set_reserve(1, 2);

  // RESERVE[1] to 1 while the pool is empty
  set_reserve(0, BufferFlits - 2 * (VcCount - 1));
  reg_expect(RegSharedSize, 0);
  set_reserve(1, 1);
  reg_expect(RegSharedSize, 1);
  reserve_traffic();
  set_reserve(0, 2);
  set_reserve(1, 2);
  reg_expect(RegSharedSize, BufferFlits - 2 * VcCount);
  reserve_traffic();
endtask

// RESERVE write judged by the model, then every reservation and the pool
// read back
task automatic reserve_write_checked(int vc, logic [31:0] value);
  bit accepted;
  accepted = env.model.reserve_accepts(vc, value);
  reg_write(RegReserve + reg_addr_t'(vc), value, !accepted);
  if (accepted) env.model.reserve[vc] = int'(value[OccBits-1:0]);
  for (int v = 0; v < VcCount; v++) begin
    reg_expect(RegReserve + reg_addr_t'(v), 32'(env.model.reserve[v]));
  end
  reg_expect(RegSharedSize, 32'(env.model.pool()));
endtask

// Packets of every VC through every mesh output
task automatic floor_traffic();
  int count;
  count = env.sb.delivered;
  set_sinks(80, 4);
  for (int output_port = 0; output_port < MeshPorts; output_port++) begin
    for (int vc = 0; vc < VcCount; vc++) begin
      void'(packet_to((output_port + 2) % MeshPorts, vc, output_port,
                      vc_is_sched(vc_t'(vc)) ? 1 : 4));
      count++;
    end
  end
  wait_quiet(8000);
  check(env.sb.delivered == count, $sformatf("reserve_floor: %0d of %0d packets delivered",
                                             env.sb.delivered, count));
endtask

// Reservation floor: 0 only on the scheduled VC
task automatic test_reserve_floor();
  int refused;
  set_turn_masks('0, '0);

  // 0 on each VC in turn, plainly and with only unlisted bits set
  refused = 0;
  for (int vc = 0; vc < VcCount; vc++) begin
    if (!env.model.reserve_accepts(vc, '0)) refused++;
    reserve_write_checked(vc, '0);
    reserve_write_checked(vc, 32'(1) << OccBits);
    reserve_write_checked(vc, 2);
  end
  check(refused == VcCount - 1, $sformatf("reserve_floor: model refuses 0 on %0d VCs, expected %0d",
                                          refused, VcCount - 1));

  // Smallest legal setting, then traffic on every VC
  for (int vc = 0; vc < VcCount; vc++) reserve_write_checked(vc, 1);
  for (int vc = 0; vc < VcCount; vc++) reserve_write_checked(vc, '0);
  floor_traffic();

  // A refused 0 with the pool already empty
  reserve_write_checked(VcReqEscape, 32'(BufferFlits - (VcCount - 2)));
  for (int vc = 0; vc < VcCount; vc++) reserve_write_checked(vc, '0);
  reserve_write_checked(VcReqEscape, 1);

  for (int vc = 0; vc < VcCount; vc++) reserve_write_checked(vc, 2);
  floor_traffic();
endtask
