// Responses that come back after their source's reset

// The reset tile's reads wait at a held SRAM until the tile has been reset
// and brought up again. The tile then issues reads with the same IDs, which
// take the same tags and generation as the old ones. The old responses must
// be dropped at the neighbours, whose masks are still set, and must never
// complete a new read. The new reads' own responses are dropped the same
// way, so they end with SLVERR, and the requests after the masks are
// cleared must all succeed.
class stale_response_test extends mesh_test;
  int      target;
  int      reads = 8;
  mesh_txn fenced[$];

  virtual function void configure();
    txns_per_tile = 0;
    timeout_cycles = 2000;
    reset_by_test = 1;
  endfunction

  // The reset tile and the tile farthest from it
  virtual function void prepare();
    reset_tile = -1;
    for (int t = 0; t < tiles && reset_tile < 0; t++) if (map.tile_alive(t)) reset_tile = t;
    target = reset_tile;
    for (int t = 0; t < tiles; t++)
      if (map.tile_alive(t) && route.hops(reset_tile, t) > route.hops(reset_tile, target))
        target = t;
    $display("stale_response: tile %0d reads from tile %0d across its reset", reset_tile,
             target);
  endfunction

  // A 16-beat read of the target's read-only region, which the scoreboard
  // checks like any other
  function mesh_txn shared_read(axi_id_t id, longint first);
    mesh_txn txn = new();
    txn.kind = TXN_READ_SHARED;
    txn.src = reset_tile;
    txn.dst = target;
    txn.id = id;
    txn.size = SizeFull;
    txn.burst = BurstIncr;
    txn.op = ATOMIC_NONE;
    txn.len = 8'(MaxBurst - 1);
    txn.resp = RESP_OKAY;
    txn.check_data = 1;
    txn.addr = scoreboard.address(target, first << BeatShift);
    for (int i = 0; i < MaxBurst; i++) txn.rdata.push_back(initial_beat(target, first + i));
    txn.may_fail = scoreboard.touches_disturbed(reset_tile, target);
    txn.issue_cycle = cycle;
    scoreboard.outstanding[reset_tile]++;
    scoreboard.open[txn.serial] = txn;
    return txn;
  endfunction

  function bit taken(mesh_txn txn);
    int key = scoreboard.key_id(reset_tile, txn.id);
    if (txn.read_done) return 1;
    if (scoreboard.reads.exists(key))
      foreach (scoreboard.reads[key][i]) if (scoreboard.reads[key][i] == txn) return 1;
    return 0;
  endfunction

  // Reads on IDs 0, 1, ... at one of two sets of addresses, handed to the
  // core and waited for until its NI has taken them all
  task issue_reads(int batch);
    mesh_txn batch_reads[$];
    bit      all_taken;
    for (int i = 0; i < reads; i++) begin
      mesh_txn txn = shared_read(axi_id_t'(i % id_count),
                                 longint'(batch * 4096 + i * 256 + reset_tile * 16));
      directed[reset_tile].push_back(txn);
      batch_reads.push_back(txn);
      if (batch > 0) fenced.push_back(txn);
    end
    do begin
      wait_cycles(1);
      all_taken = 1;
      foreach (batch_reads[i]) if (!taken(batch_reads[i])) all_taken = 0;
    end while (!all_taken);
  endtask

  virtual task run();
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;

    // Old reads held at the target, with their heads well inside its NI
    sram_hold[target] = 1;
    issue_reads(0);
    wait_cycles(300);
    $display("cycle %0d: %0d reads of tile %0d held at tile %0d, reset starts", cycle, reads,
             reset_tile, target);
    reset_now = 1;
    while (!tile_in_reset.exists(reset_tile)) wait_cycles(1);
    while (tile_in_reset.exists(reset_tile)) wait_cycles(1);

    // New reads on the same IDs, then the old answers let go
    issue_reads(1);
    sram_hold.delete(target);
    $display("cycle %0d: new reads taken, tile %0d answers the old ones", cycle, target);

    traffic();
    drain();
    check();
  endtask

  virtual task check();
    int failed = 0;
    super.check();
    foreach (fenced[i]) begin
      if (fenced[i].failed) failed++;
      else
        fail($sformatf("%s completed OKAY before the masks were cleared", fenced[i].describe()));
    end
    $display("stale_response: %0d of %0d reads issued before the masks were cleared ended with SLVERR",
             failed, fenced.size());
  endtask
endclass
