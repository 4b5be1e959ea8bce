// Time-base gate, stamps, ages and the quiet commit, included in tb_ni

// A copy of a packet whose head carries another stamp
function automatic ni_packet restamped_copy(ni_packet packet, issue_t stamp);
  ni_packet copy = new();
  head_t    head = packet.head;
  head.stamp = stamp;
  copy.head  = head;
  foreach (packet.flits[i]) begin
    flit_t flit = packet.flits[i];
    if (i == 0) flit.data = pack_head(head);
    copy.flits.push_back(flit);
  end
  return copy;
endfunction

function automatic issue_t time_low(int tile);
  return issue_t'(time_value[tile]);
endfunction

// Waits until the time of a tile is at least age cycles past a stamp
task automatic wait_age(int tile, issue_t stamp, int age);
  while (int'(signed'(time_low(tile) - stamp)) < age) @(posedge clk);
endtask

task automatic expect_register(int tile, reg_addr_t address, reg_data_t expected, string what);
  reg_data_t value;
  reg_read(tile, address, value);
  check(value == expected, $sformatf("%s: register %h of NI %s reads %0d, expected %0d", what,
                                     address, tile ? "B" : "A", value, expected));
endtask

function automatic int requests_from(int source);
  int count = 0;
  foreach (net.injected[i])
  if (net.injected[i].source == source && net.injected[i].message_class() == CLASS_REQ) count++;
  return count;
endfunction

// No request is taken on either side while the time is not valid

