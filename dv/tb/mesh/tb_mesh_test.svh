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

  // Every live tile configured over APB
  virtual task bring_up();
    configured = 0;
    bring_up_round++;
    phase = PhaseTrain;
    while (configured < map.live_count()) wait_cycles(1);
    $display("cycle %0d: bring-up done on %0d tiles, traffic starts", cycle, configured);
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
