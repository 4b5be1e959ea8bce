// Write ordering per pair, the park buffer, write rate and the start wait,
// included in tb_ni

task automatic hold_escape(bit held);
  net.escape_held[0] = held;
  net.escape_held[1] = held;
endtask

task automatic wait_until(longint target_cycle);
  while (cycle < target_cycle) @(posedge clk);
endtask

task automatic wait_request(ni_txn txn, int limit);
  int waited = 0;
  while (!txn.request_done && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(txn.request_done, $sformatf("%s not taken after %0d cycles", txn.describe(), limit));
endtask

// The stamp is the time registered on entry in the cycle of the handshake
function automatic void check_stamp(ni_txn txn, ni_packet packet, string what);
  int difference;
  if (packet == null) return;
  difference = int'(signed'(txn.request_time - packet.head.stamp));
  check(difference == 1,
        $sformatf("%s: %s stamped %0d, handshake at time %0d", what, txn.describe(),
                  packet.head.stamp, txn.request_time));
endfunction

// Cycle in which the answer to a request reached its source, or -1
function automatic longint answer_cycle(ni_packet request);
  foreach (net.delivered[i]) begin
    ni_packet answer = net.delivered[i];
    if (answer.message_class() == CLASS_RSP && answer.target == request.source &&
        answer.head.tag == request.head.tag && answer.head.gen == request.head.gen &&
        answer.head.stamp == request.head.stamp)
      return answer.tail_cycle;
  end
  return -1;
endfunction

// Decision rules that the ports show. A write whose pair's next AW came
// before its last W beat goes ordered, and a write injected before the
// answer to an earlier one of its pair came back goes ordered too.
function automatic void check_decisions(ni_txn first, ni_txn second, string what);
  ni_packet first_packet = find_request(first);
  ni_packet second_packet = find_request(second);
  longint   first_answer;
  if (first_packet == null || second_packet == null) return;
  first_answer = answer_cycle(first_packet);
  if (second.request_cycle < first.data_cycle)
    check(first_packet.head.ordered,
          $sformatf("%s: %s went adaptive with the next AW of its pair before its last W beat",
                    what, first.describe()));
  if (first_answer < 0 || second_packet.inject_cycle < first_answer)
    check(second_packet.head.ordered,
          $sformatf("%s: %s went adaptive while %s was outstanding", what, second.describe(),
                    first.describe()));
endfunction

function automatic string sent_as(ni_txn txn);
  ni_packet packet = find_request(txn);
  if (packet == null) return "not sent";
  return $sformatf("%s epoch %0d at %0d #%0d", packet.head.ordered ? "ordered" : "adaptive",
                   packet.head.base.epoch, packet.inject_cycle, packet.serial);
endfunction

// DR-21: two writes of one pair at every AW offset. The escape route is
// slow and held busy, so a second write sent adaptive while the first is
// ordered lands first and leaves the first write's data in memory.

