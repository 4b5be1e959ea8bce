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

// The stamp is the registered time of the AXI handshake
function automatic void check_stamp(ni_txn txn, ni_packet packet, string what);
  int difference;
  if (packet == null) return;
  difference = int'(signed'(txn.request_time - packet.head.stamp));
  check(difference >= 0 && difference <= 2,
        $sformatf("%s: %s stamped %0d, handshake at time %0d", what, txn.describe(),
                  packet.head.stamp, txn.request_time));
endfunction

function automatic string sent_as(ni_txn txn);
  ni_packet packet = find_request(txn);
  if (packet == null) return "not sent";
  return $sformatf("%s epoch %0d at %0d", packet.head.ordered ? "ordered" : "adaptive",
                   packet.head.base.epoch, packet.inject_cycle);
endfunction

// DR-21: two writes of one pair at every AW offset. The escape route is
// slow and held busy, so a second write sent adaptive while the first is
// ordered lands first and leaves the first write's data in memory.

task automatic test_pair_offsets();
  int max_offset = 24;
  net.keep_log = 1'b1;
  net.escape_extra = 150;
  $display("first len  offset  first                         second");
  for (int long_first = 0; long_first < 2; long_first++)
  for (int offset = 1; offset <= max_offset; offset++) begin
    int    base = 8192 * (32 * long_first + offset);
    ni_txn first = make_write(axi_id_t'(3), TileB, base, long_first ? 15 : 0, 1'b1);
    ni_txn second = make_write(axi_id_t'(3), TileB, base, long_first ? 3 : 0, 1'b1);
    hold_escape(1'b1);
    core[0].push(first);
    wait_request(first, 1000);
    wait_cycles(offset - 1);
    core[0].push(second);
    wait_cycles(300);
    hold_escape(1'b0);
    wait_complete(first, 3000, "pair_offsets: first write");
    wait_complete(second, 3000, "pair_offsets: second write");
    $display("%9d  %6d  %-28s  %s", first.len, int'(second.request_cycle - first.request_cycle),
             sent_as(first), sent_as(second));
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
    int       base = 65536 * (round + 1);
    int       gap = round ? 600 : 10;
    ni_txn    first = make_write(axi_id_t'(1), TileB, base, 3, 1'b1);
    ni_txn    second = make_write(axi_id_t'(1), TileB, base, 3, 1'b1);
    ni_txn    others[$];
    ni_txn    same_id;
    ni_packet lost;
    ni_packet packet;

    first.expect_error(RESP_SLVERR);
    net.intercept_requests = 1'b1;
    core[0].push(first);
    wait_intercepted(1, 2000);
    lost = net.intercepted.pop_front();
    net.intercept_requests = 1'b0;
    check(lost != null && !lost.head.ordered,
          "lost_adaptive: a write with nothing of its pair queued or outstanding went ordered");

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
    local_failures += model.compare_sram(sram[1], OffsetBits'(base), 4 * StrbBits);
  end
endtask

// An atomic followed by a write of its pair over the same word

task automatic test_atomic_pair();
  net.keep_log = 1'b1;
  net.escape_extra = 150;
  for (int offset = 1; offset <= 16; offset++) begin
    int    base = 4096 * offset;
    ni_txn atomic = make_atomic(axi_id_t'(4), TileB, base + 8, ATOMIC_FETCH_ADD, 64'(offset), '0);
    ni_txn write = make_write(axi_id_t'(4), TileB, base, 0, 1'b1);
    hold_escape(1'b1);
    core[0].push(atomic);
    wait_request(atomic, 1000);
    wait_cycles(offset - 1);
    core[0].push(write);
    wait_cycles(300);
    hold_escape(1'b0);
    wait_complete(atomic, 3000, "atomic_pair: atomic");
    wait_complete(write, 3000, "atomic_pair: write");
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
// two and four tiles, at full rate after the first round trip

task automatic test_stream_rate();
  tile_xy_t patterns[3][$];
  string    names[3] = '{"one tile", "two tiles", "four tiles"};
  real      full_rate = 16.0 / 17.0;
  int       one_way = 100;
  int       window = 4000;
  patterns[0] = '{TileB};
  patterns[1] = '{TileB, TileC};
  patterns[2] = '{TileB, TileC, TileD, TileE};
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
