// Requests that wait at their destination past their age

// The target's SRAM takes no request while the source sends a batch of
// reads, so the first few wait in the target NI's command queue and the
// rest in its ejection buffer and the network. Every read times out at the
// source. When the SRAM is let go, the reads still outside the NI are
// older than TIMEOUT - 64 and must be dropped unperformed and counted,
// while the ones already queued are performed. None is lost.
class mesh_test_aged_request extends mesh_test;
  localparam reg_addr_t RegStaleRequests = RegNiBase + 14'h009;

  int      source;
  int      target;
  int      reads = 16;
  mesh_txn held[$];

  virtual function void configure();
    txns_per_tile = 0;
    timeout_cycles = 1000;
  endfunction

  virtual function void prepare();
    source = -1;
    for (int t = 0; t < tiles && source < 0; t++) if (map.tile_alive(t)) source = t;
    target = source;
    for (int t = 0; t < tiles; t++)
      if (map.tile_alive(t) && route.hops(source, t) > route.hops(source, target)) target = t;
    $display("aged_request: tile %0d reads from tile %0d while its SRAM is held", source, target);
  endfunction

  // A one-beat read of the target's read-only region, allowed to fail
  function mesh_txn held_read(axi_id_t id, longint first);
    mesh_txn txn = new();
    txn.kind = TXN_READ_SHARED;
    txn.src = source;
    txn.dst = target;
    txn.id = id;
    txn.size = SizeFull;
    txn.burst = BurstIncr;
    txn.op = ATOMIC_NONE;
    txn.len = 8'd0;
    txn.resp = RESP_OKAY;
    txn.check_data = 1;
    txn.addr = scoreboard.address(target, first << BeatShift);
    txn.rdata.push_back(initial_beat(target, first));
    txn.may_fail = 1;
    txn.issue_cycle = cycle;
    scoreboard.outstanding[source]++;
    scoreboard.open[txn.serial] = txn;
    return txn;
  endfunction

  virtual task run();
    longint start;
    int     taken_before;
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;

    sram_hold[target] = 1;
    taken_before = sram_reads_taken.exists(target) ? sram_reads_taken[target] : 0;
    start = cycle;
    for (int i = 0; i < reads; i++) begin
      mesh_txn txn = held_read(axi_id_t'(i), longint'(i * 4));
      directed[source].push_back(txn);
      held.push_back(txn);
    end
    while (cycle < start + timeout_cycles + 400) wait_cycles(1);
    sram_hold.delete(target);
    $display("cycle %0d: SRAM of tile %0d let go, %0d cycles after the reads were handed over",
             cycle, target, cycle - start);
    wait_cycles(500);
    traffic();
    drain();
    check_held(taken_before);
    check();
  endtask

  task check_held(int taken_before);
    register_op stale = new();
    int         performed;
    int         timed_out = 0;
    stale.addr = RegStaleRequests;
    register_access(target, stale);
    if (stale.error) begin
      fail("STALE_REQUESTS read answered with an error");
      return;
    end
    performed = sram_reads_taken[target] - taken_before;
    foreach (held[i]) if (held[i].failed) timed_out++;
    $display("aged_request: %0d reads, %0d timed out, %0d performed late, %0d dropped as too old",
             reads, timed_out, performed, stale.data);
    if (timed_out != reads) fail($sformatf("only %0d of %0d held reads ended with SLVERR", timed_out, reads));
    if (stale.data == 0) fail("no request was dropped for its age");
    if (performed + int'(stale.data) != reads)
      fail($sformatf("%0d reads performed and %0d dropped, %0d were sent", performed, stale.data,
                     reads));
  endtask
endclass
