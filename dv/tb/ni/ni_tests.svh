// Environment and tests of tb_ni, included in the module

ni_ref_model   model;
ni_scoreboard  score   [2];
ni_axi_manager core    [2];
ni_axi_sram    sram    [2];
ni_net_model   net;
ni_endpoint    endpoint[2];
ni_traffic     traffic [2];
tile_xy_t      tiles   [2];

// Environment

task automatic build_env();
  tiles[0] = TileA;
  tiles[1] = TileB;
  model = new(MeshMax);
  score[0] = new("core A", model);
  score[1] = new("core B", model);
  core[0] = new("core A", 0, core_a_if, score[0], model);
  core[1] = new("core B", 1, core_b_if, score[1], model);
  core[0].time_vif = net_a_if;
  core[1].time_vif = net_b_if;
  sram[0] = new("SRAM A", mem_a_if, TileA);
  sram[1] = new("SRAM B", mem_b_if, TileB);
  net = new();
  endpoint[0] = new("NI A", 0, net_a_if, TileA);
  endpoint[1] = new("NI B", 1, net_b_if, TileB);
  net.add(endpoint[0]);
  net.add(endpoint[1]);
  net.managers.push_back(core[0]);
  net.managers.push_back(core[1]);
  net.add_remote(TileC, "tile C");
  net.add_remote(TileD, "tile D");
  net.add_remote(TileE, "tile E");
  net.set_delay(20);
  net.timeout = TimeoutReset;
  for (int t = 0; t < 2; t++) begin
    traffic[t] = new(core[t], model);
    traffic[t].targets.push_back(TileA);
    traffic[t].targets.push_back(TileB);
    traffic[t].window_base = OffsetBits'(t * 32'h10_0000);
  end
endtask

task automatic start_env();
  for (int t = 0; t < 2; t++) begin
    core[t].run();
    sram[t].run();
  end
  net.run();
endtask

