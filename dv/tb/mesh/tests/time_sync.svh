// Time-base target: counters within one cycle after sync and after a retrain

class time_sync_test extends time_base_test;
  longint after_sync;
  longint after_retrain;
  int     settle = 2000;

  virtual function void configure();
    txns_per_tile = 30;
    load_permille = 100;
  endfunction

  // +even_phases places the tile clocks 1/64 cycle apart, in an order drawn
  // from the seed, so the cut can find no gap wider than 1/64 cycle
  virtual function void prepare();
    if ($test$plusargs("even_phases")) spread_phases();
    super.prepare();
  endfunction

  function void spread_phases();
    int order[];
    order = new[tiles];
    if (tiles > 64) $fatal(1, "+even_phases takes at most 64 tiles");
    foreach (order[t]) order[t] = t;
    for (int t = tiles - 1; t > 0; t--) begin
      int other = mix(seed + 3, t) % (t + 1);
      int kept = order[t];
      order[t] = order[other];
      order[other] = kept;
    end
    for (int t = 0; t < tiles; t++) clock_phase[t] = (order[t] * Period + 32) / 64;
    $display("time_sync: tile clocks 1/64 cycle apart");
  endfunction

  virtual task setup();
    void'($value$plusargs("window=%d", window));
    sync_with_cut();
  endtask

  // The parent side sends a fresh sync once the retrained link is up, so
  // software starts no flood of its own
  virtual task stimulus();
    int tile;
    int port;
    sample_window(window, "after sync", after_sync);
    retrain_inner_link(tile, port);
    wait_cycles(settle);
    sample_window(window, "after the retrain", after_retrain);
    $display("time_sync: largest difference %0d after sync and %0d after the retrain of %0d %s",
             after_sync, after_retrain, tile, port_name(port));
    done = 1;
  endtask
endclass
