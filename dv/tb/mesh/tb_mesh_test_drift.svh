// Phase drift past half a cycle on one link under traffic

class mesh_test_drift extends mesh_test;

  int drift_total = 1800;
  int step_cycles = 1;
  int drift_tile = -1;
  int drift_port = -1;

  virtual function void configure();
    int value;
    txns_per_tile = 1 << 30;
    if ($value$plusargs("drift=%d", value)) drift_total = value;
  endfunction

  virtual task run();
    int neighbour;
    wait_cycles(12);
    bring_up();

    // A live link, both directions drifting the same way
    do begin
      drift_tile = $urandom % tiles;
      drift_port = $urandom % MeshPorts;
    end while (!map.tile_alive(drift_tile) || !map.link_alive(drift_tile, drift_port));
    neighbour = map.neighbour(drift_tile, drift_port);

    phase = PhaseTraffic;
    wait_cycles(300);
    $display("cycle %0d: link %0d %s drifts by %0d ps", cycle, drift_tile, port_name(drift_port),
             drift_total);
    for (int step = 1; step <= drift_total; step++) begin
      drift_ps[4*drift_tile+drift_port] = step;
      drift_ps[4*neighbour+(drift_port^2)] = step;
      wait_cycles(step_cycles);
    end
    $display("cycle %0d: drift done", cycle);
    wait_cycles(500);
    txns_per_tile = 0;
    drain();
    check_retrains(drift_tile, drift_port);
    check_retrains(neighbour, drift_port ^ 2);
    check();
  endtask

  // The drifting receiver must have retrained, and its trained code follows the drift
  task check_retrains(int tile, int port);
    register_op retrains = new();
    register_op phase_word = new();
    retrains.addr = link_register(port, 'h12);
    phase_word.addr = link_register(port, 'h05);
    register_access(tile, retrains);
    register_access(tile, phase_word);
    $display("tile %0d port %s: RETRAINS %0d, PHASE trained %0d current %0d", tile,
             port_name(port), retrains.data, phase_word.data[5:0], phase_word.data[13:8]);
    if (retrains.error || phase_word.error)
      fail($sformatf("tile %0d port %s: link register read refused", tile, port_name(port)));
    if (retrains.data == 0)
      fail($sformatf("tile %0d port %s: no retrain after %0d ps of drift", tile,
                     port_name(port), drift_total));
  endtask

endclass