// Asserted between edges, released on an edge
task automatic apply_reset(int hold_cycles);
  #1 rst_n = 1'b0;
  for (int t = 0; t < 2; t++) core[t].flush();
  net.timeout = TimeoutReset;
  repeat (hold_cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

task automatic set_timeout(int cycles);
  for (int t = 0; t < 2; t++) reg_write(t, RegTimeout, reg_data_t'(cycles));
  net.timeout = cycles;
endtask

// After reset the NI takes no AR or AW for one TIMEOUT. Tests other than
// start_wait end that wait at once with TIMEOUT at 0, then restore the
// reset value they were written for.
task automatic skip_start_wait();
  reg_data_t value;
  set_timeout(0);
  for (int t = 0; t < 2; t++) begin
    int polls = 0;
    do begin
      reg_read(t, RegHold, value);
      polls++;
    end while (value[5] && polls < 20);
    check(!value[5], $sformatf("NI %s still in its start wait with TIMEOUT at 0", t ? "B" : "A"));
  end
  set_timeout(TimeoutReset);
  for (int t = 0; t < 2; t++) begin
    reg_read(t, RegHold, value);
    check(!value[5], $sformatf("NI %s started its start wait again when TIMEOUT was raised",
                               t ? "B" : "A"));
  end
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_complete(ni_txn txn, int limit, string what);
  int waited = 0;
  while (!txn.complete && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(txn.complete, $sformatf("%s: %s not complete after %0d cycles", what, txn.describe(), limit));
endtask

task automatic drain(int limit);
  bit drained;
  for (int t = 0; t < 2; t++) begin
    core[t].drain(limit, drained);
    check(drained, $sformatf("%s: %0d transactions never completed (%0d queued AR, %0d queued AW)",
                             core[t].name, core[t].open_count(), core[t].ar_queue.size(),
                             core[t].aw_queue.size()));
    if (!drained) begin
      int shown = 0;
      foreach (core[t].in_flight[i])
      if (!core[t].in_flight[i].complete && shown < 6) begin
        ni_txn txn = core[t].in_flight[i];
        $display("  open: %s, request %0d, R %0d beats, B %0d", txn.describe(), txn.request_done,
                 txn.beats_seen, txn.b_done);
        shown++;
      end
    end
  end
endtask

function automatic ni_txn make_read(axi_id_t id, tile_xy_t tile, int offset, int len);
  ni_txn txn = new();
  txn.kind = TXN_READ;
  txn.id   = id;
  txn.len  = len;
  txn.addr = ni_ref_model::make_address(tile, OffsetBits'(offset));
  return txn;
endfunction

function automatic ni_txn make_write(axi_id_t id, tile_xy_t tile, int offset, int len,
                                     bit all_strobes);
  ni_txn txn = new();
  txn.kind = TXN_WRITE;
  txn.id   = id;
  txn.len  = len;
  txn.addr = ni_ref_model::make_address(tile, OffsetBits'(offset));
  txn.fill_random_data(all_strobes);
  return txn;
endfunction

function automatic ni_txn make_atomic(axi_id_t id, tile_xy_t tile, int offset, atomic_e op,
                                      logic [63:0] first, logic [63:0] swap);
  ni_txn txn = new();
  txn.id   = id;
  txn.addr = ni_ref_model::make_address(tile, OffsetBits'(offset));
  txn.set_atomic(op, first, swap);
  return txn;
endfunction

// Request packet of a transaction, once injected. Of several to one
// address the one stamped nearest the handshake is taken. The stamp is the
// time registered on entry, one cycle behind the time at the handshake.
function automatic ni_packet find_request(ni_txn txn);
  ni_packet found = null;
  int       nearest;
  kind_e    kind = txn.kind == TXN_READ ? KIND_READ_REQ :
                   txn.kind == TXN_WRITE ? KIND_WRITE_REQ : KIND_ATOMIC_REQ;
  foreach (net.injected[i])
  if (net.injected[i].message_class() == CLASS_REQ && net.injected[i].head.addr == OffsetBits'(txn.addr) &&
      net.injected[i].head.id == txn.id && net.injected[i].source == txn.core &&
      net.injected[i].head.base.kind == kind) begin
    int distance = int'(signed'(txn.request_time - 1 - net.injected[i].head.stamp));
    if (distance < 0) distance = -distance;
    if (found == null || distance < nearest) begin
      found   = net.injected[i];
      nearest = distance;
    end
  end
  return found;
endfunction

// Packets a test holds back, found by kind and tag
function automatic ni_packet take_intercepted(kind_e kind, int tag);
  foreach (net.intercepted[i])
  if (net.intercepted[i].head.base.kind == kind && (tag < 0 || net.intercepted[i].head.tag == tag)) begin
    ni_packet packet = net.intercepted[i];
    net.intercepted.delete(i);
    return packet;
  end
  return null;
endfunction

task automatic wait_intercepted(int count, int limit);
  int waited = 0;
  while (net.intercepted.size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(net.intercepted.size() >= count, $sformatf("only %0d of %0d packets reached the network",
                                                   net.intercepted.size(), count));
endtask

task automatic release_intercepted();
  while (net.intercepted.size() > 0) net.route(net.intercepted.pop_front());
endtask

function automatic void compare_windows();
  for (int t = 0; t < 2; t++)
  for (int c = 0; c < 2; c++)
  local_failures += model.compare_sram(sram[t], traffic[c].window_base, traffic[c].window_bytes);
endfunction

task automatic finish_test();
  int failures;

  // With nothing outstanding no ordered request is counted
  for (int t = 0; t < 2; t++)
  if (rst_n && core[t].open_count() == 0) begin
    reg_data_t value;
    reg_read(t, RegHold, value);
    check(value[14:8] == 0 && value[22:16] == 0,
          $sformatf("NI %s idle with HOLD %h, ordered requests still counted", t ? "B" : "A", value));
  end
  for (int t = 0; t < 2; t++) begin
    score[t].report();
    check(score[t].outstanding() == 0, $sformatf("%s: %0d responses never arrived", core[t].name,
                                                 score[t].outstanding()));
    $display("%s: %0d reads, %0d writes done, peak %0d reads and %0d writes in flight", sram[t].name,
             sram[t].reads_done, sram[t].writes_done, sram[t].peak_reads, sram[t].peak_writes);
    $display("NI %s: %0d timeout events, %0d poisoned-request events, %0d other events",
             t ? "B" : "A", timeout_events[t], poisoned_events[t], other_events[t]);
  end
  $display("network: %0d dropped, %0d poisoned, %0d stalled, %0d guarded, %0d late, %0d poisoned at source",
           net.dropped, net.poisoned, net.stalled, net.guarded, net.late, net.source_poisoned);
  $display("network: %0d writes and atomics ordered, %0d adaptive, %0d passed by a later one of their pair, %0d of those arriving afterwards old enough to be discarded",
           net.ordered_writes, net.adaptive_writes, net.overtakes, net.late_predecessors);
  $display("model: %0d byte writes left unchecked because another pair's write was open", model.races);
  failures = local_failures + net.errors + ni_tb_status_pkg::failures;
  for (int t = 0; t < 2; t++) failures += score[t].errors + sram[t].errors;
  $display("test %s seed %0d: %0d failures in %0d cycles", test_name, seed, failures, cycle);
  if (failures == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask

// Random traffic, optionally with backpressure on every channel and faults

task automatic configure_random();
  int rate;
  if ($test$plusargs("backpressure")) begin
    for (int t = 0; t < 2; t++) begin
      core[t].aw_rate = 50;
      core[t].w_rate = 40;
      core[t].ar_rate = 50;
      core[t].r_ready_rate = 30;
      core[t].b_ready_rate = 30;
      sram[t].aw_ready_rate = 30;
      sram[t].w_ready_rate = 30;
      sram[t].ar_ready_rate = 30;
      sram[t].r_rate = 40;
      sram[t].b_rate = 40;
      sram[t].read_latency_max = 40;
      sram[t].write_latency_max = 60;
      sram[t].max_reads = 4;
      sram[t].max_writes = 3;
    end
    net.credit_delay_max = 25;
    net.eject_rate = 40;
  end else begin
    for (int t = 0; t < 2; t++) begin
      core[t].r_ready_rate = $urandom_range(60, 100);
      core[t].b_ready_rate = $urandom_range(60, 100);
      sram[t].read_latency_max = $urandom_range(1, 12);
      sram[t].write_latency_max = $urandom_range(1, 12);
      sram[t].r_rate = $urandom_range(70, 100);
    end
    net.credit_delay_max = $urandom_range(1, 6);
  end
  if (!$value$plusargs("jitter=%d", net.jitter)) net.jitter = 150;
  void'($value$plusargs("escape_extra=%d", net.escape_extra));
  if ($value$plusargs("credit_delay=%d", rate)) begin
    net.credit_delay_min = rate;
    if (net.credit_delay_max < rate) net.credit_delay_max = rate;
  end
  if ($value$plusargs("ids=%d", rate)) foreach (traffic[t]) traffic[t].id_count = rate;
  if ($test$plusargs("faults")) begin
    net.faults.drop_request_rate = 1;
    net.faults.drop_response_rate = 1;
    net.faults.guard_rate = 1;
    net.faults.poison_request_rate = 1;
    net.faults.poison_response_rate = 2;
    net.faults.stall_response_rate = 1;
    net.faults.stall_cycles = 3000;
    net.faults.late_response_rate = 1;
    net.faults.late_cycles = 3000;
    foreach (traffic[t]) traffic[t].allow_slverr = 1'b1;
  end
  if ($value$plusargs("decerr=%d", rate)) foreach (traffic[t]) traffic[t].decerr_rate = rate;
  if ($value$plusargs("bad=%d", rate)) foreach (traffic[t]) traffic[t].bad_request_rate = rate;
endtask

// Epoch changes in mid-traffic. The old bank is released once every
// request taken with the old epoch has been sent and no packet of the old
// epoch is left in the network. That is sooner than DRAIN after the change
// would be, but no request of the old epoch travels after the release.
bit flips_done;
int flips;

task automatic flip_epochs();
  while (!flips_done) begin
    wait_cycles($urandom_range(300, 1500));
    if (flips_done) break;
    epoch <= !epoch;
    old_bank_released <= 1'b0;
    flips++;
    wait_cycles(2);
    // A held old request that waits for the release itself, behind a
    // stale epoch, gives up the wait for unsent requests after a while
    for (int waited = 0; net.in_flight_epoch(!epoch) > 0 ||
         (waited < 4000 && core[0].unsent_of_epoch(!epoch) + core[1].unsent_of_epoch(!epoch) > 0); waited++)
      @(posedge clk);
    wait_cycles($urandom_range(0, 200));
    old_bank_released <= 1'b1;
  end
endtask

task automatic test_random();
  int count;
  if (!$value$plusargs("txns=%d", count)) count = 1500;
  configure_random();
  if ($test$plusargs("faults")) set_timeout(2000);
  if ($test$plusargs("epoch_flips")) fork
    flip_epochs();
  join_none
  fork
    traffic[0].run($test$plusargs("core_b_only") ? 0 : count);
    traffic[1].run(count);
  join
  drain(40000);
  flips_done = 1'b1;
  if ($test$plusargs("epoch_flips")) $display("random: %0d epoch changes", flips);
  compare_windows();
endtask

// Per-ID order with responses reordered by the network

task automatic test_order();
  net.jitter = 400;
  foreach (traffic[t]) begin
    traffic[t].id_count = 2;
    traffic[t].read_weight = 70;
    traffic[t].write_weight = 20;
    traffic[t].atomic_weight = $test$plusargs("no_atomics") ? 0 : 10;
  end
  fork
    traffic[0].run(1200);
    traffic[1].run(600);
  join
  drain(20000);
  compare_windows();
endtask

// Every read and write tag in flight, then the tag count at the limit

task automatic test_tags();
  reg_data_t value;
  int        read_requests;
  int        write_requests;
  net.intercept_responses = 1'b1;
  for (int i = 0; i < ReadTags + 8; i++) core[0].push(make_read(axi_id_t'(i % 5), TileB, i * 64, 0));
  // One AWID per write, so that every write goes at once
  for (int i = 0; i < WriteTags + 8; i++)
  core[0].push(make_write(axi_id_t'(8 + i), TileB, 8192 + i * 64, 0, i % 2));
  wait_cycles(3000);
  check(core[0].ar_count == ReadTags, $sformatf("%0d ARs taken with every read tag busy, expected %0d",
                                                core[0].ar_count, ReadTags));
  check(core[0].aw_count == WriteTags, $sformatf("%0d AWs taken with every write tag busy, expected %0d",
                                                 core[0].aw_count, WriteTags));
  foreach (net.intercepted[i]) begin
    if (net.intercepted[i].head.base.kind == KIND_READ_RSP) read_requests++;
    if (net.intercepted[i].head.base.kind == KIND_WRITE_RSP) write_requests++;
  end
  check(read_requests == ReadTags && write_requests == WriteTags,
        $sformatf("%0d read and %0d write responses pending, expected %0d and %0d", read_requests,
                  write_requests, ReadTags, WriteTags));
  reg_read(0, RegTags, value);
  check(value[6:0] == 7'(ReadTags) && value[22:16] == 7'(WriteTags),
        $sformatf("TAGS reads %h with every tag busy", value));

  // Tags are handed out in FIFO order after reset
  begin
    bit seen_read[int];
    bit seen_write[int];
    foreach (net.intercepted[i]) begin
      if (net.intercepted[i].head.base.kind == KIND_READ_RSP) seen_read[net.intercepted[i].head.tag] = 1'b1;
      else seen_write[net.intercepted[i].head.tag] = 1'b1;
    end
    check(seen_read.num() == ReadTags && seen_write.num() == WriteTags, "tags in flight are not all distinct");
  end

  // Responses in reverse order
  net.intercept_responses = 1'b0;
  for (int i = net.intercepted.size() - 1; i >= 0; i--) net.route(net.intercepted[i]);
  net.intercepted.delete();
  drain(20000);
  reg_read(0, RegTags, value);
  check(value == '0, $sformatf("TAGS reads %h when idle", value));
endtask

// 1,024 ROB beats filled while R is stalled, responses in reverse order

task automatic test_rob_full();
  ni_txn reads[$];
  core[0].r_ready_rate = 0;
  net.intercept_responses = 1'b1;
  for (int i = 0; i < ReadTags + 4; i++) begin
    ni_txn txn = make_read(axi_id_t'(i % 3), (i % 2) ? TileB : TileA, 4096 * (i % 16) + 512 * (i / 16), 15);
    reads.push_back(txn);
    core[0].push(txn);
  end
  wait_intercepted(ReadTags, 5000);
  for (int i = net.intercepted.size() - 1; i >= 0; i--) net.route(net.intercepted[i]);
  net.intercepted.delete();
  wait_cycles(3000);
  check(core[0].r_beats == 0, "R beats left while RREADY was low");
  check(core[0].ar_count == ReadTags, $sformatf("%0d ARs taken with the ROB full", core[0].ar_count));
  net.intercept_responses = 1'b0;
  core[0].r_ready_rate = 100;
  drain(20000);
endtask

// DR-2: a burst and then an atomic on its last word, with slow write responses

task automatic test_dr2();
  for (int round = 0; round < 4; round++) begin
    tile_xy_t tile = (round % 2) ? TileA : TileB;
    int       base = 4096 * round;
    ni_txn    write = make_write(axi_id_t'(5), tile, base, 15, round >= 2);
    ni_txn    atomic;
    ni_txn    check_read;
    for (int t = 0; t < 2; t++) begin
      sram[t].write_latency_min = 300;
      sram[t].write_latency_max = 400;
    end
    core[0].push(write);

    // Rounds 0 to 2 add to a word of the last beat, round 3 swaps the
    // first word of it when it holds what the burst wrote
    if (round < 3)
      atomic = make_atomic(axi_id_t'(5), tile, base + 15 * StrbBits + 8 * (round % (StrbBits / 8)),
                           ATOMIC_FETCH_ADD, 64'h0123_4567_89AB_CDEF + 64'(round), '0);
    else begin
      logic [63:0] written;
      bit          known;
      written = model.read_word(ni_ref_model::make_address(tile, OffsetBits'(base + 15 * StrbBits)), known);
      atomic = make_atomic(axi_id_t'(5), tile, base + 15 * StrbBits, ATOMIC_CAS, written,
                           64'hFEED_FACE_CAFE_BEEF);
    end
    core[0].push(atomic);
    wait_complete(atomic, 20000, "DR-2 atomic");
    wait_complete(write, 20000, "DR-2 write");
    for (int t = 0; t < 2; t++) begin
      sram[t].write_latency_min = 1;
      sram[t].write_latency_max = 1;
    end
    check_read = make_read(axi_id_t'(6), tile, base, 15);
    core[0].push(check_read);
    wait_complete(check_read, 20000, "DR-2 read back");
    local_failures += model.compare_sram(sram[tile == TileA ? 0 : 1], OffsetBits'(base), 16 * StrbBits);
  end
  drain(10000);
endtask

// DR-4: a read to a far tile, then an atomic with the same ID to a near tile

task automatic test_dr4();
  net.delay[0][1] = 600;
  net.delay[1][0] = 600;
  net.delay[0][0] = 4;
  for (int round = 0; round < 6; round++) begin
    ni_txn read = make_read(axi_id_t'(3), TileB, 1024 * round, 7);
    ni_txn atomic = make_atomic(axi_id_t'(3), TileA, 1024 * round + 256, ATOMIC_FETCH_ADD,
                                64'(round + 1), '0);
    ni_txn after = make_read(axi_id_t'(3), TileA, 1024 * round + 512, 0);
    core[0].push(read);
    if (round % 2) wait_cycles(3);
    core[0].push(atomic);
    core[0].push(after);
    wait_complete(after, 5000, "DR-4 read after the atomic");
    wait_complete(atomic, 5000, "DR-4 atomic");
  end
  drain(10000);
endtask

// DR-8: a read times out while its response body is stalled, with every
// other tag busy, and the next read must wait for that packet's tail

task automatic test_dr8();
  ni_txn    first;
  ni_txn    others[$];
  ni_txn    reuse;
  ni_packet stalled;
  ni_packet request;
  int       timeout = 2000;
  reg_data_t value;

  set_timeout(timeout);
  net.intercept_responses = 1'b1;
  net.keep_log = 1'b1;
  first = make_read(axi_id_t'(1), TileB, 0, 15);
  first.expect_error(RESP_SLVERR);
  core[0].push(first);
  wait_intercepted(1, 2000);
  stalled = net.intercepted.pop_front();
  stalled.stall_after = 3;
  stalled.stall_cycles = timeout + 150;
  net.route(stalled);

  // Every other tag busy with a short read, issued late enough not to
  // expire before the reuse
  wait_cycles(500);
  for (int i = 1; i < ReadTags; i++) begin
    ni_txn txn = make_read(axi_id_t'(2), TileB, 512 * i, 0);
    others.push_back(txn);
    core[0].push(txn);
  end
  reuse = make_read(axi_id_t'(3), TileB, 64 * 1024, 15);
  core[0].push(reuse);

  wait_complete(first, timeout + 400, "DR-8 timed-out read");
  check(find_request(reuse) == null, "DR-8 new read sent while every tag was busy");

  // The stalled body drains, its beats are dropped and the tag comes back
  while (find_request(reuse) == null && !others[0].complete) @(posedge clk);
  request = find_request(reuse);
  check(request != null, "DR-8 new read was not sent");
  net.intercept_responses = 1'b0;
  release_intercepted();
  wait_complete(reuse, 3000, "DR-8 read on the reused tag");
  if (request != null) begin
    check(request.inject_cycle > stalled.tail_cycle,
          $sformatf("DR-8 new read injected in cycle %0d, before the stalled tail in cycle %0d",
                    request.inject_cycle, stalled.tail_cycle));
    check(request.head.tag == stalled.head.tag && request.head.gen == stalled.head.gen + 1'b1,
          $sformatf("DR-8 new read has tag %0d gen %0d, expected tag %0d gen %0d",
                    request.head.tag, request.head.gen, stalled.head.tag, stalled.head.gen + 1'b1));
  end

  drain(10000);
  check(timeout_events[0] == 1, $sformatf("%0d timeout events, expected 1", timeout_events[0]));
  reg_read(0, RegTimeouts, value);
  check(value == 1, $sformatf("TIMEOUTS reads %0d, expected 1", value));
endtask

// Late responses to timed-out requests, including one that meets the
// tag's next generation

task automatic test_late();
  ni_txn    first;
  ni_txn    write;
  ni_txn    fillers[$];
  ni_txn    reuse;
  ni_packet late_read;
  ni_packet late_write;
  ni_packet current;
  int       timeout = 1500;

  set_timeout(timeout);
  net.intercept_responses = 1'b1;
  first = make_read(axi_id_t'(1), TileB, 0, 3);
  write = make_write(axi_id_t'(1), TileB, 4096, 3, 1'b0);
  first.expect_error(RESP_SLVERR);
  write.expect_error(RESP_SLVERR);
  core[0].push(first);
  core[0].push(write);
  wait_intercepted(2, 2000);
  late_read = take_intercepted(KIND_READ_RSP, -1);
  late_write = take_intercepted(KIND_WRITE_RSP, -1);
  wait_complete(first, timeout + 400, "late: timed-out read");
  wait_complete(write, timeout + 400, "late: timed-out write");

  // Late responses with nothing waiting are dropped
  net.deliver(0, late_write, 0);
  wait_cycles(200);

  // Walk the read tags until the timed-out one is handed out again
  net.intercept_responses = 1'b0;
  for (int i = 0; i < ReadTags - 1; i++) begin
    ni_txn txn = make_read(axi_id_t'(2), TileA, 512 * i, 0);
    fillers.push_back(txn);
    core[0].push(txn);
  end
  drain(10000);
  net.intercept_responses = 1'b1;
  reuse = make_read(axi_id_t'(1), TileB, 8192, 3);
  core[0].push(reuse);
  wait_intercepted(1, 2000);
  current = net.intercepted.pop_front();
  check(current.head.tag == late_read.head.tag,
        $sformatf("late: expected tag %0d to be reused, got %0d", late_read.head.tag, current.head.tag));

  // The old generation arrives first and must be dropped
  net.deliver(0, late_read, 0);
  wait_cycles(100);
  check(!reuse.complete, "late: read completed by the previous generation's response");
  net.intercept_responses = 1'b0;
  net.route(current);
  drain(5000);
endtask

// A response held back while its tag times out sixteen times in all, so
// that a four-bit generation would have come round to it again

task automatic test_late_wrap();
  ni_txn    txns[$];
  ni_txn    target;
  ni_packet late;
  ni_packet current;
  int       timeout = 300;
  int       timeouts = 16;

  set_timeout(timeout);
  net.intercept_responses = 1'b1;
  net.keep_log = 1'b1;

  // Every round puts all read tags in flight and lets them time out
  for (int round = 0; round < timeouts; round++) begin
    txns.delete();
    for (int i = 0; i < ReadTags; i++) begin
      ni_txn txn = make_read(axi_id_t'(i % 4), TileB, 512 * i, 0);
      txn.expect_error(RESP_SLVERR);
      txns.push_back(txn);
      core[0].push(txn);
    end
    foreach (txns[i]) wait_complete(txns[i], 64 + timeout + 400, "late_wrap: timed-out read");
    if (round == 0) begin
      late = take_intercepted(KIND_READ_RSP, -1);
      check(late != null, "late_wrap: no response to hold back");
    end
    net.intercepted.delete();
  end

  // The tags are in flight once more, and the held response arrives
  // while its tag waits for the new request's answer
  set_timeout(20000);
  txns.delete();
  for (int i = 0; i < ReadTags; i++) begin
    ni_txn txn = make_read(axi_id_t'(i % 4), TileB, 256 * 1024 + 512 * i, 0);
    txns.push_back(txn);
    core[0].push(txn);
  end
  wait_intercepted(ReadTags, 2000);
  if (late == null) return;
  current = take_intercepted(KIND_READ_RSP, late.head.tag);
  check(current != null, $sformatf("late_wrap: no new response on tag %0d", late.head.tag));
  if (current == null) return;
  check(current.head.gen != late.head.gen,
        $sformatf("late_wrap: tag %0d has generation %0d again after %0d timeouts",
                  late.head.tag, late.head.gen, timeouts));
  target = null;
  foreach (txns[i]) if (find_request(txns[i]) != null &&
                        find_request(txns[i]).head.tag == late.head.tag) target = txns[i];
  release_intercepted();
  net.deliver(0, late, 0);
  wait_cycles(200);
  check(target != null && !target.complete,
        "late_wrap: the held response completed the tag's new read");
  net.intercept_responses = 1'b0;
  net.route(current);
  drain(10000);
endtask

// Manager-side throughput with one request in five an atomic, against the
// same stream with each atomic sent as a one-beat write instead

task automatic test_mixed();
  real    rate[2];
  real    sram_rate[2];
  int     window = 8000;
  for (int t = 0; t < 2; t++) begin
    sram[t].read_latency_min  = 2;
    sram[t].read_latency_max  = 2;
    sram[t].write_latency_min = 2;
    sram[t].write_latency_max = 2;
  end
  net.keep_log = 1'b0;
  $display("stream            requests/cycle  SRAM accesses/cycle");
  for (int phase = 0; phase < 2; phase++) begin
    ni_txn  sent[$];
    bit     stop = 1'b0;
    int     done;
    int     sram_before;
    longint start_cycle;
    fork
      begin
        int issued = 0;
        while (!stop) begin
          if (core[0].ar_queue.size() < 8 && core[0].aw_queue.size() < 8) begin
            ni_txn txn;
            int    word = $urandom_range(0, 15);
            case (issued % 5)
              0, 2: txn = make_read(axi_id_t'($urandom_range(0, 3)), TileB,
                                    32'h2_0000 + 128 * $urandom_range(0, 255), 3);
              1, 3: txn = make_write(axi_id_t'(5), TileB, 32'h4_0000 + 128 * $urandom_range(0, 255),
                                     3, $urandom_range(0, 1));
              default:
              if (phase == 1)
                txn = make_atomic(axi_id_t'(5), TileB, 32'h6_0000 + 8 * word, ATOMIC_FETCH_ADD,
                                  64'(issued), '0);
              else txn = make_write(axi_id_t'(5), TileB, 32'h6_0000 + 32 * (word / 4), 0, 1'b1);
            endcase
            sent.push_back(txn);
            core[0].push(txn);
            issued++;
          end else @(posedge clk);
        end
      end
      begin
        wait_cycles(1500);
        start_cycle = cycle;
        sram_before = sram[1].reads_done + sram[1].writes_done;
        wait_cycles(window);
        done = 0;
        foreach (sent[i])
        if (sent[i].complete && sent[i].done_cycle >= start_cycle) done++;
        rate[phase] = real'(done) / real'(cycle - start_cycle);
        sram_rate[phase] = real'(sram[1].reads_done + sram[1].writes_done - sram_before) /
            real'(cycle - start_cycle);
        stop = 1'b1;
      end
    join
    $display("%-16s  %14.4f  %19.4f", phase ? "1 in 5 atomic" : "no atomics", rate[phase],
             sram_rate[phase]);
    drain(20000);
  end
  $display("manager side with one request in five an atomic: %.4f requests per cycle, %.1f%% of %.4f without atomics",
           rate[1], 100.0 * rate[1] / rate[0], rate[0]);
  check(rate[1] >= 0.9 * rate[0],
        $sformatf("atomics cut the manager side to %.1f%% of its rate without them (at least 90%% required)",
                  100.0 * rate[1] / rate[0]));
endtask

// Requests the NI answers itself

task automatic test_local_errors();
  ni_txn txns[$];
  int    injected_before;
  net.keep_log = 1'b1;
  injected_before = net.injected.size();
  for (int i = 0; i < 3; i++) begin
    ni_txn read = make_read(axi_id_t'(i), TileB, 0, i * 5);
    ni_txn write = make_write(axi_id_t'(i), TileB, 0, i * 5, i % 2);
    ni_txn atomic = make_atomic(axi_id_t'(i), TileB, 0, ATOMIC_FETCH_ADD, 64'd1, '0);
    case (i)
      0: begin
        read.addr[OffsetBits+:CoordBits] = MeshMax.x + 1'b1;
        write.addr[OffsetBits+CoordBits+:CoordBits] = MeshMax.y + 1'b1;
        atomic.addr[AddrBits-2] = 1'b1;
      end
      1: begin
        read.addr[AddrBits-1] = 1'b1;
        write.addr[OffsetBits+:CoordBits] = '1;
        atomic.addr[OffsetBits+CoordBits+:CoordBits] = '1;
      end
      default: begin
        read.addr[OffsetBits+CoordBits+:CoordBits] = MeshMax.y + 1'b1;
        read.len = 40;
        write.addr[AddrBits-1] = 1'b1;
        write.size = 3'd0;
        atomic.addr[OffsetBits+:CoordBits] = MeshMax.x + 1'b1;
        atomic.user = 2'd3;
      end
    endcase
    if (write.data.size() != write.beats()) write.fill_random_data(1'b1);
    txns.push_back(read);
    txns.push_back(write);
    txns.push_back(atomic);
  end

  // SLVERR cases inside the mesh
  for (int i = 0; i < 6; i++) begin
    ni_txn read = make_read(axi_id_t'(8 + i), TileB, 0, 3);
    ni_txn write = make_write(axi_id_t'(8 + i), TileA, 0, 3, 1'b1);
    case (i)
      0: begin
        read.len = 16;
        write.len = 255;
      end
      1: begin
        read.size = SizeFull - 3'd1;
        write.size = 3'd0;
      end
      2: begin
        read.burst = 2'b00;
        write.burst = 2'b10;
      end
      3: begin
        read.burst = 2'b11;
        write.len = 31;
      end
      4: begin
        read.len = 200;
        write.burst = 2'b00;
      end
      default: begin
        read.size = 3'd7;
        write.size = 3'd1;
      end
    endcase
    write.fill_random_data(1'b1);
    txns.push_back(read);
    txns.push_back(write);
  end
  begin
    ni_txn atomic = make_atomic(axi_id_t'(20), TileB, 64, ATOMIC_FETCH_ADD, 64'd1, '0);
    ni_txn cas = make_atomic(axi_id_t'(21), TileA, 64, ATOMIC_CAS, 64'd1, 64'd2);
    ni_txn bad_user = make_atomic(axi_id_t'(22), TileB, 128, ATOMIC_FETCH_ADD, 64'd1, '0);
    atomic.len = 3;
    atomic.fill_random_data(1'b1);
    cas.len = 1;
    cas.fill_random_data(1'b1);
    bad_user.user = 2'd3;
    txns.push_back(atomic);
    txns.push_back(cas);
    txns.push_back(bad_user);
  end
  foreach (txns[i]) core[0].push(txns[i]);
  drain(5000);
  check(net.injected.size() == injected_before,
        $sformatf("%0d packets injected for requests the NI must answer itself", net.injected.size() - injected_before));

  // Normal traffic still works afterwards
  traffic[0].run(100);
  drain(10000);
  compare_windows();
endtask

// Errors from the network: poisoned responses, SLVERR from SRAM, dropped
// requests, error responses

task automatic test_net_errors();
  ni_txn     txns[$];
  reg_data_t value;
  int        timeout = 1500;
  set_timeout(timeout);

  // Poisoned read responses, cut at every position of a 4-beat burst
  net.intercept_responses = 1'b1;
  for (int cut = 1; cut <= 4; cut++) begin
    ni_txn read = make_read(axi_id_t'(cut), TileB, 64 * cut, 3);
    ni_packet packet;
    read.expect_error(RESP_SLVERR);
    core[0].push(read);
    txns.push_back(read);
    wait_intercepted(1, 2000);
    packet = net.intercepted.pop_front();
    packet.cut_after = cut;
    net.route(packet);
  end
  net.intercept_responses = 1'b0;
  drain(5000);

  // SLVERR from the remote SRAM on a B and on a read beat
  sram[1].error_next_b = 1;
  begin
    ni_txn write = make_write(axi_id_t'(9), TileB, 2048, 1, 1'b1);
    write.expect_error(RESP_SLVERR);
    core[0].push(write);
    wait_complete(write, 3000, "write with an SRAM error");
  end
  sram[1].error_next_r = 1;
  begin
    ni_txn read = make_read(axi_id_t'(9), TileB, 2048, 5);
    read.expect_error(RESP_SLVERR);
    core[0].push(read);
    wait_complete(read, 3000, "read with an SRAM error");
  end
  check(net.source_poisoned == 1, $sformatf("%0d responses closed by a poisoned tail at B, expected 1",
                                            net.source_poisoned));

  // Dropped requests time out: read, write and atomic
  net.faults.drop_request_rate = 100;
  begin
    ni_txn read = make_read(axi_id_t'(10), TileB, 0, 0);
    ni_txn write = make_write(axi_id_t'(10), TileB, 4096, 2, 1'b1);
    ni_txn atomic = make_atomic(axi_id_t'(11), TileA, 8, ATOMIC_FETCH_ADD, 64'd7, '0);
    read.expect_error(RESP_SLVERR);
    write.expect_error(RESP_SLVERR);
    atomic.expect_error(RESP_SLVERR);
    core[0].push(read);
    core[0].push(write);
    core[0].push(atomic);
    wait_complete(atomic, timeout + 500, "timed-out atomic");
    drain(timeout + 500);
  end
  net.faults.drop_request_rate = 0;
  check(timeout_events[0] == 3, $sformatf("%0d timeout events, expected 3", timeout_events[0]));
  reg_read(0, RegTimeouts, value);
  check(value == 3, $sformatf("TIMEOUTS reads %0d, expected 3", value));
  reg_read(0, RegErrorsIn, value);
  check(value == 6, $sformatf("ERRORS_IN reads %0d, expected 6 (4 poisoned, 2 SLVERR)", value));

  traffic[0].run(100);
  drain(10000);
  compare_windows();
endtask

// Guard drops answered with error responses

task automatic test_guard();
  reg_data_t value;
  int        answered;
  net.faults.guard_rate = 100;
  for (int i = 0; i < 12; i++) begin
    ni_txn txn;
    tile_xy_t tile = (i % 2) ? TileA : TileB;
    case (i % 3)
      0: txn = make_read(axi_id_t'(i % 4), tile, 256 * i, i % 16);
      1: txn = make_write(axi_id_t'(i % 4), tile, 256 * i, 3, i % 2);
      default: txn = make_atomic(axi_id_t'(i % 4), tile, 256 * i, ATOMIC_CAS, 64'd0, 64'd1);
    endcase
    txn.expect_error(RESP_SLVERR);
    core[0].push(txn);
  end
  drain(5000);
  net.faults.guard_rate = 0;
  for (int t = 0; t < 2; t++) begin
    reg_read(t, RegErrorsOut, value);
    answered += value;
  end
  check(answered == 12, $sformatf("ERRORS_OUT adds up to %0d, expected 12", answered));

  // A guard head of a response kind is taken and not answered
  begin
    head_t head = '0;
    int    injected_before = endpoint[1].flits_in;
    head.base.kind = KIND_READ_RSP;
    head.base.src = TileA;
    head.base.dst = TileB;
    endpoint[1].guard_queue.push_back(head);
    wait_cycles(200);
    check(endpoint[1].guard_queue.size() == 0, "guard head of a response kind was not taken");
    check(endpoint[1].flits_in == injected_before, "guard head of a response kind was answered");
  end
  traffic[0].run(100);
  drain(10000);
  compare_windows();
endtask

// Poisoned requests at the destination: dropped, answered, logged

task automatic test_poison_request();
  int writes_before;
  net.intercept_requests = 1'b1;
  writes_before = sram[1].writes_done;
  for (int i = 0; i < 6; i++) begin
    ni_txn    txn;
    ni_packet packet;
    case (i % 3)
      0: txn = make_write(axi_id_t'(4), TileB, 512 * i, 7, i % 2);
      1: txn = make_atomic(axi_id_t'(4), TileB, 512 * i, ATOMIC_FETCH_ADD, 64'd3, '0);
      default: txn = make_read(axi_id_t'(4), TileB, 512 * i, 1);
    endcase
    txn.expect_error(RESP_SLVERR);
    core[0].push(txn);
    wait_intercepted(1, 2000);
    packet = net.intercepted.pop_front();
    if (i < 3 && packet.flits.size() > 1) packet.cut_after = $urandom_range(1, packet.flits.size() - 1);
    else begin
      packet.head.poison = 1'b1;
      packet.flits[0].data = pack_head(packet.head);
    end
    net.route(packet);
    wait_complete(txn, 3000, "poisoned request");
  end
  net.intercept_requests = 1'b0;
  drain(3000);
  check(sram[1].writes_done == writes_before,
        $sformatf("%0d SRAM writes performed for poisoned requests", sram[1].writes_done - writes_before));
  check(poisoned_events[1] == 6, $sformatf("%0d poisoned-request events at B, expected 6", poisoned_events[1]));
endtask

// Packets of the wrong class and stale duplicates are dropped

function automatic ni_packet corrupted_copy(ni_packet packet, kind_e kind);
  ni_packet copy = new();
  head_t    head = packet.head;
  head.base.kind = kind;
  copy.head = head;
  foreach (packet.flits[i]) begin
    flit_t flit = packet.flits[i];
    if (i == 0) flit.data = pack_head(head);
    else flit.data = ~flit.data;
    copy.flits.push_back(flit);
  end
  return copy;
endfunction

task automatic test_bad_packets();
  ni_txn    read;
  ni_packet packet;
  int       sram_reads;
  net.intercept_responses = 1'b1;
  read = make_read(axi_id_t'(2), TileB, 0, 3);
  core[0].push(read);
  wait_intercepted(1, 2000);
  packet = net.intercepted.pop_front();

  // Ahead of the real response: a corrupted copy on a request VC, a
  // schedule-kind packet on a response VC, a copy on the scheduled VC and
  // a read request on a response VC
  sram_reads = sram[0].reads_done;
  net.deliver_on(0, corrupted_copy(packet, KIND_READ_RSP), VcReqEscape);
  net.deliver_on(0, corrupted_copy(packet, KIND_READ_RSP), vc_t'(0));
  begin
    ni_packet sched = new();
    flit_t    flit = '0;
    sched.head = packet.head;
    sched.head.base.kind = KIND_SCHED;
    flit.head = 1'b1;
    flit.tail = 1'b1;
    flit.data = pack_head(sched.head);
    sched.flits.push_back(flit);
    net.deliver_on(0, sched, VcRspBase);
  end
  net.deliver_on(0, corrupted_copy(packet, KIND_READ_RSP), VcSched);
  begin
    ni_packet request = new();
    flit_t    flit = '0;
    request.head = '0;
    request.head.base.kind = KIND_READ_REQ;
    request.head.base.src = TileB;
    request.head.base.dst = TileA;
    request.head.addr = OffsetBits'(ni_ref_model::make_address(TileA, 0));
    flit.head = 1'b1;
    flit.tail = 1'b1;
    flit.data = pack_head(request.head);
    request.flits.push_back(flit);
    net.deliver_on(0, request, VcRspBase);
  end
  wait_cycles(300);
  check(!read.complete, "read completed by a packet that should have been dropped");
  check(sram[0].reads_done == sram_reads, "read request on a response VC was performed");
  net.route(packet);
  wait_complete(read, 2000, "read after dropped packets");

  // A copy of the response after completion finds no tag waiting
  net.intercept_responses = 1'b0;
  net.deliver(0, corrupted_copy(packet, KIND_READ_RSP), 0);
  wait_cycles(300);
  traffic[0].run(100);
  drain(10000);
  compare_windows();
endtask

// Reset in mid-traffic, with requests presented in the first cycle after release

task automatic test_reset();
  for (int round = 0; round < 3; round++) begin
    ni_txn read;
    ni_txn write;
    fork
      traffic[0].run(400);
      traffic[1].run(400);
    join_none
    wait_cycles($urandom_range(300, 1500));
    traffic[0].stop = 1'b1;
    traffic[1].stop = 1'b1;
    wait_cycles(1);
    apply_reset_with_access(read, write, round);
    skip_start_wait();
    wait_complete(write, 5000, "write presented in the first cycle after reset");
    wait_complete(read, 5000, "read presented in the first cycle after reset");
    drain(20000);
  end
  traffic[0].run(200);
  drain(20000);
  compare_windows();
endtask

task automatic apply_reset_with_access(output ni_txn read, output ni_txn write, input int round);
  #1 rst_n = 1'b0;
  for (int t = 0; t < 2; t++) core[t].flush();
  net.timeout = TimeoutReset;
  repeat (3 + round) @(posedge clk);
  write = make_write(axi_id_t'(7), (round % 2) ? TileA : TileB, 8 * 4096 + round * 512, 3, 1'b1);
  read = make_read(axi_id_t'(7), (round % 2) ? TileB : TileA, 6 * 4096, 3);
  core[0].push(write);
  core[0].push(read);
  core[0].present_at = ni_tb_status_pkg::now + 1;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  check(core_a_if.req.aw_valid && core_a_if.req.w_valid && core_a_if.req.ar_valid,
        "requests not presented in the first cycle after reset");
endtask

// Epoch hold of ordered requests, with and without a timed-out one

task automatic test_epoch();
  ni_txn     writes[$];
  ni_txn     newer;
  ni_txn     read;
  ni_packet  held[$];
  ni_packet  packet;
  reg_data_t value;
  longint    last_response;
  longint    release_cycle;
  int        settle = 64;
  int        timeout = 1500;

  set_timeout(timeout);
  for (int t = 0; t < 2; t++) reg_write(t, RegSettle, reg_data_t'(settle));
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;

  // Old-epoch writes held in the network across the epoch change
  net.intercept_requests = 1'b1;
  for (int i = 0; i < 3; i++) begin
    ni_txn txn = make_write(axi_id_t'(3), TileB, 0, 3, 1'b1);
    writes.push_back(txn);
    core[0].push(txn);
  end
  wait_intercepted(3, 2000);
  while (net.intercepted.size() > 0) held.push_back(net.intercepted.pop_front());
  epoch <= 1'b1;
  old_bank_released <= 1'b0;
  wait_cycles(2);
  newer = make_write(axi_id_t'(3), TileB, 0, 3, 1'b1);
  read = make_read(axi_id_t'(4), TileB, 8192, 0);
  core[0].push(newer);
  core[0].push(read);
  wait_cycles(300);
  foreach (net.intercepted[i])
  check(net.intercepted[i].head.base.kind == KIND_READ_REQ,
        "new-epoch ordered request injected while old-epoch ones were outstanding");
  check(net.intercepted.size() == 1, "read held by the epoch hold");
  // The new write belongs to the pair of the old ones, so it parks
  reg_read(0, RegHold, value);
  check(value[0] && value[6] && value[14:8] == 3 && value[22:16] == 0,
        $sformatf("HOLD reads %h while a new write waits behind three ordered ones", value));
  foreach (held[i]) net.route(held[i]);
  held.delete();
  while (!writes[2].complete) @(posedge clk);
  foreach (net.delivered[i])
  if (net.delivered[i].head.base.kind == KIND_WRITE_RSP && net.delivered[i].target == 0)
    last_response = net.delivered[i].tail_cycle;
  wait_intercepted(2, 1000);
  packet = take_intercepted(KIND_WRITE_REQ, -1);
  check(packet != null && packet.head.base.epoch == 1'b1, "new-epoch write not injected after the old ones completed");
  if (packet != null) begin
    check(packet.inject_cycle > last_response,
          $sformatf("new-epoch write injected in cycle %0d before the last old response in cycle %0d",
                    packet.inject_cycle, last_response));
    net.route(packet);
  end
  net.intercept_requests = 1'b0;
  release_intercepted();
  drain(3000);
  old_bank_released <= 1'b1;
  local_failures += model.compare_sram(sram[1], 0, 4 * StrbBits);

  // Timed-out old-epoch writes must land before newer ones. Two writes of
  // one pair go ordered, and so do the two newer ones.
  net.intercept_requests = 1'b1;
  writes.delete();
  begin
    ni_txn    stale[2];
    ni_txn    newer_pair[2];
    ni_packet lost[2];
    longint   first_inject;
    for (int i = 0; i < 2; i++) begin
      stale[i] = make_write(axi_id_t'(3), TileB, 4096, 3, 1'b1);
      stale[i].expect_error(RESP_SLVERR);
      core[0].push(stale[i]);
    end
    wait_intercepted(2, 2000);
    for (int i = 0; i < 2; i++) begin
      lost[i] = net.intercepted.pop_front();
      check(lost[i].head.ordered, $sformatf("epoch: %s of a back-to-back pair went adaptive",
                                            lost[i].describe()));
    end
    wait_complete(stale[1], timeout + 400, "epoch: timed-out write");
    epoch <= 1'b0;
    old_bank_released <= 1'b0;
    wait_cycles(2);
    for (int i = 0; i < 2; i++) begin
      newer_pair[i] = make_write(axi_id_t'(3), TileB, 4096, 3, 1'b1);
      core[0].push(newer_pair[i]);
    end
    wait_cycles(400);
    check(net.intercepted.size() == 0, "write injected while the old epoch is stale and not released");
    reg_read(0, RegHold, value);
    check(value[1] && value[3], $sformatf("HOLD reads %h with a stale old epoch", value));

    // The stale writes reach their destination late, then the old bank is released
    net.intercept_requests = 1'b0;
    for (int i = 0; i < 2; i++) net.deliver(1, lost[i], 0);
    wait_cycles(20);
    old_bank_released <= 1'b1;
    release_cycle = ni_tb_status_pkg::now + 1;
    wait_complete(newer_pair[1], 3000, "epoch: newer write");
    first_inject = -1;
    foreach (net.injected[i])
    if (net.injected[i].head.base.kind == KIND_WRITE_REQ && net.injected[i].inject_cycle > release_cycle - 500 &&
        net.injected[i].head.addr == OffsetBits'(newer_pair[0].addr) && first_inject < 0)
      first_inject = net.injected[i].inject_cycle;
    check(first_inject >= release_cycle + settle,
          $sformatf("newer write injected in cycle %0d, before release in cycle %0d plus SETTLE %0d",
                    first_inject, release_cycle, settle));
  end
  drain(3000);
  local_failures += model.compare_sram(sram[1], 4096, 4 * StrbBits);
endtask

// Read throughput against the network round trip

task automatic test_throughput();
  int    delays[$] = '{100, 300, 440, 480, 500, 505, 510, 515, 520, 540, 580};
  int    covered = 0;
  real   full_rate = 16.0 / 17.0;
  for (int t = 0; t < 2; t++) begin
    sram[t].read_latency_min = 2;
    sram[t].read_latency_max = 2;
  end
  net.keep_log = 1'b1;
  $display("round trip  one-way  beats/cycle  of 16/17");
  foreach (delays[d]) begin
    int     round_trip;
    longint start_beats;
    longint start_cycle;
    real    rate;
    ni_txn  probe;
    net.set_delay(delays[d]);

    // Unloaded round trip, from the request head leaving the NI to the last R beat
    drain(20000);
    probe = make_read(axi_id_t'(0), TileB, 0, 15);
    core[0].push(probe);
    wait_complete(probe, 20000, "throughput probe");
    round_trip = 0;
    foreach (net.injected[i])
    if (net.injected[i].head.base.kind == KIND_READ_REQ && net.injected[i].head.addr == OffsetBits'(probe.addr))
      round_trip = int'(probe.done_cycle - net.injected[i].inject_cycle);

    // Saturated reads
    fork
      begin
        int issued = 0;
        while (issued < 64 * 3 + (2 * delays[d] + 6000) / 16) begin
          if (core[0].ar_queue.size() < 8) begin
            core[0].push(make_read(axi_id_t'(issued % 4), TileB, (issued % 64) * 512, 15));
            issued++;
          end else @(posedge clk);
        end
      end
      begin
        wait_cycles(2 * delays[d] + 1500);
        start_beats = core[0].r_beats;
        start_cycle = cycle;
        wait_cycles(4000);
        rate = real'(core[0].r_beats - start_beats) / real'(cycle - start_cycle);
      end
    join
    $display("%10d  %7d  %11.4f  %8.3f", round_trip, delays[d], rate, rate / full_rate);
    if (rate >= 0.99 * full_rate && round_trip > covered) covered = round_trip;
    if (round_trip <= 1088 - 40)
      check(rate >= 0.97 * full_rate, $sformatf("round trip %0d: %.4f beats per cycle, below 97%% of 16/17",
                                                round_trip, rate));
    drain(20000);
    net.injected.delete();
  end
  $display("DR-12: 1,024 beats in flight hold 99%% of 16/17 beats per cycle up to a round trip of %0d cycles (specified 1,088, required about 1,080)",
           covered);
endtask

// Reservations of the local input, written to the model as the router's
// RESERVE and to INJECT_SHARED as doc/regs_ni.rst asks
task automatic program_reservations(int tile, int values[VcCount]);
  int total = 0;
  foreach (values[vc]) total += values[vc];
  endpoint[tile].reserve = values;
  reg_write(tile, RegInjectShared, reg_data_t'(BufferFlits - total));
endtask

// The router's local input keeps every request flit of NI A, as when the
// target's SRAM stalls the network, while core A writes 16-beat bursts to
// tile B. The network model checks each injected flit against the
// reservations and the shared pool. In the first round the request VCs
// reserve nothing and the others one flit, and every other write is of one
// AWID (ordered) and the rest of fresh AWIDs. In the second the request
// escape VC reserves ten flits and one AWID writes. Either way the NI must
// fill the request VCs' reservations and the whole shared pool, and stop
// there.
task automatic test_inject_share();
  localparam int Writes = 40;
  localparam int Beats = 16;
  localparam int QuietCycles = 300;
  int reset_values[VcCount];

  foreach (reset_values[vc]) reset_values[vc] = CFG.reserved_flits;
  net.keep_log = 1'b0;
  for (int round = 0; round < 2; round++) begin
    int     values[VcCount];
    int     total = 0;
    int     limit;
    int     base = 65536 * (round + 1);
    ni_txn  sent[$];
    longint start;

    foreach (values[vc]) begin
      if (round == 0) values[vc] = (vc < int'(VcRspBase)) ? 0 : 1;
      else if (vc == int'(VcReqEscape)) values[vc] = 10;
      else values[vc] = (vc < int'(VcRspBase)) ? 0 : 2;
      total += values[vc];
    end
    limit = BufferFlits - total;
    for (int vc = 0; vc < int'(VcRspBase); vc++) limit += values[vc];
    program_reservations(0, values);
    endpoint[0].request_peak = 0;
    for (int vc = 0; vc < int'(VcRspBase); vc++) endpoint[0].credit_hold[vc] = 1'b1;

    for (int i = 0; i < Writes; i++) begin
      axi_id_t id = (round == 1 || i % 2 == 0) ? axi_id_t'(1) : axi_id_t'(2 + i / 2);
      ni_txn   txn = make_write(id, TileB, base + i * Beats * StrbBits, Beats - 1, 1'b1);
      sent.push_back(txn);
      core[0].push(txn);
    end

    // Until NI A has sent nothing for a while
    start = cycle;
    do wait_cycles(10);
    while ((endpoint[0].request_peak == 0 || cycle - endpoint[0].last_inject_cycle < QuietCycles) &&
           cycle - start < 20000);
    $display("inject_share round %0d: reservations %p, INJECT_SHARED %0d, %0d request flits held at most, %0d allowed",
             round, values, BufferFlits - total, endpoint[0].request_peak, limit);
    check(endpoint[0].request_peak == limit,
          $sformatf("inject_share round %0d: NI A held %0d request flits in the local input, the reservations and the shared pool allow %0d",
                    round, endpoint[0].request_peak, limit));

    foreach (endpoint[0].credit_hold[vc]) endpoint[0].credit_hold[vc] = 1'b0;
    drain(20000);
    foreach (sent[i])
      check(sent[i].complete, $sformatf("inject_share round %0d: %s not complete", round,
                                        sent[i].describe()));
    local_failures += model.compare_sram(sram[1], OffsetBits'(base), Writes * Beats * StrbBits);
  end
  program_reservations(0, reset_values);
endtask

// Test selection

initial begin
  rst_n = 1'b1;
  epoch = 1'b0;
  old_bank_released = 1'b1;
  reg_req[0] = '0;
  reg_req[1] = '0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("test=%s", test_name)) test_name = "random";
  if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 150000;
  process::self().srandom(seed);
  build_env();
  if ($test$plusargs("no_atomics")) foreach (traffic[t]) traffic[t].atomic_weight = 0;
  start_env();
  apply_reset(5);
  wait_cycles(2);
  if (test_name != "start_wait") skip_start_wait();
  case (test_name)
    "random":       test_random();
    "order":        test_order();
    "tags":         test_tags();
    "rob_full":     test_rob_full();
    "dr2":          test_dr2();
    "dr4":          test_dr4();
    "dr8":          test_dr8();
    "late":         test_late();
    "late_wrap":    test_late_wrap();
    "mixed":        test_mixed();
    "local_errors": test_local_errors();
    "net_errors":   test_net_errors();
    "guard":        test_guard();
    "poison":       test_poison_request();
    "bad_packets":  test_bad_packets();
    "reset":        test_reset();
    "epoch":        test_epoch();
    "throughput":   test_throughput();
    "time_gate":    test_time_gate();
    "stale_stamp":  test_stale_stamp();
    "stale_age":    test_stale_age();
    "aged_request": test_aged_request();
    "quiet":        test_quiet();
    "pair_offsets": test_pair_offsets();
    "epoch_offsets": test_epoch_offsets();
    "lost_adaptive": test_lost_adaptive();
    "park_full":    test_park_full();
    "atomic_pair":  test_atomic_pair();
    "timed_out_pred": test_timed_out_pred();
    "stream_rate":  test_stream_rate();
    "start_wait":   test_start_wait();
    "atomic_epoch": test_atomic_epoch();
    "atomic_hold":  test_atomic_hold();
    "epoch_handshake": test_epoch_handshake();
    "quiet_drain":  test_quiet_drain();
    "inject_share": test_inject_share();
    default:        fail($sformatf("unknown test %s", test_name));
  endcase
  finish_test();
end