task automatic test_pair_offsets();
  int max_offset = 24;
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;
  net.escape_extra = 150;
  $display("first len  offset  first                         second");
  for (int long_first = 0; long_first < 2; long_first++)
  for (int offset = 1; offset <= max_offset; offset++) begin
    int    base = 8192 * (32 * long_first + offset);
    ni_txn first = make_write(axi_id_t'(3), TileB, base, long_first ? 15 : 0, 1'b1);
    ni_txn second = make_write(axi_id_t'(3), TileB, base, long_first ? 3 : 0, 1'b1);
    hold_escape(1'b1);
    core[0].push(first);
    if (offset == 1) core[0].push(second);
    wait_request(first, 1000);
    if (offset > 1) begin
      wait_cycles(offset - 2);
      core[0].push(second);
    end
    wait_cycles(300);
    hold_escape(1'b0);
    wait_complete(first, 3000, "pair_offsets: first write");
    wait_complete(second, 3000, "pair_offsets: second write");
    $display("%9d  %6d  %-28s  %s", first.len, int'(second.request_cycle - first.request_cycle),
             sent_as(first), sent_as(second));
    check_decisions(first, second, "pair_offsets");
    check_stamp(first, find_request(first), "pair_offsets");
    check_stamp(second, find_request(second), "pair_offsets");
    local_failures += model.compare_sram(sram[1], OffsetBits'(base), first.beats() * StrbBits);
  end
  drain(5000);
endtask

// DR-21: the epoch changes on each cycle around the decisions of two writes
// of one pair, while the old epoch's escape route is held busy. No ordered
// write of the new epoch may be injected before every ordered write of the
// old epoch has arrived.

task automatic test_epoch_offsets();
  int settle = 16;
  for (int t = 0; t < 2; t++) reg_write(t, RegSettle, reg_data_t'(settle));
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;
  net.escape_extra = 100;
  $display("gap  flip  first                         second");
  for (int gap = 0; gap < 2; gap++)
  for (int offset = 0; offset <= 24; offset++) begin
    int     base = 8192 * (32 * gap + offset);
    bit     old_epoch = epoch;
    int     first_packet = net.injected.size();
    ni_txn  first = make_write(axi_id_t'(3), TileB, base, 3, 1'b1);
    ni_txn  second = make_write(axi_id_t'(3), TileB, base, 3, 1'b1);
    ni_txn  other = make_write(axi_id_t'(9), TileB, base + 4096, 0, 1'b1);
    longint flip_cycle;

    // With no gap the second AW comes before the first write's last beat
    net.escape_held[old_epoch] = 1'b1;
    core[0].push(first);
    if (gap == 0) core[0].push(second);
    wait_request(first, 1000);
    fork
      begin
        wait_cycles(offset);
        epoch <= !old_epoch;
        old_bank_released <= 1'b0;
        flip_cycle = cycle + 1;
      end
      if (gap) begin
        wait_cycles(8);
        core[0].push(second);
        core[0].push(other);
      end
    join
    wait_cycles(300);
    net.escape_held[old_epoch] = 1'b0;
    wait_complete(first, 3000, "epoch_offsets: first write");
    wait_complete(second, 3000, "epoch_offsets: second write");
    drain(3000);
    old_bank_released <= 1'b1;
    wait_cycles(settle + 4);
    $display("%3d  %4d  %-28s  %s", gap, int'(flip_cycle - first.request_cycle), sent_as(first),
             sent_as(second));
    for (int i = first_packet; i < net.injected.size(); i++) begin
      ni_packet later = net.injected[i];
      if (!later.head.ordered || later.head.base.epoch == old_epoch) continue;
      for (int j = first_packet; j < net.injected.size(); j++) begin
        ni_packet earlier = net.injected[j];
        if (!earlier.head.ordered || earlier.head.base.epoch != old_epoch) continue;
        check(later.inject_cycle > earlier.tail_cycle,
              $sformatf("epoch_offsets: %s injected in cycle %0d, before %s arrived in cycle %0d",
                        later.describe(), later.inject_cycle, earlier.describe(), earlier.tail_cycle));
      end
    end
    local_failures += model.compare_sram(sram[1], OffsetBits'(base), 4 * StrbBits);
  end
  drain(5000);
endtask

// DR-22: an adaptive write lost in the network, a write of its pair
// behind it, and writes of other pairs after both

task automatic test_lost_adaptive();
  int timeout = 1000;
  int round_trip = 400;
  set_timeout(timeout);
  net.keep_log = 1'b1;
  for (int round = 0; round < 2; round++) begin
    reg_data_t stale_before;
    int       writes_before = sram[1].writes_done;
    int       base = 65536 * (round + 1);
    int       gap = round ? 600 : 10;
    ni_txn    first = make_write(axi_id_t'(1), TileB, base, 3, 1'b1);
    ni_txn    second = make_write(axi_id_t'(1), TileB, base, 3, 1'b1);
    ni_txn    others[$];
    ni_txn    same_id;
    ni_packet lost;
    ni_packet packet;

    first.expect_error(RESP_SLVERR);
    reg_read(1, RegStaleRequests, stale_before);
    net.intercept_requests = 1'b1;
    core[0].push(first);
    wait_intercepted(1, 2000);
    lost = net.intercepted.pop_front();
    net.intercept_requests = 1'b0;
    check(lost != null && !lost.head.ordered,
          "lost_adaptive: a write with nothing of its pair queued or outstanding went ordered");
    begin
      reg_data_t value;
      reg_read(0, RegHold, value);
      check(value[14:8] == 0 && value[22:16] == 0,
            $sformatf("lost_adaptive: HOLD reads %h, an adaptive write counted as ordered", value));
    end

    // A same-pair write that waits, then writes of other pairs
    wait_until(first.request_cycle + gap);
    if (round == 0) second.allow_slverr = 1'b1;
    core[0].push(second);
    others.push_back(make_write(axi_id_t'(7), TileB, base + 4096, 3, 1'b1));
    others.push_back(make_atomic(axi_id_t'(2), TileB, base + 8192, ATOMIC_FETCH_ADD, 64'd5, '0));
    others.push_back(make_write(axi_id_t'(9), TileA, base, 0, 1'b0));
    same_id = make_write(axi_id_t'(1), TileA, base + 4096, 1, 1'b1);
    foreach (others[i]) core[0].push(others[i]);
    core[0].push(same_id);
    wait_cycles(40);
    begin
      reg_data_t value;
      reg_read(0, RegHold, value);
      check(value[6], $sformatf("lost_adaptive: HOLD reads %h while a write waits for its pair", value));
    end
    foreach (others[i]) begin
      wait_complete(others[i], round_trip, "lost_adaptive: write of another pair");
      if (others[i].complete)
        check(others[i].done_cycle - others[i].push_cycle <= round_trip,
              $sformatf("lost_adaptive: %s took %0d cycles", others[i].describe(),
                        others[i].done_cycle - others[i].push_cycle));
    end

    // One AWID to another tile is sent at once, and its B waits in the
    // ID's order
    wait_request(same_id, 100);
    packet = null;
    for (int waited = 0; waited < 100 && packet == null; waited++) begin
      packet = find_request(same_id);
      if (packet == null) @(posedge clk);
    end
    check(packet != null, "lost_adaptive: write of the same AWID to another tile was not sent at once");

    wait_complete(first, timeout + 300, "lost_adaptive: lost write");
    wait_complete(second, timeout + 600, "lost_adaptive: write behind the lost one");
    wait_complete(same_id, timeout + 600, "lost_adaptive: write of the same AWID to another tile");
    wait_cycles(50);
    packet = find_request(second);
    check(packet != null, "lost_adaptive: write behind the lost one was never sent");
    if (packet != null) begin
      check(packet.inject_cycle >= first.request_cycle + timeout,
            $sformatf("lost_adaptive: write behind the lost one injected %0d cycles after the lost one's AW, before its timeout",
                      packet.inject_cycle - first.request_cycle));
      check(packet.head.ordered, "lost_adaptive: write that waited for its pair went adaptive");
    end
    check_stamp(second, packet, "lost_adaptive");
    $display("lost_adaptive: gap %0d, lost write done at %0d, next write %s, done at %0d with %s",
             gap, first.done_cycle - first.request_cycle, sent_as(second),
             second.done_cycle - first.request_cycle, second.got_b_resp.name());
    drain(3000);

    // A write sent after its own deadline is discarded at its destination
    if (packet != null && packet.inject_cycle >= second.request_cycle + timeout) begin
      check(second.got_b_resp == RESP_SLVERR, "lost_adaptive: write sent after its deadline completed OKAY");
      expect_register(1, RegStaleRequests, stale_before + 1, "lost_adaptive");
      check(sram[1].writes_done == writes_before + 2,
            $sformatf("lost_adaptive: %0d writes performed at B, expected the 2 of other pairs",
                      sram[1].writes_done - writes_before));
    end
    local_failures += model.compare_sram(sram[1], OffsetBits'(base), 4 * StrbBits);
  end
endtask

// An atomic followed by a write of its pair over the same word

task automatic test_atomic_pair();
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;
  net.escape_extra = 150;
  for (int offset = 1; offset <= 16; offset++) begin
    int    base = 4096 * offset;
    ni_txn atomic = make_atomic(axi_id_t'(4), TileB, base + 8, ATOMIC_FETCH_ADD, 64'(offset), '0);
    ni_txn write = make_write(axi_id_t'(4), TileB, base, 0, 1'b1);
    hold_escape(1'b1);
    core[0].push(atomic);
    if (offset == 1) core[0].push(write);
    wait_request(atomic, 1000);
    if (offset > 1) begin
      wait_cycles(offset - 2);
      core[0].push(write);
    end
    wait_cycles(300);
    hold_escape(1'b0);
    wait_complete(atomic, 3000, "atomic_pair: atomic");
    wait_complete(write, 3000, "atomic_pair: write");
    check_decisions(atomic, write, "atomic_pair");
    $display("atomic_pair: offset %0d, atomic %s, write %s", int'(write.request_cycle - atomic.request_cycle),
             sent_as(atomic), sent_as(write));
    local_failures += model.compare_sram(sram[1], OffsetBits'(base), StrbBits);
  end
  drain(5000);
endtask

// A timed-out adaptive write, then a write of its pair, and the first
// write's packet arriving after both

task automatic test_timed_out_pred();
  int        timeout = 1000;
  int        writes_before;
  reg_data_t stale_before;
  ni_txn     first = make_write(axi_id_t'(6), TileB, 32768, 3, 1'b1);
  ni_txn     second = make_write(axi_id_t'(6), TileB, 32768, 3, 1'b1);
  ni_packet  held;
  ni_packet  packet;

  set_timeout(timeout);
  net.keep_log = 1'b1;
  first.expect_error(RESP_SLVERR);
  net.intercept_requests = 1'b1;
  core[0].push(first);
  wait_intercepted(1, 2000);
  held = net.intercepted.pop_front();
  net.intercept_requests = 1'b0;
  check(held != null && !held.head.ordered, "timed_out_pred: a lone write went ordered");
  check_stamp(first, held, "timed_out_pred");

  wait_until(first.request_cycle + 700);
  core[0].push(second);
  wait_complete(first, timeout + 300, "timed_out_pred: held write");
  wait_complete(second, timeout + 300, "timed_out_pred: next write");
  packet = find_request(second);
  check(packet != null && packet.inject_cycle >= first.request_cycle + timeout,
        "timed_out_pred: next write injected before the held write's timeout");
  check(packet != null && packet.head.ordered, "timed_out_pred: next write went adaptive");

  // The held write arrives last and is discarded as stale
  reg_read(1, RegStaleRequests, stale_before);
  writes_before = sram[1].writes_done;
  net.deliver(1, held, 0);
  wait_cycles(300);
  check(sram[1].writes_done == writes_before, "timed_out_pred: the timed-out write was performed");
  expect_register(1, RegStaleRequests, stale_before + 1, "timed_out_pred");
  local_failures += model.compare_sram(sram[1], 32768, 4 * StrbBits);
  drain(3000);
endtask

// DR-24: one AWID streaming 16-beat writes to one tile and rotating over
// two and four tiles, at full rate after the first round trip. With
// +eject_credit_wait=2 the network model takes as long as the switch to
// use an ejection credit, so the one-tile stream shows the escape VC's
// credit loop.

task automatic test_stream_rate();
  tile_xy_t patterns[3][$];
  string    names[3] = '{"one tile", "two tiles", "four tiles"};
  real      full_rate = 16.0 / 17.0;
  int       one_way = 100;
  int       window = 4000;
  patterns[0] = '{TileB};
  patterns[1] = '{TileB, TileC};
  patterns[2] = '{TileB, TileC, TileD, TileE};
  void'($value$plusargs("eject_credit_wait=%d", net.eject_credit_wait));
  net.set_delay(one_way);
  net.remote_delay = one_way;
  for (int t = 0; t < 2; t++) begin
    sram[t].write_latency_min = 2;
    sram[t].write_latency_max = 2;
  end
  net.keep_log = 1'b0;
  $display("pattern     writes/cycle  beats/cycle  of 16/17  ordered  adaptive");
  foreach (patterns[p]) begin
    ni_txn  sent[$];
    bit     stop = 1'b0;
    int     done;
    int     ordered_before = net.ordered_writes;
    int     adaptive_before = net.adaptive_writes;
    real    rate;
    longint start_cycle;
    drain(20000);
    fork
      begin
        int issued = 0;
        while (!stop) begin
          if (core[0].aw_queue.size() < 8) begin
            tile_xy_t tile = patterns[p][issued % patterns[p].size()];
            ni_txn    txn = make_write(axi_id_t'(5), tile,
                                       32'h10_0000 * (p + 1) + 512 * (issued % 1024), 15, 1'b1);
            sent.push_back(txn);
            core[0].push(txn);
            issued++;
          end else @(posedge clk);
        end
      end
      begin
        wait_cycles(4 * one_way + 1500);
        start_cycle = cycle;
        wait_cycles(window);
        done = 0;
        foreach (sent[i]) if (sent[i].complete && sent[i].done_cycle >= start_cycle) done++;
        rate = 16.0 * real'(done) / real'(cycle - start_cycle);
        stop = 1'b1;
      end
    join
    drain(20000);
    $display("%-10s  %12.4f  %11.4f  %8.3f  %7d  %8d", names[p], rate / 16.0, rate, rate / full_rate,
             net.ordered_writes - ordered_before, net.adaptive_writes - adaptive_before);
    // With the next AW always queued, only the first write to each tile of
    // a rotation goes adaptive
    check(net.adaptive_writes - adaptive_before == (patterns[p].size() > 1 ? patterns[p].size() : 0),
          $sformatf("stream_rate: %0d writes over %s went adaptive", net.adaptive_writes - adaptive_before,
                    names[p]));
    check(rate >= 0.97 * full_rate,
          $sformatf("stream_rate: one AWID over %s writes %.4f beats per cycle, below 97%% of 16/17",
                    names[p], rate));
  end
  for (int p = 1; p <= 3; p++) begin
    local_failures += model.compare_sram(sram[1], OffsetBits'(32'h10_0000 * p), 65536);
    foreach (net.remote_memory[r])
    local_failures += model.compare_sram(net.remote_memory[r], OffsetBits'(32'h10_0000 * p), 65536);
  end
endtask

// After reset the NI takes no AR or AW until TIMEOUT cycles after its time
// became valid, counted with the TIMEOUT of each cycle

task automatic test_start_wait();
  ni_txn     read;
  ni_txn     write;
  reg_data_t value;
  longint    valid_cycle;
  int        waits[3] = '{700, TimeoutReset, 300};

  net.keep_log = 1'b1;
  for (int round = 0; round < 3; round++) begin
    int first_packet;
    #1 rst_n = 1'b0;
    for (int t = 0; t < 2; t++) core[t].flush();
    net.timeout = TimeoutReset;
    if (round == 0) time_valid[0] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    first_packet = net.injected.size();

    // Round 0 programs TIMEOUT while the time is not valid, round 1 keeps
    // the reset value, round 2 lowers TIMEOUT while the wait runs
    valid_cycle = cycle;
    if (round == 0) begin
      reg_write(0, RegTimeout, reg_data_t'(waits[0]));
      wait_cycles(100);
      time_valid[0] <= 1'b1;
      @(posedge clk);
      valid_cycle = cycle;
    end
    read = make_read(axi_id_t'(1), TileB, 0, 3);
    write = make_write(axi_id_t'(1), TileB, 4096, 1, 1'b1);
    core[0].push(read);
    core[0].push(write);
    if (round == 2) begin
      wait_until(valid_cycle + 200);
      reg_read(0, RegHold, value);
      check(value[5], $sformatf("start_wait: HOLD reads %h during the wait", value));
      reg_write(0, RegTimeout, reg_data_t'(waits[2]));
    end else begin
      wait_cycles(50);
      reg_read(0, RegHold, value);
      check(value[5], $sformatf("start_wait: HOLD reads %h during the wait", value));
    end
    wait_request(write, waits[round] + 200);
    wait_request(read, 100);
    for (int i = first_packet; i < net.injected.size(); i++)
    if (net.injected[i].source == 0 && net.injected[i].message_class() == CLASS_REQ)
      check(net.injected[i].inject_cycle >= valid_cycle + waits[round],
            $sformatf("start_wait: request injected %0d cycles after the time became valid, TIMEOUT %0d",
                      net.injected[i].inject_cycle - valid_cycle, waits[round]));
    check(read.request_cycle >= valid_cycle + waits[round] && write.request_cycle >= valid_cycle + waits[round],
          $sformatf("start_wait: AR taken %0d and AW %0d cycles after the time became valid, TIMEOUT %0d",
                    read.request_cycle - valid_cycle, write.request_cycle - valid_cycle, waits[round]));
    check(read.request_cycle <= valid_cycle + waits[round] + 20,
          $sformatf("start_wait: AR taken %0d cycles after the time became valid, TIMEOUT %0d",
                    read.request_cycle - valid_cycle, waits[round]));
    $display("start_wait: TIMEOUT %0d, AR taken after %0d cycles, AW after %0d", waits[round],
             read.request_cycle - valid_cycle, write.request_cycle - valid_cycle);
    wait_complete(read, 3000, "start_wait: read");
    wait_complete(write, 3000, "start_wait: write");
    drain(3000);
    if (round < 2) set_timeout(TimeoutReset);
  end
endtask

// An atomic parked behind its pair while a later ordered atomic of its
// AWID to another tile, which returns its R beat after it, went out in
// the old epoch. The epoch then changes. The parked atomic keeps the old
// epoch of its handshake when it leaves, and every atomic must complete.

task automatic test_atomic_epoch();
  int       timeout = 3000;
  ni_txn    first;
  ni_txn    parked;
  ni_txn    other_tile;
  ni_txn    behind;
  ni_packet held;
  ni_packet packet;
  bit       old_epoch = epoch;

  set_timeout(timeout);
  net.keep_log = 1'b1;

  // A lone atomic goes adaptive and is held in the network
  first = make_atomic(axi_id_t'(2), TileB, 256, ATOMIC_FETCH_ADD, 64'd1, '0);
  net.intercept_requests = 1'b1;
  core[0].push(first);
  wait_intercepted(1, 2000);
  held = net.intercepted.pop_front();
  net.intercept_requests = 1'b0;
  check(held != null && !held.head.ordered, "atomic_epoch: a lone atomic went ordered");

  // The next atomic of the pair parks behind it
  parked = make_atomic(axi_id_t'(2), TileB, 512, ATOMIC_FETCH_ADD, 64'd2, '0);
  core[0].push(parked);
  wait_request(parked, 200);
  wait_cycles(20);

  // An atomic of the same AWID to another tile, with a write of its pair
  // right behind so that it goes ordered
  other_tile = make_atomic(axi_id_t'(2), TileA, 256, ATOMIC_FETCH_ADD, 64'd3, '0);
  behind = make_write(axi_id_t'(2), TileA, 1024, 0, 1'b1);
  core[0].push(other_tile);
  core[0].push(behind);
  wait_cycles(300);
  packet = find_request(other_tile);
  check(packet != null && packet.head.ordered,
        "atomic_epoch: atomic with a write of its pair right behind was not sent ordered");

  // Epoch change, then the first atomic reaches its tile
  epoch <= !old_epoch;
  old_bank_released <= 1'b0;
  wait_cycles(4);
  net.route(held);
  wait_complete(first, 1000, "atomic_epoch: first atomic");
  wait_cycles(200);
  begin
    reg_data_t value;
    reg_read(0, RegHold, value);
    $display("atomic_epoch: HOLD reads %h 200 cycles after the first atomic completed", value);
  end
  while (net.in_flight_epoch(old_epoch) > 0) @(posedge clk);
  old_bank_released <= 1'b1;
  wait_complete(parked, 1000, "atomic_epoch: atomic that parked behind its pair");
  wait_complete(other_tile, 1000, "atomic_epoch: ordered atomic of the same AWID to another tile");
  packet = find_request(parked);
  check(packet != null && packet.head.ordered && packet.head.base.epoch == old_epoch,
        $sformatf("atomic_epoch: parked atomic %s, expected ordered with epoch %0d", sent_as(parked),
                  old_epoch));
  $display("atomic_epoch: first %s, parked %s, other tile %s, write %s", sent_as(first), sent_as(parked),
           sent_as(other_tile), sent_as(behind));
  drain(timeout + 2000);
endtask

// An ordered atomic whose response arrives while its R beat waits in its
// AWID's read order behind an atomic parked in the other epoch. Round 0
// changes the epoch between the parked atomic's AW and the ordered one's,
// so the parked atomic leaves with epoch 0 while the ordered one is of
// epoch 1. Round 1 changes it after both, as the atomic_epoch test does.
// The ordered atomic completes for ordering when its response arrives, so
// nothing waits for its R beat.

task automatic test_atomic_hold();
  int timeout = 4000;

  set_timeout(timeout);
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;
  for (int round = 0; round < 2; round++) begin
    int        base = 16384 * (round + 1);
    bit        old_epoch = epoch;
    ni_txn     first;
    ni_txn     parked;
    ni_txn     other_tile;
    ni_txn     behind;
    ni_txn     newer[2];
    ni_packet  held;
    ni_packet  packet;
    ni_packet  behind_packet;
    reg_data_t value;
    longint    first_answer;
    int        waited;

    // A lone atomic goes adaptive and is held in the network
    first = make_atomic(axi_id_t'(2), TileB, base + 256, ATOMIC_FETCH_ADD, 64'd1, '0);
    net.intercept_requests = 1'b1;
    core[0].push(first);
    wait_intercepted(1, 2000);
    held = net.intercepted.pop_front();
    net.intercept_requests = 1'b0;
    check(held != null && !held.head.ordered, "atomic_hold: a lone atomic went ordered");

    // The next atomic of the pair parks behind it
    parked = make_atomic(axi_id_t'(2), TileB, base + 512, ATOMIC_FETCH_ADD, 64'd2, '0);
    core[0].push(parked);
    wait_request(parked, 200);
    wait_cycles(20);
    check(find_request(parked) == null, "atomic_hold: atomic sent while its pair's first atomic was held");

    if (round == 0) begin
      epoch <= !old_epoch;
      old_bank_released <= 1'b0;
      wait_cycles(4);
    end

    // An atomic of the same AWID to another tile, with a write of its pair
    // right behind so that it goes ordered
    other_tile = make_atomic(axi_id_t'(2), TileA, base + 256, ATOMIC_FETCH_ADD, 64'd3, '0);
    behind = make_write(axi_id_t'(2), TileA, base + 1024, 0, 1'b1);
    core[0].push(other_tile);
    core[0].push(behind);
    waited = 0;
    packet = null;
    behind_packet = null;
    while (waited < 400 && (packet == null || behind_packet == null || answer_cycle(packet) < 0 ||
                            answer_cycle(behind_packet) < 0)) begin
      @(posedge clk);
      waited++;
      packet = find_request(other_tile);
      behind_packet = find_request(behind);
    end
    check(packet != null && packet.head.ordered,
          "atomic_hold: atomic with a write of its pair right behind was not sent ordered");
    check(packet != null && answer_cycle(packet) >= 0,
          "atomic_hold: response of the ordered atomic did not arrive");
    check(behind_packet != null && answer_cycle(behind_packet) >= 0,
          "atomic_hold: response of the write behind the ordered atomic did not arrive");
    check(other_tile.beats_seen == 0 && !other_tile.b_done,
          "atomic_hold: ordered atomic answered at the core ahead of the atomics before it");

    // Both responses are in, so neither request is counted any longer,
    // although the atomic's R beat and B still wait
    wait_cycles(8);
    reg_read(0, RegHold, value);
    check(value[14:8] == 0 && value[22:16] == 0,
          $sformatf("atomic_hold: HOLD reads %h with the responses of every injected ordered request in",
                    value));

    if (round == 1) begin
      epoch <= !old_epoch;
      old_bank_released <= 1'b0;
      wait_cycles(4);
      // Two writes of a new pair, ordered with the new epoch
      for (int i = 0; i < 2; i++) begin
        newer[i] = make_write(axi_id_t'(7), TileB, base + 4096, 0, 1'b1);
        core[0].push(newer[i]);
      end
    end

    // The first atomic reaches its tile, the parked one leaves after its
    // response, and every request completes long before its timeout
    net.route(held);
    wait_complete(first, 1000, "atomic_hold: first atomic");
    first_answer = answer_cycle(held);
    wait_complete(parked, 1000, "atomic_hold: atomic that parked behind its pair");
    wait_complete(other_tile, 1000, "atomic_hold: ordered atomic of the same AWID to another tile");
    wait_complete(behind, 1000, "atomic_hold: write behind the ordered atomic");
    if (round == 1) foreach (newer[i]) wait_complete(newer[i], 1000, "atomic_hold: write of the new epoch");
    packet = find_request(parked);
    check(packet != null && packet.head.ordered && packet.head.base.epoch == old_epoch,
          $sformatf("atomic_hold: parked atomic %s, expected ordered with epoch %0d", sent_as(parked),
                    old_epoch));
    check(packet == null || first_answer < 0 || packet.inject_cycle > first_answer,
          "atomic_hold: parked atomic injected before its pair's response arrived");
    $display("atomic_hold: round %0d, first %s answered at %0d, parked %s, other tile %s, write %s", round,
             sent_as(first), first_answer, sent_as(parked), sent_as(other_tile), sent_as(behind));
    if (round == 1) $display("atomic_hold: new epoch writes %s, %s", sent_as(newer[0]), sent_as(newer[1]));
    drain(2000);
    while (net.in_flight_epoch(old_epoch) > 0) @(posedge clk);
    old_bank_released <= 1'b1;
    wait_cycles(20);
  end
  drain(timeout + 2000);
endtask

// Requests taken on either side of an epoch change, at every offset
// between the handshakes and the change, with the write data late so that
// writes are decided after it. Each request carries the epoch registered
// at its handshake, which is epoch_i of the cycle before.

task automatic test_epoch_handshake();
  string kinds[3] = '{"read", "write", "atomic"};
  int    taken_before[3];
  int    taken_at[3];
  net.keep_log = 1'b1;
  core[0].w_may_lead = 1'b0;
  core[0].w_rate = 20;
  for (int offset = -4; offset < 4; offset++) begin
    bit     old_epoch = epoch;
    int     base = 8192 * (offset + 4);
    ni_txn  txns[3];
    longint flip_cycle;
    txns[0] = make_read(axi_id_t'(1), TileB, base, 0);
    txns[1] = make_write(axi_id_t'(3), TileB, base + 1024, 15, 1'b1);
    txns[2] = make_atomic(axi_id_t'(5), TileB, base + 2048, ATOMIC_FETCH_ADD, 64'(offset), '0);
    fork
      begin
        if (offset < 0) wait_cycles(-offset);
        foreach (txns[k]) core[0].push(txns[k]);
      end
      begin
        if (offset > 0) wait_cycles(offset);
        epoch <= !old_epoch;
        old_bank_released <= 1'b0;
        flip_cycle = cycle + 1;
      end
    join
    foreach (txns[k]) wait_complete(txns[k], 2000, "epoch_handshake");
    foreach (txns[k]) begin
      ni_packet packet = find_request(txns[k]);
      bit       expected = txns[k].request_cycle >= flip_cycle + 1 ? !old_epoch : old_epoch;
      int       distance = int'(txns[k].request_cycle - flip_cycle - 1);
      check(packet != null && packet.head.base.epoch == expected,
            $sformatf("epoch_handshake: %s taken %0d cycles from the registered change, %s, expected epoch %0d",
                      txns[k].describe(), distance, sent_as(txns[k]), expected));
      if (distance == -1) taken_before[k]++;
      if (distance == 0) taken_at[k]++;
      if (k == 1 && packet != null)
        $display("epoch_handshake: %s taken at %0d, registered change at %0d, last W beat at %0d, %s",
                 kinds[k], txns[k].request_cycle, flip_cycle + 1, txns[k].data_cycle, sent_as(txns[k]));
    end
    drain(2000);
    while (net.in_flight_epoch(old_epoch) > 0) @(posedge clk);
    old_bank_released <= 1'b1;
    wait_cycles(10);
  end
  foreach (kinds[k])
  check(taken_before[k] > 0 && taken_at[k] > 0,
        $sformatf("epoch_handshake: the sweep took %0d %ss one cycle before the registered change and %0d in its cycle",
                  taken_before[k], kinds[k], taken_at[k]));
  core[0].w_rate = 100;
  for (int offset = 0; offset < 8; offset++)
  local_failures += model.compare_sram(sram[1], OffsetBits'(8192 * offset), 4096);
endtask

// A lost adaptive write and three writes of its pair behind it. Two park,
// the third must park as well and stops the decision stage, and a request
// of another AWID to another tile is offered while it is stopped. Round 0
// leaves the pair 400 cycles behind the lost write so that every parked
// write still has time to complete, and round 1 sends it right behind, so
// that parked writes may time out as well.
//
// The stop itself does not show at the ports. We take the decision of the
// third write to come within DecideSlack cycles of its last W beat, and
// the end of the stop, once the lost write's timeout is reported on
// event_o, within RiseSlack cycles.

task automatic test_park_full();
  localparam int DecideSlack = 8;
  localparam int RiseSlack = 8;
  int timeout = 1000;
  int round_trip = 400;
  int remote_d = net.remote_of(TileD);
  int remote_e = net.remote_of(TileE);

  set_timeout(timeout);
  net.keep_log = 1'b1;
  for (int round = 0; round < 2; round++) begin
    int       base = 65536 * (round + 1);
    int       stale_before = net.remote_stale;
    int       discarded = 0;
    ni_txn    lost = make_write(axi_id_t'(4), TileD, base, 3, 1'b1);
    ni_txn    pair[3];
    ni_txn    other;
    ni_packet packet;
    longint   stop_cycle;
    longint   low_cycle = -1;
    longint   rise_cycle = -1;
    longint   timeout_cycle = -1;
    longint   deadline;
    longint   last_inject = -1;

    // The first write goes adaptive and never arrives
    lost.expect_error(RESP_SLVERR);
    net.intercept_requests = 1'b1;
    core[0].push(lost);
    wait_intercepted(1, 2000);
    packet = net.intercepted.pop_front();
    net.intercept_requests = 1'b0;
    check(packet != null && !packet.head.ordered,
          "park_full: a write with nothing of its pair queued or outstanding went ordered");

    // Three more writes of the pair, over overlapping bytes
    if (round == 0) wait_until(lost.request_cycle + 400);
    for (int i = 0; i < 3; i++) begin
      pair[i] = make_write(axi_id_t'(4), TileD, base + 2 * i * StrbBits, 3, 1'b1);
      pair[i].allow_slverr = round == 1;
      core[0].push(pair[i]);
    end
    for (int waited = 0; waited < 200 && pair[2].data_cycle == 0; waited++) @(posedge clk);
    check(pair[2].data_cycle != 0, "park_full: last W beat of the third write of the pair not taken");

    // Another AWID to another tile, offered while the stage is stopped
    if (round == 0) other = make_atomic(axi_id_t'(6), TileB, base + 256, ATOMIC_FETCH_ADD, 64'd9, '0);
    else other = make_write(axi_id_t'(6), TileE, base, 1, 1'b0);
    stop_cycle = pair[2].data_cycle + DecideSlack;
    while (cycle < stop_cycle) begin
      @(posedge clk);
      if (!core_a_if.rsp.aw_ready && low_cycle < 0) low_cycle = cycle;
    end
    core[0].push(other);

    // AW ready must stay low until the lost write has timed out
    for (int waited = 0; waited < timeout + 400 && rise_cycle < 0; waited++) begin
      @(posedge clk);
      if (events[0].valid && events[0].reason == EVENT_TIMEOUT && timeout_cycle < 0)
        timeout_cycle = cycle;
      if (core_a_if.rsp.aw_ready) rise_cycle = cycle;
    end
    check(rise_cycle >= 0, "park_full: AW ready never rose after the stop");
    check(timeout_cycle >= 0, "park_full: no timeout reported before AW ready rose");
    check(rise_cycle < 0 || rise_cycle >= lost.request_cycle + timeout,
          $sformatf("park_full: AW ready high %0d cycles after the third write's last W beat, %0d cycles after the lost write's AW",
                    rise_cycle - pair[2].data_cycle, rise_cycle - lost.request_cycle));
    check(rise_cycle < 0 || timeout_cycle < 0 ||
          (rise_cycle >= timeout_cycle - 2 && rise_cycle <= timeout_cycle + RiseSlack),
          $sformatf("park_full: AW ready rose %0d cycles after the lost write's timeout was reported",
                    rise_cycle - timeout_cycle));
    wait_request(other, 50);
    check(other.request_cycle <= rise_cycle + 2,
          $sformatf("park_full: %s taken %0d cycles after AW ready rose", other.describe(),
                    other.request_cycle - rise_cycle));

    // The other request ends OKAY within its round trip
    wait_complete(other, round_trip, "park_full: request of another AWID");
    check(!other.complete || other.done_cycle - other.request_cycle <= round_trip,
          $sformatf("park_full: %s took %0d cycles from its AW", other.describe(),
                    other.done_cycle - other.request_cycle));

    // Writes of the pair leave ordered, in AW order, after the timeout
    wait_complete(lost, 300, "park_full: lost write");
    foreach (pair[i]) wait_complete(pair[i], timeout + 300, "park_full: parked write");
    wait_cycles(100);
    foreach (pair[i]) begin
      packet = find_request(pair[i]);
      deadline = pair[i].request_cycle + timeout;
      check(packet != null, $sformatf("park_full: %s never sent", pair[i].describe()));
      if (packet == null) continue;
      check(packet.head.ordered, $sformatf("park_full: %s went adaptive", pair[i].describe()));
      check(packet.inject_cycle >= lost.request_cycle + timeout,
            $sformatf("park_full: %s injected %0d cycles after the lost write's AW, before its timeout",
                      pair[i].describe(), packet.inject_cycle - lost.request_cycle));
      check(packet.inject_cycle > last_inject,
            $sformatf("park_full: %s injected ahead of an earlier write of its pair", pair[i].describe()));
      last_inject = packet.inject_cycle;
      if (packet.inject_cycle >= deadline) begin
        discarded++;
        check(pair[i].got_b_resp == RESP_SLVERR,
              $sformatf("park_full: %s sent after its deadline completed OKAY", pair[i].describe()));
      end
      if (pair[i].got_b_resp == RESP_SLVERR)
        check(pair[i].done_cycle <= deadline + 130 + 10,
              $sformatf("park_full: %s answered SLVERR %0d cycles after its AW", pair[i].describe(),
                        pair[i].done_cycle - pair[i].request_cycle));
      $display("park_full: round %0d, %s %s, done %0d cycles after its AW with %s", round,
               pair[i].describe(), sent_as(pair[i]), pair[i].done_cycle - pair[i].request_cycle,
               pair[i].got_b_resp.name());
    end
    $display("park_full: round %0d, lost write AW at %0d, timeout reported at +%0d, third write's last W beat at %0d, AW ready low from %0d to %0d, other request taken at %0d and done at %0d",
             round, lost.request_cycle, timeout_cycle - lost.request_cycle, pair[2].data_cycle, low_cycle,
             rise_cycle, other.request_cycle, other.done_cycle);
    drain(3000);
    check(net.remote_stale - stale_before >= discarded,
          $sformatf("park_full: %0d writes sent after their deadline, %0d discarded at tile D",
                    discarded, net.remote_stale - stale_before));

    // Memory holds the writes of the pair in AW order and the other request
    local_failures += model.compare_sram(net.remote_memory[remote_d], OffsetBits'(base), 8 * StrbBits);
    if (round == 0) local_failures += model.compare_sram(sram[1], OffsetBits'(base + 256), 8);
    else local_failures += model.compare_sram(net.remote_memory[remote_e], OffsetBits'(base), 2 * StrbBits);
  end
endtask
