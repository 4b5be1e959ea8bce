// Injection into the local input with reservations below two

// Every router reserves one flit for every VC, the floor of the request and
// response VCs, and every NI gets INJECT_SHARED to match (buffer minus the
// sum). The target's SRAM takes no request, so the network backs up into the
// source's local input while its core writes 16-beat bursts: every other one of
// one AWID (ordered, on the request escape VC), the rest of fresh AWIDs
// (adaptive). The first two writes are both of that AWID, so that they and the
// later ones of the AWID go ordered at once instead of parking behind an
// adaptive first write that the held SRAM never answers. Meanwhile the other
// tiles read from the source, whose responses then wait in the same local input
// behind the stalled requests. The input buffer's assertions catch a slot
// handed out twice or a flit with no free slot. Once the SRAM is let go every
// transaction must complete with its data in place.
class mesh_test_inject_share extends mesh_test;
  localparam reg_addr_t RegInjectShared = RegNiBase + 14'h002;
  localparam axi_id_t OrderedId = axi_id_t'(1);
  localparam int Beats = 16;

  int source;
  int target;
  int writes = 40;
  int reads = 16;
  int hold_cycles = 4000;

  // Request heads the source injects, to show that the hold reached it
  bit counting;
  int heads;

  function new();
    tile_views = 1;
  endfunction

  virtual function void configure();
    txns_per_tile = 0;
  endfunction

  virtual function void prepare();
    source = -1;
    for (int t = 0; t < tiles && source < 0; t++) if (map.tile_alive(t)) source = t;
    target = source;
    for (int t = 0; t < tiles; t++)
      if (map.tile_alive(t) && route.hops(source, t) > route.hops(source, target)) target = t;
    $display("inject_share: tile %0d writes to tile %0d while its SRAM is held", source, target);
  endfunction

  virtual function void tile_edge(int tile);
    if (counting && tile == source && tile_view[tile].inject_valid &&
        tile_view[tile].inject_flit.head && vc_class(tile_view[tile].inject_flit.vc) == CLASS_REQ)
      heads++;
  endfunction

  // One flit for every VC in every router, then INJECT_SHARED in every NI
  task program_reservations();
    register_op writes[$];
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      for (int v = 0; v < VcCount; v++)
        writes.push_back(queue_write(t, RegRouterBase + reg_addr_t'(v), reg_data_t'(1)));
      writes.push_back(queue_write(t, RegInjectShared, reg_data_t'(BufferFlits - VcCount)));
    end
    wait_writes(writes);
    $display("cycle %0d: every VC reserves 1 flit, INJECT_SHARED %0d, in %0d routers", cycle,
             BufferFlits - VcCount, map.live_count());
  endtask

  // A 16-beat read of the source's read-only region
  function mesh_txn source_read(int reader, axi_id_t id, longint first);
    mesh_txn txn = new();
    txn.kind = TXN_READ_SHARED;
    txn.src = reader;
    txn.dst = source;
    txn.id = id;
    txn.size = SizeFull;
    txn.burst = BurstIncr;
    txn.op = ATOMIC_NONE;
    txn.len = 8'(Beats - 1);
    txn.resp = RESP_OKAY;
    txn.check_data = 1;
    txn.addr = scoreboard.address(source, first << BeatShift);
    for (int i = 0; i < Beats; i++) txn.rdata.push_back(initial_beat(source, first + i));
    txn.issue_cycle = cycle;
    scoreboard.outstanding[reader]++;
    scoreboard.open[txn.serial] = txn;
    return txn;
  endfunction

  virtual task run();
    longint first = scoreboard.own_base(source);
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;
    program_reservations();

    sram_hold[target] = 1;
    counting = 1;
    for (int i = 0; i < writes; i++) begin
      axi_id_t id = (i % 2 == 0 || i == 1) ? OrderedId : axi_id_t'(2 + i / 2);
      directed[source].push_back(scoreboard.make_write(source, target, id, first + i * Beats, Beats));
    end
    for (int t = 0; t < tiles; t++) begin
      if (t == source || t == target || !map.tile_alive(t)) continue;
      for (int i = 0; i < reads; i++)
        directed[t].push_back(source_read(t, axi_id_t'(i), longint'(i * Beats)));
    end
    wait_cycles(hold_cycles);
    $display("cycle %0d: SRAM of tile %0d let go, %0d of %0d request heads injected by tile %0d",
             cycle, target, heads, writes, source);
    if (heads >= writes)
      fail($sformatf("every write left tile %0d while the SRAM of tile %0d was held", source, target));
    sram_hold.delete(target);
    counting = 0;
    drain();
    check();
  endtask
endclass
