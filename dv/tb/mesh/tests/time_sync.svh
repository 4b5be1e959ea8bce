// Time-base target: counters within one cycle after sync and after a retrain

class time_sync_test extends time_base_test;
  longint after_sync;
  longint after_retrain;
  int     settle = 2000;

  virtual function void configure();
    txns_per_tile = 30;
    load_permille = 100;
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
