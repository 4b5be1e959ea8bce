// A timed-out old-epoch write and a later same-ID write across a commit

// The source's first link toward the target loses every word from the
// moment the old-epoch write W1 leaves on it, so W1 waits in the replay
// buffer past its timeout. Bank 1 routes around that link. After W1's
// SLVERR the source writes W2 with the same ID to the same address, and W2
// takes the bank 1 path. The link is clean again once W1 is older than
// TIMEOUT and before the old bank is released, so W1 reaches the target NI
// too old and must be dropped there unperformed, and the target's SRAM
// must end with W2's data.
class commit_aged_write_test extends time_base_test;
  localparam reg_addr_t RegStaleRequests = RegNiBase + 14'h009;

  lny_fault_map    alternate_map;
  lny_route_model  alternate;
  int              lead = 1500;
  int              drain;
  int              source;
  int              target;
  int              port;
  longint          first;
  bit              trigger_armed;
  bit              link_corrupted;
  mesh_txn         early;
  mesh_txn         later;

  // Only the test's two writes run
  virtual function void configure();
    txns_per_tile = 0;
    timeout_cycles = 600;
  endfunction

  // The root is the target and the tile farthest from it the source. Bank 1
  // kills the source's first bank 0 hop toward the target.
  virtual function void prepare();
    route_t next;
    super.prepare();
    target = root;
    source = target;
    for (int t = 0; t < tiles; t++)
      if (map.tile_alive(t) && route.hops(t, target) > route.hops(source, target)) source = t;
    next = route.lookup(source, target);
    port = int'(next.primary);

    alternate_map = new(rows, cols);
    foreach (map.dead_tile[t]) alternate_map.dead_tile[t] = 1;
    foreach (map.dead_link[l]) alternate_map.dead_link[l] = 1;
    alternate_map.kill_link(source, port);
    alternate = new(alternate_map, RectCount);
    if (!alternate.build(adaptive)) $fatal(1, "bank 1 tables: %s", alternate.error_text);
    next = alternate.lookup(source, target);
    if (int'(next.primary) == port)
      $fatal(1, "commit_aged_write: bank 1 keeps the %s link of tile %0d", port_name(port),
             source);
    first = scoreboard.own_base(source);
    $display("commit_aged_write: tile %0d writes to tile %0d, bank 0 leaves %s, bank 1 leaves %s",
             source, target, port_name(port), port_name(int'(next.primary)));
  endfunction

  // Both ends rewind while the words are lost, so neither may reach its
  // retry limit. The escape-hop checker follows the turns both banks allow.
  virtual task setup();
    sync_with_cut();
    write_register(source, link_register(port, LinkRetryLimit), 32'd255);
    write_register(map.neighbour(source, port), link_register(port ^ 2, LinkRetryLimit),
                   32'd255);
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      route.turn_mask[t] &= alternate.turn_mask[t];
      write_register(t, RegTurnRequest, reg_data_t'(route.turn_mask[t]));
      write_register(t, RegTurnResponse, reg_data_t'(route.turn_mask[t]));
    end
  endtask

  virtual function void tile_edge(int tile);
    super.tile_edge(tile);
    if (trigger_armed && tile == source && tile_view[source].tx_valid[port] &&
        tile_view[source].tx_flit[port].head && !vc_is_sched(tile_view[source].tx_flit[port].vc)) begin
      corrupt_link[source*MeshPorts+port] = 1;
      link_corrupted = 1;
      trigger_armed = 0;
      $display("cycle %0d: link %0d %s corrupted from time %0d", cycle, source, port_name(port),
               time_of(source));
    end
  endfunction

  task read_stale(output reg_data_t value);
    read_register(target, RegStaleRequests, value);
  endtask

  virtual task stimulus();
    longint unsigned at;
    longint unsigned issued;
    longint unsigned answered;
    reg_data_t       stale_before;
    reg_data_t       stale_after;
    int              writes_before;
    int              writes_after;
    drain = timeout_cycles + 1000;
    read_stale(stale_before);
    writes_before = sram_writes_taken.exists(target) ? sram_writes_taken[target] : 0;
    write_bank(1, alternate);
    at = time_of(root) + longint'(lead);
    start_watch(at, 1'b1);
    arm_commit(at, drain);

    // W1 on the old tables, its first hop lost
    wait_time(source, at - 300);
    trigger_armed = 1;
    issued = time_of(source);
    early = scoreboard.make_write(source, target, axi_id_t'(3), first, 16);
    early.resp = RESP_SLVERR;
    directed[source].push_back(early);
    wait_time(source, at - 5);
    if (!link_corrupted) fail("W1 did not leave the source before the commit");

    // W2 once W1 has ended
    while (!early.write_done && time_of(source) < issued + longint'(3 * timeout_cycles))
      wait_cycles(1);
    answered = time_of(source);
    if (!early.write_done) fail("W1 was not answered within three timeouts");
    $display("cycle %0d: W1 answered at time %0d, %0d after it was handed to the core", cycle,
             answered, answered - issued);
    later = scoreboard.make_write(source, target, axi_id_t'(3), first, 16);
    directed[source].push_back(later);

    // The link clean again before the release
    wait_time(source, issued + longint'(timeout_cycles) + 200);
    wait_time(source, answered + 50);
    if (time_of(source) + 200 > at + longint'(drain))
      fail("the link would be cleaned too close to the release of the old bank");
    corrupt_link.delete(source * MeshPorts + port);
    $display("cycle %0d: link %0d %s clean again at time %0d, the old bank is released at %0d",
             cycle, source, port_name(port), time_of(source), at + longint'(drain));
    check_flips();

    while (!later.write_done && time_of(source) < at + longint'(drain) + 20000) wait_cycles(16);
    if (!later.write_done) fail("W2 was not answered");
    wait_cycles(200);
    read_stale(stale_after);
    writes_after = sram_writes_taken[target];
    $display("commit_aged_write: STALE_REQUESTS at the target +%0d, %0d writes taken by its SRAM",
             stale_after - stale_before, writes_after - writes_before);
    if (stale_after - stale_before != 1)
      fail($sformatf("the target dropped %0d requests for their age, expected W1 only",
                     stale_after - stale_before));
    if (writes_after - writes_before != 1)
      fail($sformatf("the target's SRAM took %0d writes, expected W2 only",
                     writes_after - writes_before));
    done = 1;
  endtask

  // The memory check compares the range with W2's data too. This names
  // the case plainly when it fails.
  virtual function void results();
    int differing = 0;
    if (later == null) return;
    foreach (later.wdata[i]) if (sram.read(target, first + i) != later.wdata[i]) differing++;
    $display("commit_aged_write: %0d of %0d beats at the address differ from W2", differing,
             later.wdata.size());
    if (differing != 0) fail("the target's SRAM does not hold the later write W2");
  endfunction
endclass