task automatic test_time_gate();
  ni_txn read;
  ni_txn write;
  ni_txn remote;
  int    sram_reads;

  net.keep_log = 1'b1;
  #1 rst_n = 1'b0;
  for (int t = 0; t < 2; t++) core[t].flush();
  net.timeout = TimeoutReset;
  time_valid[0] = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);

  // With TIMEOUT at 0 the start wait ends once the time is valid
  set_timeout(0);

  read = make_read(axi_id_t'(1), TileB, 0, 3);
  write = make_write(axi_id_t'(1), TileB, 4096, 1, 1'b1);
  remote = make_read(axi_id_t'(2), TileA, 8192, 0);
  core[0].push(read);
  core[0].push(write);
  core[1].push(remote);
  sram_reads = sram[0].reads_done;
  wait_cycles(600);
  check(requests_from(0) == 0, $sformatf("time_gate: %0d requests sent before the time was valid",
                                         requests_from(0)));
  check(!read.request_done && !write.request_done, "time_gate: AR or AW taken before the time was valid");
  check(sram[0].reads_done == sram_reads && !remote.complete,
        "time_gate: a network request was performed before the time was valid");

  time_valid[0] <= 1'b1;
  wait_complete(read, 3000, "time_gate: read after the time became valid");
  wait_complete(write, 3000, "time_gate: write after the time became valid");
  wait_complete(remote, 3000, "time_gate: remote read after the time became valid");
  drain(5000);
endtask

// A response whose stamp is not its tag's: a forged copy, and the answer
// to a request from before a reset that meets the same tag and generation

task automatic test_stale_stamp();
  ni_txn    first;
  ni_txn    fresh;
  ni_packet answer;
  ni_packet old_answer;
  ni_packet request;

  net.keep_log = 1'b1;
  net.intercept_responses = 1'b1;
  first = make_read(axi_id_t'(1), TileB, 0, 3);
  core[0].push(first);
  wait_intercepted(1, 2000);
  answer = net.intercepted.pop_front();

  // A copy one cycle off is dropped, the true answer completes the read
  net.deliver(0, restamped_copy(answer, answer.head.stamp + 1'b1), 0);
  wait_cycles(200);
  check(!first.complete, "stale_stamp: read completed by a response with another stamp");
  expect_register(0, RegStaleResponses, 1, "stale_stamp");
  check(stale_response_events[0] == 1 && last_event[0].reason == EVENT_STALE_RESPONSE &&
        last_event[0].head.src == TileB,
        $sformatf("stale_stamp: %0d stale-response events", stale_response_events[0]));
  net.deliver(0, answer, 0);
  wait_complete(first, 1000, "stale_stamp: read with its own response");

  // Held answer of a read issued before a reset of both NIs. Each read is
  // the first after a reset, so both take tag 0 at generation 0.
  drain(5000);
  apply_reset(5);
  wait_cycles(2);
  skip_start_wait();
  begin
    ni_txn old = make_read(axi_id_t'(1), TileB, 0, 3);
    core[0].push(old);
    wait_intercepted(1, 2000);
    old_answer = net.intercepted.pop_front();
  end
  apply_reset(5);
  wait_cycles(2);
  skip_start_wait();
  fresh = make_read(axi_id_t'(1), TileB, 4096, 3);
  core[0].push(fresh);
  wait_intercepted(1, 2000);
  request = find_request(fresh);
  check(request != null && request.head.tag == old_answer.head.tag &&
        request.head.gen == old_answer.head.gen,
        "stale_stamp: the read after reset did not reuse the old tag and generation");
  net.deliver(0, old_answer, 0);
  wait_cycles(200);
  check(!fresh.complete, "stale_stamp: read after reset completed by the answer from before it");
  expect_register(0, RegStaleResponses, 1, "stale_stamp after reset");
  net.intercept_responses = 1'b0;
  release_intercepted();
  wait_complete(fresh, 1000, "stale_stamp: read after reset with its own response");
  drain(5000);
endtask

// A response with its tag's stamp but older than TIMEOUT

task automatic test_stale_age();
  ni_txn    read;
  ni_packet answer;
  int       timeout = 1000;

  set_timeout(timeout);
  net.intercept_responses = 1'b1;
  read = make_read(axi_id_t'(1), TileB, 0, 1);
  read.expect_error(RESP_SLVERR);
  core[0].push(read);
  wait_intercepted(1, 2000);
  answer = net.intercepted.pop_front();
  wait_age(0, answer.head.stamp, timeout + 4);
  net.deliver(0, answer, 0);
  wait_complete(read, timeout + 400, "stale_age: read answered after its timeout");
  expect_register(0, RegStaleResponses, 1, "stale_age");
  check(stale_response_events[0] == 1, "stale_age: no stale-response event");
  net.intercept_responses = 1'b0;
  drain(5000);
endtask

// Requests that reach their destination too old are dropped unperformed,
// and a timed-out write cannot land after a later write of its ID

task automatic test_aged_request();
  ni_txn     read;
  ni_txn     early;
  ni_txn     first;
  ni_txn     second;
  ni_packet  packet;
  int        timeout = 1500;
  int        reads_before;
  int        writes_before;
  bit        same;

  set_timeout(timeout);
  net.intercept_requests = 1'b1;

  // A read delivered just past TIMEOUT - 64 is not performed
  read = make_read(axi_id_t'(1), TileB, 0, 0);
  read.expect_error(RESP_SLVERR);
  core[0].push(read);
  wait_intercepted(1, 2000);
  packet = net.intercepted.pop_front();
  wait_age(1, packet.head.stamp, timeout - 60);
  reads_before = sram[1].reads_done;
  net.deliver(1, packet, 0);
  wait_cycles(300);
  check(sram[1].reads_done == reads_before, "aged_request: a read older than TIMEOUT - 64 was performed");
  expect_register(1, RegStaleRequests, 1, "aged_request");
  check(stale_request_events[1] == 1 && last_event[1].reason == EVENT_STALE_REQUEST,
        "aged_request: no stale-request event");
  wait_complete(read, timeout + 400, "aged_request: dropped read");

  // One delivered 200 cycles inside the limit is performed
  early = make_read(axi_id_t'(2), TileB, 512, 0);
  core[0].push(early);
  wait_intercepted(1, 2000);
  packet = net.intercepted.pop_front();
  wait_age(1, packet.head.stamp, timeout - 264);
  net.deliver(1, packet, 0);
  wait_complete(early, 500, "aged_request: read inside the limit");

  // A write held past its timeout, then a later write of its ID to the
  // same address that completes first
  first = make_write(axi_id_t'(3), TileB, 8192, 1, 1'b1);
  first.expect_error(RESP_SLVERR);
  core[0].push(first);
  wait_intercepted(1, 2000);
  packet = net.intercepted.pop_front();
  wait_complete(first, timeout + 400, "aged_request: held write");
  net.intercept_requests = 1'b0;
  second = make_write(axi_id_t'(3), TileB, 8192, 1, 1'b1);
  core[0].push(second);
  wait_complete(second, 2000, "aged_request: later write");
  writes_before = sram[1].writes_done;
  net.deliver(1, packet, 0);
  wait_cycles(300);
  check(sram[1].writes_done == writes_before, "aged_request: the timed-out write was performed");
  expect_register(1, RegStaleRequests, 2, "aged_request after the write");
  same = 1'b1;
  for (int beat = 0; beat < 2; beat++)
  for (int lane = 0; lane < StrbBits; lane++) begin
    logic [OffsetBits-1:0] offset = OffsetBits'(8192 + beat * StrbBits + lane);
    if (!sram[1].memory.exists(offset) || sram[1].memory[offset] != second.data[beat][lane*8+:8])
      same = 1'b0;
  end
  check(same, "aged_request: memory does not hold the later write");
  drain(5000);
endtask

// AR and AW readies of NI A in a quiet drain, which starts with the
// registered epoch change and ends in the cycle after old_bank_released_i
// is first high. The readies come from registered state, so they are low
// from the first cycle of the drain up to and including that cycle, and
// high in the cycle after it when nothing else holds them.
bit quiet_watch;

task automatic watch_quiet_readies();
  logic epoch_before = epoch;
  logic registered_epoch = epoch;
  bit   draining = 1'b0;
  bit   ended = 1'b0;
  int   drain_cycle;
  int   ready_cycles;
  while (quiet_watch) begin
    logic registered_now;
    @(posedge clk);
    registered_now = epoch_before;
    if (ended) begin
      check(core_a_if.rsp.ar_ready && core_a_if.rsp.aw_ready,
            $sformatf("quiet: AR ready %0d, AW ready %0d in the first cycle after the release",
                      core_a_if.rsp.ar_ready, core_a_if.rsp.aw_ready));
      ended = 1'b0;
    end
    if (registered_now != registered_epoch) begin
      draining = 1'b1;
      drain_cycle = 0;
      ready_cycles = 0;
    end
    if (draining) begin
      drain_cycle++;
      if (core_a_if.rsp.ar_ready || core_a_if.rsp.aw_ready) begin
        if (ready_cycles == 0)
          fail($sformatf("quiet: AR ready %0d, AW ready %0d in cycle %0d of the drain", core_a_if.rsp.ar_ready,
                         core_a_if.rsp.aw_ready, drain_cycle));
        ready_cycles++;
      end
      if (old_bank_released) begin
        draining = 1'b0;
        ended = 1'b1;
        if (ready_cycles > 0)
          $display("quiet: a ready was high in %0d of the drain's %0d cycles", ready_cycles, drain_cycle);
      end
    end
    registered_epoch = registered_now;
    epoch_before = epoch;
  end
endtask

// Quiet commit: no request is taken between the epoch change and the
// release, and responses keep their request's epoch meanwhile

task automatic test_quiet();
  ni_txn     old;
  ni_txn     read;
  ni_txn     write;
  ni_packet  held;
  ni_packet  packet;
  reg_data_t value;
  int        old_responses;

  for (int t = 0; t < 2; t++) reg_write(t, RegControl, 32'h1);
  expect_register(0, RegControl, 1, "quiet");
  begin
    reg_data_t rdata;
    bit        error;
    reg_access(0, 1'b0, RegStaleResponses + 14'h1, '0, rdata, error);
    check(error, "quiet: read of the first address past the NI registers not answered with an error");
  end
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;
  quiet_watch = 1'b1;
  fork
    watch_quiet_readies();
  join_none
  net.intercept_requests = 1'b1;
  old = make_read(axi_id_t'(1), TileB, 0, 1);
  core[0].push(old);
  wait_intercepted(1, 2000);
  held = net.intercepted.pop_front();

  epoch <= 1'b1;
  old_bank_released <= 1'b0;
  wait_cycles(2);
  read = make_read(axi_id_t'(2), TileB, 4096, 0);
  write = make_write(axi_id_t'(3), TileB, 8192, 1, 1'b1);
  core[0].push(read);
  core[0].push(write);
  wait_cycles(400);
  check(net.intercepted.size() == 0,
        $sformatf("quiet: %0d requests sent during the drain", net.intercepted.size()));
  reg_read(0, RegHold, value);
  check(value[4], $sformatf("quiet: HOLD reads %h during the drain", value));

  // The old read is answered on its own epoch
  net_b_if.responses_keep_epoch = 1'b1;
  net.route(held);
  wait_complete(old, 1000, "quiet: old read during the drain");
  old_responses = 0;
  foreach (net.delivered[i])
  if (net.delivered[i].head.base.kind == KIND_READ_RSP && net.delivered[i].target == 0) begin
    old_responses++;
    check(net.delivered[i].head.base.epoch == 1'b0,
          "quiet: response during the drain does not carry its request's epoch");
  end
  check(old_responses == 1, $sformatf("quiet: %0d responses seen", old_responses));
  net_b_if.responses_keep_epoch = 1'b0;

  // After the release the held requests go with the new epoch
  old_bank_released <= 1'b1;
  wait_intercepted(2, 500);
  foreach (net.intercepted[i])
  check(net.intercepted[i].head.base.epoch == 1'b1, "quiet: held request without the new epoch");
  net.intercept_requests = 1'b0;
  release_intercepted();
  wait_complete(read, 2000, "quiet: read after the release");
  wait_complete(write, 2000, "quiet: write after the release");
  reg_read(0, RegHold, value);
  check(!value[4], $sformatf("quiet: HOLD reads %h after the release", value));
  quiet_watch = 1'b0;
  drain(5000);
endtask

// Quiet commit with reads, writes and an atomic taken just before the
// epoch change. They leave during the drain with the old epoch and
// complete OKAY with TIMEOUT no larger than the drain. Requests offered
// during the drain are taken in the cycle after the release, with the new
// epoch.

task automatic test_quiet_drain();
  int        timeout = 1000;
  int        drain_cycles = 1200;
  ni_txn     early[$];
  ni_txn     late[$];
  reg_data_t value;
  longint    flip_cycle;
  longint    release_cycle;
  int        sent_in_drain = 0;
  int        data_in_drain = 0;

  set_timeout(timeout);
  for (int t = 0; t < 2; t++) reg_write(t, RegControl, 32'h1);
  net.keep_log = 1'b1;
  net.keep_delivered = 1'b1;
  quiet_watch = 1'b1;
  fork
    watch_quiet_readies();
  join_none

  // Requests taken in the last cycles before the change. The write bursts
  // are long, so their data and heads follow during the drain.
  for (int i = 0; i < 4; i++) begin
    early.push_back(make_read(axi_id_t'(i), TileB, 4096 * i, 7));
    early.push_back(make_write(axi_id_t'(4 + i), TileB, 65536 + 4096 * i, 15, 1'b1));
  end
  early.push_back(make_write(axi_id_t'(4), TileB, 65536 + 512, 15, 1'b1));
  early.push_back(make_atomic(axi_id_t'(9), TileB, 131072, ATOMIC_FETCH_ADD, 64'd7, '0));
  foreach (early[i]) core[0].push(early[i]);
  while (core[0].ar_queue.size() > 0 || core[0].aw_queue.size() > 0) @(posedge clk);
  epoch <= 1'b1;
  old_bank_released <= 1'b0;
  flip_cycle = cycle + 1;
  net_a_if.responses_keep_epoch = 1'b1;
  net_b_if.responses_keep_epoch = 1'b1;

  // Requests offered during the drain wait at the port
  wait_cycles(3);
  late.push_back(make_read(axi_id_t'(1), TileB, 8192 + 256, 0));
  late.push_back(make_write(axi_id_t'(12), TileB, 65536 + 32768, 1, 1'b1));
  foreach (late[i]) core[0].push(late[i]);
  wait_cycles(20);
  reg_read(0, RegHold, value);
  check(value[4], $sformatf("quiet_drain: HOLD reads %h during the drain", value));

  foreach (early[i]) wait_complete(early[i], drain_cycles - 100, "quiet_drain: request taken before the change");
  wait_until(flip_cycle + drain_cycles);
  foreach (late[i]) check(!late[i].request_done, $sformatf("quiet_drain: %s taken during the drain", late[i].describe()));
  check(timeout_events[0] == 0, $sformatf("quiet_drain: %0d timeouts on NI A", timeout_events[0]));
  foreach (early[i]) begin
    ni_packet packet = find_request(early[i]);
    check(packet != null && packet.head.base.epoch == 1'b0,
          $sformatf("quiet_drain: %s taken at %0d, change at %0d, %s", early[i].describe(),
                    early[i].request_cycle, flip_cycle + 1, sent_as(early[i])));
    if (packet != null && packet.inject_cycle > flip_cycle) sent_in_drain++;
  end
  check(sent_in_drain > 0, "quiet_drain: no request taken before the change was sent during the drain");
  foreach (early[i]) if (early[i].kind != TXN_READ && early[i].data_cycle > flip_cycle) data_in_drain++;
  check(data_in_drain > 0, "quiet_drain: no write taken before the change had W beats left for the drain");
  foreach (net.delivered[i])
  if (net.delivered[i].message_class() == CLASS_RSP && net.delivered[i].target == 0)
    check(net.delivered[i].head.base.epoch == 1'b0,
          $sformatf("quiet_drain: %s answers a request of epoch 0", net.delivered[i].describe()));
  net_a_if.responses_keep_epoch = 1'b0;
  net_b_if.responses_keep_epoch = 1'b0;
  $display("quiet_drain: last request taken %0d cycles before the registered change, %0d of %0d sent and %0d writes finishing their data during the drain",
           flip_cycle + 1 - early[early.size()-1].request_cycle, sent_in_drain, early.size(), data_in_drain);

  // Release, then the waiting requests are taken with the new epoch
  old_bank_released <= 1'b1;
  release_cycle = cycle + 1;
  foreach (late[i]) begin
    wait_complete(late[i], 2000, "quiet_drain: request offered during the drain");
    check(late[i].request_cycle == release_cycle + 1,
          $sformatf("quiet_drain: %s taken %0d cycles after the first cycle of the release", late[i].describe(),
                    late[i].request_cycle - release_cycle));
    check(find_request(late[i]) != null && find_request(late[i]).head.base.epoch == 1'b1,
          $sformatf("quiet_drain: %s offered during the drain, %s", late[i].describe(), sent_as(late[i])));
  end
  quiet_watch = 1'b0;
  reg_read(0, RegHold, value);
  check(!value[4], $sformatf("quiet_drain: HOLD reads %h after the release", value));
  drain(5000);
  local_failures += model.compare_sram(sram[1], 0, 4 * 4096);
  local_failures += model.compare_sram(sram[1], 65536, 4 * 4096);
endtask
