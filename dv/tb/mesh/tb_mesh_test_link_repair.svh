// One link direction held low and repaired near the training step time-out

class link_repair_test extends timed_test;
  localparam int StepLimit = 1024;
  // Below RETRY_LIMIT (8), or the rewinds take the link down first
  localparam int CrcLimit = 4;
  localparam int DownLimit = 400;
  localparam int RelinkLimit = 6000;
  localparam reg_addr_t RegLogStatus = RegGlobalBase + 14'h008;
  localparam reg_addr_t RegLogClear = RegGlobalBase + 14'h009;

  // Healthy wires bring the link up within this many cycles of the repair.
  // The step that runs at the repair ends within one step time-out, by the
  // time-out at the latest. A training on healthy wires then takes a few
  // hundred cycles (32 PATTERN messages of each polarity, ten MAP indices
  // or six in the small build, two RTT round trips of at most 28 cycles,
  // eight DONE cycles, 32 idle words and the reload), which a second step
  // time-out covers.
  localparam int UpBound = 2 * StepLimit;

  int     receiver = -1;
  int     port = -1;
  int     sender;
  bit     keep_first;
  int     offsets[$];
  int     watch = 6000;
  int     more_txns = 40;
  int     stuck;
  longint last_down;

  virtual function void configure();
    txns_per_tile = 0;
    load_permille = 300;
    timeout_cycles = 1500;
  endfunction

  virtual function void prepare();
    int value;
    int count = 4;
    int from = 940;
    int to = 1020;
    int step = 0;
    int late;
    string text = "";
    keep_first = $test$plusargs("crc_limit");
    void'($value$plusargs("watch=%d", watch));
    do begin
      receiver = $urandom % tiles;
      port = $urandom % MeshPorts;
    end while (!map.tile_alive(receiver) || !map.link_alive(receiver, port));
    if ($value$plusargs("repair_tile=%d", value)) receiver = value;
    if ($value$plusargs("repair_port=%d", value)) port = value;
    if (!map.link_alive(receiver, port))
      $fatal(1, "tile %0d has no live link at port %0d", receiver, port);
    sender = map.neighbour(receiver, port);

    // Repair times after the link-down, or after the keep retrain began.
    // By default some early ones at random in [from, to] and one near the
    // second step time-out.
    late = 2020 + $urandom % 25;
    void'($value$plusargs("repairs=%d", count));
    void'($value$plusargs("repair_from=%d", from));
    void'($value$plusargs("repair_to=%d", to));
    void'($value$plusargs("repair_late=%d", late));
    if ($value$plusargs("repair_step=%d", step) && step > 0) begin
      for (int at = from; at <= to; at += step) offsets.push_back(at);
    end else begin
      for (int i = 0; i < count - 1; i++) offsets.push_back(from + $urandom % (to - from + 1));
      offsets.sort();
    end
    if ($value$plusargs("repair=%d", value)) offsets = '{value};
    else if (late > 0) offsets.push_back(late);
    foreach (offsets[i]) text = {text, $sformatf(" %0d", offsets[i])};
    $display("link_repair: wires into tile %0d %s from tile %0d, %0s, repairs at%0s", receiver,
             port_name(port), sender, keep_first ? "keep retrain by CRC_LIMIT" : "link-down", text);
  endfunction

  // The receiver's time has not yet reached a logged 32-bit time
  function bit before_time(logic [31:0] value);
    logic [31:0] now = 32'(time_of(receiver));
    return $signed(value - now) > 0;
  endfunction

  function int outbound();
    return 4 * sender + (port ^ 2);
  endfunction

  task read_status(int at, int at_port, output reg_data_t status);
    read_register(at, link_register(at_port, 3), status);
  endtask

  // Flits of both classes sent on one output, as the counters give them
  task sent_flits(int at, int at_port, output longint unsigned flits);
    reg_data_t requests;
    reg_data_t responses;
    read_register(at, RegCountBase + reg_addr_t'(4 * at_port), requests);
    read_register(at, RegCountBase + reg_addr_t'(4 * at_port + 1), responses);
    flits = longint'(requests) + longint'(responses);
  endtask

  // The time stamp of the last logged event of one reason and port
  task logged_stamp(int at, event_reason_e reason, int at_port, output bit found,
                    output logic [31:0] stamp);
    reg_data_t log_status;
    found = 0;
    stamp = '0;
    read_register(at, RegLogStatus, log_status);
    for (int i = 0; i < int'(log_status[4:0]); i++) begin
      int        slot = (int'(log_status[11:8]) - int'(log_status[4:0]) + i + 32) % 16;
      reg_data_t info;
      read_register(at, RegGlobalBase + reg_addr_t'(16'h41 + 4 * slot), info);
      if (!info[31] || info[3:0] != reason || int'(info[6:4]) != at_port) continue;
      read_register(at, RegGlobalBase + reg_addr_t'(16'h40 + 4 * slot), stamp);
      found = 1;
    end
  endtask

  // Both ends up and out of training
  task both_up(output bit up, output reg_data_t near, output reg_data_t far);
    read_status(receiver, port, near);
    read_status(sender, port ^ 2, far);
    up = near[0] && !near[1] && far[0] && !far[1];
  endtask

  // Software brings a stuck link back: CONTROL.enable cleared, then set
  task relink();
    bit        up;
    reg_data_t near;
    reg_data_t far;
    longint    start = cycle;
    write_register(receiver, link_register(port, 0), 32'h0);
    write_register(sender, link_register(port ^ 2, 0), 32'h0);
    last_down = cycle;
    wait_cycles(20);
    write_register(receiver, link_register(port, 0), 32'h1);
    write_register(sender, link_register(port ^ 2, 0), 32'h1);
    do begin
      wait_cycles(16);
      both_up(up, near, far);
    end while (!up && cycle - start < RelinkLimit);
    $display("cycle %0d: relinked by CONTROL.enable, STATUS %h and %h", cycle, near, far);
    if (!up) fail($sformatf("link not up %0d cycles after CONTROL.enable was cleared and set",
                            RelinkLimit));
  endtask

  virtual task setup();
    longint unsigned first = time_of(receiver);
    wait_cycles(10);
    if (time_of(receiver) - first < 8)
      fail($sformatf("tile %0d time does not advance (%0d, then %0d)", receiver, first,
                     time_of(receiver)));
    if (keep_first) begin
      write_register(receiver, link_register(port, 'h14), CrcLimit);
      write_register(sender, link_register(port ^ 2, 'h14), CrcLimit);
    end
  endtask

  virtual task stimulus();
    bit              up;
    reg_data_t       near;
    reg_data_t       far;
    longint unsigned forward_before;
    longint unsigned forward_after;
    longint unsigned backward_before;
    longint unsigned backward_after;

    foreach (offsets[i]) repair_once(i, offsets[i]);
    $display("link_repair: %0d of %0d repairs left the link down past %0d cycles", stuck,
             offsets.size(), UpBound);

    // Software waits the drain interval from the last link-down, clears
    // both masks, and the link must carry traffic intact
    both_up(up, near, far);
    if (!up) relink();
    if (cycle - last_down < drain_interval()) wait_cycles(drain_interval() - int'(cycle - last_down));
    write_register(receiver, link_register(port, 0), 32'h5);
    write_register(sender, link_register(port ^ 2, 0), 32'h5);
    both_up(up, near, far);
    if (!up || near[3] || far[3])
      fail($sformatf("link not up and unmasked after the clear, STATUS %h and %h", near, far));
    sent_flits(receiver, port, backward_before);
    sent_flits(sender, port ^ 2, forward_before);
    txns_per_tile = more_txns;
    while (scoreboard.issued[receiver] < txns_per_tile || scoreboard.issued[sender] < txns_per_tile)
      wait_cycles(16);
    wait_cycles(500);
    sent_flits(receiver, port, backward_after);
    sent_flits(sender, port ^ 2, forward_after);
    $display("link_repair: %0d flits sent into tile %0d %s and %0d back after the clear",
             forward_after - forward_before, receiver, port_name(port),
             backward_after - backward_before);
    if (forward_after == forward_before || backward_after == backward_before)
      fail("the link carried no traffic after its masks were cleared");
    done = 1;
  endtask

  task repair_once(int index, int offset);
    bit          found;
    bit          up;
    logic [31:0] stamp;
    logic [31:0] target;
    reg_data_t   near;
    reg_data_t   far;
    longint      start;
    longint      repaired;
    longint      up_at = -1;

    write_register(receiver, RegLogClear, 32'h1);
    low_link[outbound()] = 1;
    start = cycle;
    $display("cycle %0d: repair %0d, wires into tile %0d %s held low", cycle, index, receiver,
             port_name(port));

    // The receiver's link-down, or its keep retrain with CRC_LIMIT set
    do begin
      wait_cycles(4);
      read_status(receiver, port, near);
    end while ((keep_first ? !near[1] : near[0]) && cycle - start < DownLimit);
    logged_stamp(receiver, keep_first ? EVENT_RETRAIN : EVENT_LINK_DOWN, port, found, stamp);
    if (!found) begin
      fail($sformatf("repair %0d: tile %0d %s logged no %0s %0d cycles after its wires went low, STATUS %h",
                     index, receiver, port_name(port), keep_first ? "RETRAIN" : "LINK_DOWN",
                     cycle - start, near));
      low_link.delete(outbound());
      relink();
      return;
    end
    if (!keep_first) last_down = cycle;

    // Both ends leave the up state, the far end on the receiver's training messages
    if (!keep_first) begin
      do begin
        wait_cycles(4);
        read_status(sender, port ^ 2, far);
      end while (far[0] && cycle - start < DownLimit);
      if (far[0])
        fail($sformatf("repair %0d: tile %0d %s still up, STATUS %h", index, sender,
                       port_name(port ^ 2), far));
    end

    // Repair at the receiver's time stamp plus the offset
    target = stamp + 32'(offset);
    if (!before_time(target))
      fail($sformatf("repair %0d: time %0d already past the repair time %0d", index,
                     time_of(receiver), target));
    while (before_time(target)) wait_cycles(1);
    low_link.delete(outbound());
    repaired = cycle;
    $display("cycle %0d: repair %0d, wires healthy %0d cycles after the %0s at time %0d", cycle,
             index, offset, keep_first ? "keep retrain" : "link-down", stamp);

    do begin
      wait_cycles(16);
      both_up(up, near, far);
      if (up && up_at < 0) up_at = cycle;
    end while (!up && cycle - repaired < watch);
    if (up_at >= 0 && up_at - repaired <= UpBound) begin
      $display("cycle %0d: repair %0d, link up %0d cycles after the repair, STATUS %h and %h",
               cycle, index, up_at - repaired, near, far);
    end else begin
      stuck++;
      fail($sformatf("repair %0d at %0d cycles: link %0s %0d cycles after the repair, the bound is %0d, STATUS %h at tile %0d and %h at tile %0d",
                     index, offset, up ? "up only" : "still down", up ? up_at - repaired : watch,
                     UpBound, near, receiver, far, sender));
      if (!up) relink();
    end
    if (keep_first) last_down = cycle;
    wait_cycles(200);
  endtask
endclass
