// Reservation writes of 0 on the adaptive response VCs, then heavy traffic

// Every router gets the same random reservations of 1 to 4 flits, with 0
// tried on each adaptive response VC (or the value of +adaptive_rsp). The
// switch must refuse a 0 there and keep the old value. We check every answer
// and read-back against our own copy of the registers, program INJECT_SHARED
// from that copy (or from what the routers read back, with +follow_readback),
// and then every core keeps 16 to 48 reads and writes open to all tiles. The
// test stops with a failure as soon as the mesh stalls, instead of waiting
// for the NIs' timeouts.
class mesh_test_reserve_low extends mesh_test;
  localparam reg_addr_t RegInjectShared = RegNiBase + 14'h002;
  localparam reg_addr_t RegSharedSize = RegRouterBase + 14'h00D;
  localparam int ResetReserve = 2;
  localparam int ListedMask = (1 << OccBits) - 1;

  int  txns = 300;
  int  open_min = 16;
  int  open_max = 48;
  int  window_cycles = 500;
  int  stall_cycles = 5000;
  int  traffic_cycles = 40000;
  int  adaptive_rsp = 0;
  bit  follow_readback;

  int  tried[VcCount];
  int  spec_value[VcCount];
  int  open_limit[int];

  virtual function void configure();
    txns_per_tile = 0;
    error_permille = 0;
    timeout_cycles = 20000;
  endfunction

  virtual function void prepare();
    int value;
    if ($value$plusargs("txns=%d", value)) txns = value;
    if ($value$plusargs("stall=%d", value)) stall_cycles = value;
    if ($value$plusargs("traffic_cycles=%d", value)) traffic_cycles = value;
    if ($value$plusargs("adaptive_rsp=%d", value)) adaptive_rsp = value;
    follow_readback = $test$plusargs("follow_readback");
    txns_per_tile = 0;
    for (int v = 0; v < VcCount; v++)
      tried[v] = (vc_class(vc_t'(v)) == CLASS_RSP && !vc_is_escape(vc_t'(v))) ? adaptive_rsp :
          1 + $urandom % 4;
  endfunction

  // Whether the switch must take a write of value to RESERVE[v]
  function bit accepts(int v, int value, int current[VcCount]);
    int listed = value & ListedMask;
    int total = listed;
    if (listed == 0 && v != int'(VcSched)) return 0;
    for (int other = 0; other < VcCount; other++) if (other != v) total += current[other];
    return total <= BufferFlits;
  endfunction

  function register_op queue_read(int tile, reg_addr_t addr);
    register_op operation = new();
    operation.addr = addr;
    register_ops[tile].push_back(operation);
    return operation;
  endfunction

  task wait_done(register_op operations[$]);
    foreach (operations[i]) while (!operations[i].done) wait_cycles(1);
  endtask

  // Writes, read-back and INJECT_SHARED in every router
  task program_reservations();
    register_op writes[int][$];
    register_op reads[int][$];
    register_op shared_reads[int];
    register_op all[$];
    int         inject_shared[int];
    int         readback[int][VcCount];
    int         expected_total = 0;

    // Our copy of the registers after the writes, in order
    for (int v = 0; v < VcCount; v++) spec_value[v] = ResetReserve;
    for (int v = 0; v < VcCount; v++)
      if (accepts(v, tried[v], spec_value)) spec_value[v] = tried[v] & ListedMask;
    foreach (spec_value[v]) expected_total += spec_value[v];
    $display("cycle %0d: RESERVE writes %p, expected to hold %p (sum %0d)", cycle, tried,
             spec_value, expected_total);

    // Writes, then reads of every RESERVE and of SHARED_SIZE
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      for (int v = 0; v < VcCount; v++) begin
        writes[t].push_back(queue_write(t, RegRouterBase + reg_addr_t'(v), reg_data_t'(tried[v])));
        all.push_back(writes[t][v]);
      end
      for (int v = 0; v < VcCount; v++) begin
        reads[t].push_back(queue_read(t, RegRouterBase + reg_addr_t'(v)));
        all.push_back(reads[t][v]);
      end
      shared_reads[t] = queue_read(t, RegSharedSize);
      all.push_back(shared_reads[t]);
    end
    wait_done(all);

    // Answers against the spec
    foreach (writes[t]) begin
      int model[VcCount];
      for (int v = 0; v < VcCount; v++) model[v] = ResetReserve;
      for (int v = 0; v < VcCount; v++) begin
        bit expect_ok = accepts(v, tried[v], model);
        if (expect_ok) model[v] = tried[v] & ListedMask;
        if (writes[t][v].error == expect_ok)
          fail($sformatf("tile %0d: write of %0d to RESERVE[%0d] answered %s, the spec says %s",
                         t, tried[v], v, writes[t][v].error ? "error" : "okay",
                         expect_ok ? "okay" : "error"));
      end
    end
    foreach (reads[t]) begin
      int total = 0;
      for (int v = 0; v < VcCount; v++) begin
        readback[t][v] = int'(reads[t][v].data);
        total += readback[t][v];
        if (reads[t][v].error)
          fail($sformatf("tile %0d: read of RESERVE[%0d] answered with an error", t, v));
        else if (readback[t][v] != spec_value[v])
          fail($sformatf("tile %0d: RESERVE[%0d] reads %0d, expected %0d", t, v, readback[t][v],
                         spec_value[v]));
      end
      if (shared_reads[t].error)
        fail($sformatf("tile %0d: read of SHARED_SIZE answered with an error", t));
      else if (int'(shared_reads[t].data) != BufferFlits - expected_total)
        fail($sformatf("tile %0d: SHARED_SIZE reads %0d, expected %0d", t,
                       int'(shared_reads[t].data), BufferFlits - expected_total));
      $display("cycle %0d: tile %0d reads back RESERVE %p (sum %0d), SHARED_SIZE %0d", cycle, t,
               readback[t], total, int'(shared_reads[t].data));
    end

    // INJECT_SHARED to match, and its read-back
    all.delete();
    reads.delete();
    foreach (writes[t]) begin
      int total = expected_total;
      if (follow_readback) begin
        total = 0;
        foreach (readback[t][v]) total += readback[t][v];
      end
      inject_shared[t] = BufferFlits - total;
      all.push_back(queue_write(t, RegInjectShared, reg_data_t'(inject_shared[t])));
      reads[t].push_back(queue_read(t, RegInjectShared));
      all.push_back(reads[t][0]);
    end
    wait_done(all);
    foreach (all[i])
      if (all[i].error)
        fail($sformatf("%s of INJECT_SHARED answered with an error", all[i].write ? "write" :
                       "read"));
    foreach (reads[t]) begin
      if (int'(reads[t][0].data) != inject_shared[t])
        fail($sformatf("tile %0d: INJECT_SHARED reads %0d, written %0d", t,
                       int'(reads[t][0].data), inject_shared[t]));
      $display("cycle %0d: tile %0d INJECT_SHARED %0d, from %0s", cycle, t,
               int'(reads[t][0].data), follow_readback ? "the read-back" : "the spec");
    end
  endtask

  // A read of 1 to 16 beats, of the read-only region or of the source's own
  // region, or null when no free range turned up
  function mesh_txn make_read(int src, int dst, axi_id_t id, int beats);
    mesh_txn txn = new();
    longint  first;
    txn.src = src;
    txn.dst = dst;
    txn.id = id;
    txn.size = SizeFull;
    txn.burst = BurstIncr;
    txn.op = ATOMIC_NONE;
    txn.len = 8'(beats - 1);
    txn.resp = RESP_OKAY;
    txn.check_data = 1;
    if ($urandom % 2 == 1) begin
      txn.kind = TXN_READ_SHARED;
      first = longint'($urandom) % (ReadOnlyBeats - longint'(MaxBurst));
      txn.addr = scoreboard.address(dst, first << BeatShift);
      for (int i = 0; i < beats; i++) txn.rdata.push_back(initial_beat(dst, first + longint'(i)));
    end else begin
      txn.kind = TXN_READ_OWN;
      if (!scoreboard.own_range(txn, beats, 0, first)) return null;
      for (int i = 0; i < beats; i++) begin
        longint k = beat_key(dst, first + longint'(i));
        txn.rdata.push_back(expected.read(dst, first + longint'(i)));
        txn.keys.push_back(k);
        scoreboard.pending_read[k] = scoreboard.pending_read.exists(k) ?
            scoreboard.pending_read[k] + 1 : 1;
      end
    end
    txn.issue_cycle = cycle;
    scoreboard.outstanding[src]++;
    scoreboard.issued[src]++;
    scoreboard.open[txn.serial] = txn;
    return txn;
  endfunction

  function mesh_txn make_txn(int src);
    int      dst = $urandom % tiles;
    axi_id_t id = axi_id_t'($urandom % id_count);
    int      beats = 1 + $urandom % MaxBurst;
    mesh_txn probe;
    longint  first;
    if ($urandom % 2 == 1) return make_read(src, dst, id, beats);

    // A write needs a range that no other request of a different order key holds
    probe = new();
    probe.src = src;
    probe.dst = dst;
    probe.id = id;
    if (!scoreboard.own_range(probe, beats, 1, first)) return null;
    return scoreboard.make_write(src, dst, id, first, beats);
  endfunction

  // One request per core and cycle while the core is below its bound
  function void feed();
    foreach (open_limit[t]) begin
      mesh_txn txn;
      if (scoreboard.issued[t] >= txns || scoreboard.outstanding[t] >= open_limit[t]) continue;
      txn = make_txn(t);
      if (txn != null) directed[t].push_back(txn);
    end
  endfunction

  function bit all_issued();
    foreach (open_limit[t]) if (scoreboard.issued[t] < txns) return 0;
    return 1;
  endfunction

  virtual task run();
    longint start;
    longint last_progress;
    int     last_completed;

    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;
    program_reservations();

    for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) open_limit[t] = open_min;
    start = cycle;
    last_progress = cycle;
    last_completed = scoreboard.completed;
    $display("cycle %0d: traffic starts, %0d requests per core", cycle, txns);

    while (!all_issued() || scoreboard.open_count() > 0) begin
      // A new bound on open requests every window
      if ((cycle - start) % longint'(window_cycles) == 0)
        foreach (open_limit[t]) open_limit[t] = open_min + $urandom % (open_max - open_min + 1);
      feed();
      wait_cycles(1);

      if (scoreboard.completed != last_completed) begin
        last_completed = scoreboard.completed;
        last_progress = cycle;
      end

      // Stop at the stall rather than at the NIs' timeouts, which would
      // answer the stuck requests with SLVERR many cycles later
      if (cycle - last_progress > longint'(stall_cycles)) begin
        fail($sformatf("mesh stalled: no transaction completed in %0d cycles, %0d open, %0d done in %0d cycles of traffic",
                       stall_cycles, scoreboard.open_count(), scoreboard.completed,
                       last_progress - start));
        scoreboard.show_open(10);
        scoreboard.report();
        return;
      end
      if (cycle - start > longint'(traffic_cycles)) begin
        fail($sformatf("traffic not done in %0d cycles, %0d requests open", traffic_cycles,
                       scoreboard.open_count()));
        scoreboard.show_open(10);
        scoreboard.report();
        return;
      end
    end
    $display("cycle %0d: every request answered, %0d cycles of traffic", cycle, cycle - start);

    wait_cycles(50);
    check();
  endtask
endclass
