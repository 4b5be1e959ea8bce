// Phase drift past half a cycle on one link under traffic

class mesh_test_drift extends mesh_test;

  // The monitor retrains once the code has moved more than this many steps
  localparam int DriftLimit = 32;

  int drift_total = 1800;
  int step_cycles = 1;
  int drift_tile = -1;
  int drift_port = -1;
  int neighbour = -1;
  int end_tile[2];
  int end_port[2];
  int first_code[2];
  int model_moved[2];
  int last_code[2];
  longint reach_cycle[2];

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
    end_tile = '{drift_tile, neighbour};
    end_port = '{drift_port, drift_port ^ 2};

    // One retrain per end is what the checks below expect
    if (drift_steps(drift_tile, drift_port) > 2 * DriftLimit ||
        drift_steps(neighbour, drift_port ^ 2) > 2 * DriftLimit)
      fail($sformatf("+drift=%0d moves a code past a second retrain, which is not checked",
                     drift_total));
    if (drift_steps(drift_tile, drift_port) <= DriftLimit &&
        drift_steps(neighbour, drift_port ^ 2) <= DriftLimit)
      fail($sformatf("+drift=%0d moves neither code past half a cycle", drift_total));

    phase = PhaseTraffic;

    // The monitor counts from the code each end trained on, which can sit a
    // step from the model's code when the phase lies on a step boundary
    for (int side = 0; side < 2; side++) begin
      read_trained_code(end_tile[side], end_port[side], first_code[side]);
      last_code[side] = first_code[side];
      model_moved[side] = 0;
      reach_cycle[side] = -1;
    end
    wait_cycles(300);
    $display("cycle %0d: link %0d %s drifts by %0d ps", cycle, drift_tile, port_name(drift_port),
             drift_total);
    for (int step = 1; step <= drift_total; step++) begin
      drift_ps[4*drift_tile+drift_port] = step;
      drift_ps[4*neighbour+(drift_port^2)] = step;
      wait_cycles(step_cycles);
      follow_codes();
    end
    $display("cycle %0d: drift done, model codes %0d steps on in cycles %0d and %0d", cycle,
             DriftLimit + 1, reach_cycle[0], reach_cycle[1]);
    wait_cycles(500);
    txns_per_tile = 0;
    drain();
    check_retrains();
    check();
  endtask

  // Model codes since training. Only the end whose code first moves past
  // half a cycle is flagged by its own monitor. The other end follows on
  // the training messages, when its code may have moved one step less.
  task follow_codes();
    for (int side = 0; side < 2; side++) begin
      int code = int'(phase_code(end_tile[side], end_port[side]));
      int difference = (code - last_code[side] + 64) % 64;
      if (difference >= 32) difference -= 64;
      model_moved[side] += difference;
      last_code[side] = code;
      if (reach_cycle[side] < 0 && model_moved[side] > DriftLimit) reach_cycle[side] = cycle;
    end
  endtask

  function automatic bit leads(int side);
    if (reach_cycle[side] < 0) return 0;
    return reach_cycle[1-side] < 0 || reach_cycle[side] <= reach_cycle[1-side];
  endfunction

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

  // Each end must have made one keep retrain just past half a cycle of
  // drift, without a link-down, and be up again
  task check_retrains();
    register_op retrains[2];
    register_op phase_word[2];
    register_op status[2];
    int moved[2];

    // Both ends are read and printed before either is judged
    for (int side = 0; side < 2; side++) begin
      retrains[side] = new();
      phase_word[side] = new();
      status[side] = new();
      retrains[side].addr = link_register(end_port[side], 'h12);
      phase_word[side].addr = link_register(end_port[side], 'h05);
      status[side].addr = link_register(end_port[side], 'h03);
      register_access(end_tile[side], retrains[side]);
      register_access(end_tile[side], phase_word[side]);
      register_access(end_tile[side], status[side]);
      moved[side] = (int'(phase_word[side].data[5:0]) - first_code[side] + 64) % 64;
      $display("tile %0d %s: RETRAINS %0d, PHASE %0d (%0d before drift) now %0d, STATUS %h, %0s",
               end_tile[side], port_name(end_port[side]), retrains[side].data,
               phase_word[side].data[5:0], first_code[side], phase_word[side].data[13:8],
               status[side].data, leads(side) ? "leads" : "follows");
    end

    for (int side = 0; side < 2; side++) begin
      int tile = end_tile[side];
      int port = end_port[side];
      int least = leads(side) ? DriftLimit + 1 : DriftLimit;
      if (retrains[side].error || phase_word[side].error || status[side].error)
        fail($sformatf("tile %0d port %s: link register read refused", tile, port_name(port)));
      if (retrains[side].data != 1)
        fail($sformatf("tile %0d port %s: %0d retrains after %0d ps of drift, expected 1", tile,
                       port_name(port), retrains[side].data, drift_total));
      if (status[side].data[3])
        fail($sformatf("tile %0d port %s: the link went down during the drift", tile,
                       port_name(port)));
      if (!status[side].data[0] || !status[side].data[11])
        fail($sformatf("tile %0d port %s: not up after a keep retrain, STATUS %h", tile,
                       port_name(port), status[side].data));
      if (moved[side] < least || moved[side] > DriftLimit + 1)
        fail($sformatf("tile %0d port %s: retrained after the code moved %0d steps, expected %0s",
                       tile, port_name(port), moved[side],
                       leads(side) ? $sformatf("%0d", DriftLimit + 1) :
                                     $sformatf("%0d or %0d", DriftLimit, DriftLimit + 1)));
    end
  endtask

endclass
