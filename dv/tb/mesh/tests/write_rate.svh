// Same-ID write rate to one tile and rotating over two and four tiles

// One tile's core writes 16-beat bursts with one AWID as fast as its AXI
// port takes them, first all to one tile, then in turn to two tiles and to
// four. AW runs ahead by up to 64 write tags, so the rate is taken from
// the last W beat of each burst, which the NI takes only as its write
// buffer empties into the network. The window starts at the last B of the
// first round, so the wait that doc/ni.rst (Write rate) allows is left
// out. Stalls are off in the cores and SRAMs, and no other traffic runs.
class write_rate_test extends mesh_test;
  localparam axi_id_t RateId = axi_id_t'(5);
  localparam int Beats = 16;

  // Sustained rate that doc/ni.rst (Write rate) gives for every pattern, in
  // beats per cycle: a 16-beat write takes 17 flits of the injection port
  localparam real SpecRate = 16.0 / 17.0;

  // Below this share of the specified rate the pattern fails, to allow
  // for a window edge that falls inside a burst
  localparam real Tolerance = 0.97;

  int source;
  int targets[$];
  int writes = 96;

  virtual function void configure();
    txns_per_tile = 0;
    core_stall_permille = 0;
    sram_stall_permille = 0;
    sram_latency = 4;
  endfunction

  // The source in a corner and four targets at least two hops away
  virtual function void prepare();
    void'($value$plusargs("rate_writes=%d", writes));
    source = -1;
    for (int t = 0; t < tiles && source < 0; t++) if (map.tile_alive(t)) source = t;
    for (int t = tiles - 1; t >= 0 && targets.size() < 4; t--)
      if (map.tile_alive(t) && route.hops(source, t) >= 2) targets.push_back(t);
    if (targets.size() < 4) $fatal(1, "write_rate: fewer than four targets two hops away");
    $display("write_rate: tile %0d writes to tiles %0d, %0d, %0d and %0d", source, targets[0],
             targets[1], targets[2], targets[3]);
  endfunction

  // One pattern: writes in turn to the first `count` targets, each to its
  // own 16-beat ranges, reused so that same-key writes stay pending together
  task pattern(int count, output real rate);
    mesh_txn sent[$];
    longint  start;
    longint  first_done;
    int      window_first;
    string   where = (count == 1) ? "to 1 tile" : $sformatf("over %0d tiles in turn", count);
    rate = 0.0;
    for (int i = 0; i < writes; i++) begin
      int      dst = targets[i%count];
      longint  range = longint'((i / count) % 8) * Beats;
      mesh_txn txn = scoreboard.make_write(source, dst, RateId, scoreboard.own_base(source) +
                                           range, Beats);
      directed[source].push_back(txn);
      sent.push_back(txn);
    end
    start = cycle;
    while (scoreboard.open_count() > 0 && cycle < start + 20 * writes * Beats) wait_cycles(1);
    if (scoreboard.open_count() > 0) begin
      $display("write_rate: one AWID %s, %0d writes still open", where, scoreboard.open_count());
      return;
    end

    // Window from the last B of the first round. With four tiles the
    // specified wait runs to that B, because the third and fourth targets'
    // second writes wait for their own first ones.
    first_done = 0;
    for (int i = 0; i < count; i++)
      if (sent[i].done_cycle > first_done) first_done = sent[i].done_cycle;
    window_first = 0;
    while (window_first < writes && sent[window_first].w_cycle < first_done) window_first++;
    if (writes - window_first < 16) begin
      $display("write_rate: one AWID %s, only %0d writes after the first round trip", where,
               writes - window_first);
      return;
    end
    rate = real'((writes - 1 - window_first) * Beats) /
        real'(sent[writes-1].w_cycle - sent[window_first].w_cycle);
    $display("write_rate: one AWID %s, %0d writes of %0d beats, first round over after %0d cycles, then %0d writes at %.3f beats a cycle (%.4f writes a cycle), %.1f %% of the specified %.3f",
             where, writes, Beats, first_done - sent[0].w_cycle, writes - window_first, rate,
             rate / Beats, 100.0 * rate / SpecRate, SpecRate);
  endtask

  // Every pattern runs before any is judged, because a failure ends the run
  virtual task run();
    real rates[3];
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;
    pattern(1, rates[0]);
    pattern(2, rates[1]);
    pattern(4, rates[2]);
    drain();
    foreach (rates[i])
      if (rates[i] < Tolerance * SpecRate)
        fail($sformatf("write_rate: %.3f beats a cycle over %0d tile(s), below %.3f", rates[i],
                       1 << i, Tolerance * SpecRate));
    check();
  endtask
endclass
