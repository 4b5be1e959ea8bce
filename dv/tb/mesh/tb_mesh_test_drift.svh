// Phase drift past half a cycle on one link under traffic

class mesh_test_drift extends mesh_test;

  // The monitor retrains once the code has moved more than this many steps
  localparam int DriftLimit = 32;

  int drift_total = 1800;
  int step_cycles = 1;
  int drift_tile = -1;
  int drift_port = -1;
  int neighbour = -1;
  int first_code[2];

  virtual function void configure();
    int value;
    txns_per_tile = 1 << 30;
    if ($value$plusargs("drift=%d", value)) drift_total = value;
  endfunction

  virtual task run();
    wait_cycles(12);
    bring_up();

    // A live link, both directions drifting the same way
    do begin
      drift_tile = $urandom % tiles;
      drift_port = $urandom % MeshPorts;
    end while (!map.tile_alive(drift_tile) || !map.link_alive(drift_tile, drift_port));
    neighbour = map.neighbour(drift_tile, drift_port);

    // One retrain per end is what the checks below expect
    if (drift_steps(drift_tile, drift_port) > 2 * DriftLimit ||
        drift_steps(neighbour, drift_port ^ 2) > 2 * DriftLimit)
      fail($sformatf("+drift=%0d moves a code past a second retrain, which is not checked",
                     drift_total));

    phase = PhaseTraffic;

    // The monitor counts from the code each end trained on, which can sit a
    // step from the model's code when the phase lies on a step boundary
    read_trained_code(drift_tile, drift_port, first_code[0]);
    read_trained_code(neighbour, drift_port ^ 2, first_code[1]);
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
    check_retrains(drift_tile, drift_port, first_code[0]);
    check_retrains(neighbour, drift_port ^ 2, first_code[1]);
    check();
  endtask

  // Code steps of the model over the whole drift, not wrapped
  function automatic int drift_steps(int tile, int port);
    int next = map.neighbour(tile, port);
    int start = (clock_phase[next] + flight[4*tile+port] - clock_phase[tile] + 2 * Period) % Period;
    return (64 * (start + drift_total)) / Period - (64 * start) / Period;
  endfunction

  task read_trained_code(int tile, int port, output int code);
    register_op phase_word = new();
    phase_word.addr = link_register(port, 'h05);
    register_access(tile, phase_word);
    if (phase_word.error)
      fail($sformatf("tile %0d port %s: PHASE read refused", tile, port_name(port)));
    code = int'(phase_word.data[5:0]);
  endtask

  // Each end must have made a keep retrain just past half a cycle of drift,
  // without a link-down, and be up again
  task check_retrains(int tile, int port, int code_before);
    register_op retrains = new();
    register_op phase_word = new();
    register_op status = new();
    int moved;
    retrains.addr = link_register(port, 'h12);
    phase_word.addr = link_register(port, 'h05);
    status.addr = link_register(port, 'h03);
    register_access(tile, retrains);
    register_access(tile, phase_word);
    register_access(tile, status);
    moved = (int'(phase_word.data[5:0]) - code_before + 64) % 64;
    $display("tile %0d port %s: RETRAINS %0d, PHASE trained %0d (%0d before drift) current %0d, STATUS %h",
             tile, port_name(port), retrains.data, phase_word.data[5:0], code_before,
             phase_word.data[13:8], status.data);
    if (retrains.error || phase_word.error || status.error)
      fail($sformatf("tile %0d port %s: link register read refused", tile, port_name(port)));
    if (retrains.data == 0)
      fail($sformatf("tile %0d port %s: no retrain after %0d ps of drift", tile,
                     port_name(port), drift_total));
    if (status.data[3])
      fail($sformatf("tile %0d port %s: the link went down during the drift", tile,
                     port_name(port)));
    if (!status.data[0] || !status.data[11])
      fail($sformatf("tile %0d port %s: not up after a keep retrain, STATUS %h", tile,
                     port_name(port), status.data));
    if (moved <= DriftLimit || moved > DriftLimit + 2)
      fail($sformatf("tile %0d port %s: retrained after the code moved %0d steps, expected %0d",
                     tile, port_name(port), moved, DriftLimit + 1));
    if (drift_steps(tile, port) <= DriftLimit)
      fail($sformatf("tile %0d port %s: %0d ps of drift stay within half a cycle", tile,
                     port_name(port), drift_total));
  endtask

endclass
