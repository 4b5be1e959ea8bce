// Base mesh test: bring-up, traffic, drain and checks

class mesh_test;

  // Set to get tile_edge calls 1 ps after every rising edge of a live tile,
  // from the clock model or, after the tile view is taken, from tb_mesh
  bit tile_edges;
  bit tile_views;

  virtual function void tile_edge(int tile);
  endfunction

  // Settings, before the plusarg overrides
  virtual function void configure();
  endfunction

  // Once the map and the clocks are known, before the tiles leave reset
  virtual function void prepare();
  endfunction

  virtual task run();
    wait_cycles(12);
    bring_up();
    traffic();
    drain();
    check();
  endtask

  // Fence after a tile reset. The neighbours drop packets toward the reset
  // tile while the mask bits of their links toward it are set, and software
  // clears them fence_cycles after the tile's bring-up has ended (the drain
  // interval unless the test or +fence sets it). Every tile then issues
  // fence_txns more requests, which must all succeed.
  int fence_cycles = -1;
  int fence_txns = 20;
  bit masks_cleared;

  function bit fence_pending();
    return reset_tile >= 0 && !masks_cleared;
  endfunction

  // A register write handed to a tile's APB driver, for the caller to wait on
  function register_op queue_write(int tile, reg_addr_t addr, reg_data_t data);
    register_op operation = new();
    operation.write = 1'b1;
    operation.addr = addr;
    operation.data = data;
    register_ops[tile].push_back(operation);
    return operation;
  endfunction

  task wait_writes(register_op writes[$]);
    foreach (writes[i]) begin
      while (!writes[i].done) wait_cycles(1);
      if (writes[i].error)
        fail($sformatf("write of %h to %h answered with an error", writes[i].data,
                       writes[i].addr));
    end
  endtask

  task unfence();
    register_op writes[$];
    longint     ready;
    if (reset_tile < 0) return;
    void'($value$plusargs("fence=%d", fence_cycles));
    while (!tile_in_reset.exists(reset_tile)) wait_cycles(1);
    while (tile_in_reset.exists(reset_tile)) wait_cycles(1);
    ready = cycle;

    // A commit may have lengthened the drain interval since bring-up
    if (fence_cycles < 0) fence_cycles = drain_interval();
    wait_cycles(fence_cycles);

    // CONTROL = enable | clear mask, on the link that faces the reset tile
    for (int port = 0; port < MeshPorts; port++) begin
      int next = map.neighbour(reset_tile, port);
      if (next < 0 || !map.tile_alive(next) || !map.link_alive(reset_tile, port)) continue;
      writes.push_back(queue_write(next, link_register(port ^ 2, 0), 32'h5));
    end
    wait_writes(writes);

    disturbed.delete(reset_tile);
    masks_cleared = 1;
    if (txns_per_tile < (1 << 30)) txns_per_tile += fence_txns;
    $display("cycle %0d: masks toward tile %0d cleared on %0d neighbours, %0d cycles after its bring-up",
             cycle, reset_tile, writes.size(), cycle - ready);
  endtask

  // Every live tile configured over APB
  virtual task bring_up();
    configured = 0;
    bring_up_round++;
    phase = PhaseTrain;
    while (configured < map.live_count()) wait_cycles(1);
    $display("cycle %0d: bring-up done on %0d tiles, traffic starts", cycle, configured);

    // The drivers serve register accesses only in the traffic phase, so the
    // cores are held at load 0 meanwhile
    if (bring_up_round == 1 && !$test$plusargs("full_start_wait")) begin
      int load = load_permille;
      load_permille = 0;
      phase = PhaseTraffic;
      end_start_wait();
      phase = PhaseTrain;
      load_permille = load;
    end
  endtask

  // The NIs take no AR or AW for TIMEOUT cycles after their time becomes
  // valid. After the first bring-up of the whole mesh no earlier
  // incarnation has requests in flight, so we shorten the wait as software
  // may (doc/integration.rst): TIMEOUT 65 until HOLD shows the wait over
  // (bit 5) in every NI, then the bench's TIMEOUT again. +full_start_wait
  // keeps the whole wait.
  localparam reg_addr_t RegTimeout = RegNiBase + 14'h000;
  localparam reg_addr_t RegHold = RegNiBase + 14'h004;
  localparam int HoldStartWait = 5;

  task end_start_wait();
    longint start = cycle;
    int     waiting;
    set_timeout(65);
    do begin
      wait_cycles(20);
      start_waits(waiting);
    end while (waiting > 0 && cycle - start < 5000);
    if (waiting > 0) fail($sformatf("%0d NIs still in their start wait at TIMEOUT 65", waiting));
    set_timeout(timeout_cycles);
    wait_cycles(4);
    start_waits(waiting);
    $display("cycle %0d: start wait over in every NI, %0d waiting again at TIMEOUT %0d", cycle,
             waiting, timeout_cycles);
    while (waiting > 0) begin
      wait_cycles(500);
      start_waits(waiting);
    end
  endtask

  task set_timeout(int value);
    register_op writes[$];
    for (int t = 0; t < tiles; t++)
      if (map.tile_alive(t)) writes.push_back(queue_write(t, RegTimeout, reg_data_t'(value)));
    wait_writes(writes);
  endtask

  // NIs whose HOLD shows the start wait
  task start_waits(output int waiting);
    register_op reads[$];
    waiting = 0;
    for (int t = 0; t < tiles; t++) begin
      register_op operation = new();
      if (!map.tile_alive(t)) continue;
      operation.addr = RegHold;
      register_ops[t].push_back(operation);
      reads.push_back(operation);
    end
    foreach (reads[i]) begin
      while (!reads[i].done) wait_cycles(1);
      if (reads[i].error) fail("a read of HOLD answered with an error");
      if (reads[i].data[HoldStartWait]) waiting++;
    end
  endtask

  // Until every live core has issued its share
  virtual task traffic();
    phase = PhaseTraffic;
    forever begin
      bit done = 1;
      wait_cycles(1);
      for (int t = 0; t < tiles; t++)
        if (map.tile_alive(t) && scoreboard.issued[t] < txns_per_tile) done = 0;
      if (reset_tile >= 0 && tile_in_reset.exists(reset_tile)) done = 0;
      if (fence_pending()) done = 0;
      if (done) break;
    end
    $display("cycle %0d: every tile has issued its requests, draining", cycle);
  endtask

  virtual task drain();
    longint drain_start = cycle;
    phase = PhaseDrain;
    while (scoreboard.open_count() > 0 && cycle - drain_start < 2 * timeout_cycles + 10000)
      wait_cycles(1);
    if (scoreboard.open_count() > 0) begin
      scoreboard.show_open(10);
      fail($sformatf("%0d transactions never answered", scoreboard.open_count()));
    end
    wait_cycles(50);
  endtask

  virtual task check();
    phase = PhaseCheck;
    scoreboard.check_memory();
    scoreboard.report();
    if (hop_check) hops.report();
    $display("cycles %0d, bit flips %0d, stuck wires %0d", cycle, flips, stuck_wires);
  endtask

endclass
