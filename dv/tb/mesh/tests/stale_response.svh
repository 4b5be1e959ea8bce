// Responses that come back after their source's reset

// The reset tile's reads are taken by the target's SRAM, which holds their
// data while the tile is reset and brought up again. The neighbours' masks
// are cleared as soon as that bring-up ends, so the fence drops nothing.
// The tile then issues reads with the same IDs, which take the same tags
// and generation as the old ones. The SRAM lets the data go once the old
// reads are past the timeout. The old responses must be dropped by their
// stamp at the reset tile and never complete a new read, and every new
// read must succeed with its own data.
//
// The new reads queue at the target behind the held ones, and their
// timeout counts that wait. They are therefore issued shortly before the
// SRAM lets go, and the fence's random requests wait until then, so that
// each has most of TIMEOUT left for the bursts ahead of it.
class stale_response_test extends mesh_test;
  localparam reg_addr_t RegStaleResponses = RegNiBase + 14'h00A;

  int      target;
  int      reads = 8;
  int      reset_delay = 800;
  int      new_lead = 400;
  mesh_txn fenced[$];

  virtual function void configure();
    txns_per_tile = 0;
    timeout_cycles = 2000;
    fence_cycles = 0;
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
    longint old_issue;
    longint release_at;
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;

    // Old reads taken by the target's SRAM, their data held. The reset
    // comes late in the hold, so that the request presented as it ends
    // still has enough of its timeout left if it goes to the target.
    sram_hold_reads[target] = 1;
    old_issue = cycle;
    release_at = old_issue + timeout_cycles + 100;
    issue_reads(0);
    wait_cycles(reset_delay);
    $display("cycle %0d: %0d reads of tile %0d held at tile %0d, reset starts", cycle, reads,
             reset_tile, target);
    stop_traffic = 1;
    reset_now = 1;
    while (!tile_in_reset.exists(reset_tile)) wait_cycles(1);
    while (tile_in_reset.exists(reset_tile) || !masks_cleared) wait_cycles(1);

    // New reads on the same IDs, then the old data let go past the timeout
    while (cycle < release_at - new_lead) wait_cycles(1);
    issue_reads(1);
    if (release_at < cycle + 100) release_at = cycle + 100;
    while (cycle < release_at) wait_cycles(1);
    sram_hold_reads.delete(target);
    stop_traffic = 0;
    $display("cycle %0d: tile %0d answers the old reads, %0d cycles after they were issued",
             cycle, target, cycle - old_issue);

    traffic();
    drain();
    check();
  endtask

  virtual task check();
    register_op stale = new();
    super.check();
    foreach (fenced[i])
      if (fenced[i].failed) fail($sformatf("%s ended with an error", fenced[i].describe()));
    stale.addr = RegStaleResponses;
    register_access(reset_tile, stale);
    if (stale.error) fail("STALE_RESPONSES read answered with an error");
    else if (int'(stale.data) != reads)
      fail($sformatf("tile %0d dropped %0d stale responses, expected %0d", reset_tile, stale.data,
                     reads));
    $display("stale_response: %0d old responses dropped by their stamp, %0d new reads checked",
             stale.data, fenced.size());
  endtask
endclass
