// A source reset in mid-stream of same-ID writes, then a rewrite

// The source sends a stream of same-ID 16-beat writes to one range of the
// farthest tile, whose SRAM is held, while every other tile sends same-ID
// writes there too, so the escape VCs toward the target stay full. The
// source's core is reset with some of its writes still in the network and
// some still in its core queue. The tile is brought up again and its
// neighbours' masks are cleared one drain interval later, as
// doc/integration.rst gives. The source then rewrites the range at once,
// and the SRAM is let go only after that write has left the source. The
// old writes still in the network are older than TIMEOUT by then, so the
// target must end with the rewrite's data.
class reset_rewrite_test extends mesh_test;
  localparam reg_addr_t RegStaleRequests = RegNiBase + 14'h009;
  localparam axi_id_t StreamId = axi_id_t'(3);
  localparam axi_id_t BusyId = axi_id_t'(1);

  int      source;
  int      target;
  longint  first;
  int      stream_writes = 10;
  int      busy_writes = 4;
  int      accepted_at_reset;
  mesh_txn stream[$];
  mesh_txn rewrite;

  virtual function void configure();
    txns_per_tile = 0;
    fence_txns = 0;
    timeout_cycles = 1500;
    reset_by_test = 1;
  endfunction

  virtual function void prepare();
    source = -1;
    for (int t = 0; t < tiles && source < 0; t++) if (map.tile_alive(t)) source = t;
    target = source;
    for (int t = 0; t < tiles; t++)
      if (map.tile_alive(t) && route.hops(source, t) > route.hops(source, target)) target = t;
    reset_tile = source;
    first = scoreboard.own_base(source);
    $display("reset_rewrite: tile %0d writes to tile %0d (%0d escape hops), reset in mid-stream",
             source, target, route.hops(source, target));
  endfunction

  function int stream_accepted();
    int count = 0;
    int k = scoreboard.key_id(source, StreamId);
    if (!scoreboard.writes.exists(k)) return 0;
    foreach (stream[i])
      foreach (scoreboard.writes[k][j]) if (scoreboard.writes[k][j] == stream[i]) count++;
    return count;
  endfunction

  virtual task run();
    longint start;
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;

    // Escape VCs toward the target kept busy by the other tiles
    sram_hold[target] = 1;
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t) || t == source || t == target) continue;
      for (int i = 0; i < busy_writes; i++) begin
        mesh_txn txn = scoreboard.make_write(t, target, BusyId, scoreboard.own_base(t) +
                                             longint'(16 * i), 16);
        txn.may_fail = 1;
        directed[t].push_back(txn);
      end
    end

    // The stream, all to one range
    for (int i = 0; i < stream_writes; i++) begin
      mesh_txn txn = scoreboard.make_write(source, target, StreamId, first, 16);
      directed[source].push_back(txn);
      stream.push_back(txn);
    end

    // Reset once half the stream has been taken by the NI
    start = cycle;
    while (stream_accepted() < stream_writes / 2 && cycle < start + 4000) wait_cycles(1);
    accepted_at_reset = stream_accepted();
    if (accepted_at_reset < stream_writes / 2)
      fail($sformatf("only %0d of %0d stream writes taken before the reset", accepted_at_reset,
                     stream_writes));
    if (accepted_at_reset == stream_writes)
      fail("every stream write was taken before the reset, so none was cut off");
    directed[source].delete();
    $display("cycle %0d: %0d of %0d stream writes taken, tile %0d reset", cycle,
             accepted_at_reset, stream_writes, source);
    reset_now = 1;

    // Rewrite as soon as the masks toward the source are cleared
    while (!masks_cleared) wait_cycles(1);
    rewrite = scoreboard.make_write(source, target, StreamId, first, 16);
    foreach (rewrite.keys[i]) scoreboard.unknown.delete(rewrite.keys[i]);
    directed[source].push_back(rewrite);
    $display("cycle %0d: tile %0d rewrites the range", cycle, source);
    start = cycle;
    while (!rewrite.write_done && !sent(rewrite) && cycle < start + 2000) wait_cycles(1);
    wait_cycles(60);
    sram_hold.delete(target);
    $display("cycle %0d: SRAM of tile %0d let go, %0d cycles after the rewrite was handed over",
             cycle, target, cycle - start);
    drain();
    check_rewrite();
    check();
  endtask

  // The rewrite's AW taken by the NI
  function bit sent(mesh_txn txn);
    int k = scoreboard.key_id(source, StreamId);
    if (!scoreboard.writes.exists(k)) return 0;
    foreach (scoreboard.writes[k][j]) if (scoreboard.writes[k][j] == txn) return 1;
    return 0;
  endfunction

  task check_rewrite();
    register_op stale = new();
    int         wrong = 0;
    string      answer = "never";
    stale.addr = RegStaleRequests;
    register_access(target, stale);
    for (int i = 0; i < 16; i++) begin
      data_t value = sram.read(target, first + i);
      if (value != rewrite.wdata[i]) begin
        wrong++;
        if (wrong <= 4)
          fail($sformatf("tile %0d beat %h holds %h after the rewrite, which wrote %h", target,
                         first + i, value, rewrite.wdata[i]));
      end
    end
    if (rewrite.write_done) answer = rewrite.failed ? "SLVERR" : "OKAY";
    $display("reset_rewrite: %0d stream writes taken before the reset, rewrite answered %s, %0d of 16 beats hold it, %0d requests dropped as stale at tile %0d",
             accepted_at_reset, answer, 16 - wrong, stale.data, target);
    if (!rewrite.write_done) fail("the rewrite was never answered");
  endtask
endclass
