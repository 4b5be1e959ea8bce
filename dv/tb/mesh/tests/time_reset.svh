// Core reset of one tile while a sync flood crosses the mesh

class time_reset_test extends time_base_test;
  int settle = 3000;

  virtual function void configure();
    txns_per_tile = 30;
    load_permille = 100;
    timeout_cycles = 6000;
    reset_by_test = 1;
  endfunction

  // A live tile two hops from the root, which the flood has not reached
  // when the reset starts
  virtual function void prepare();
    super.prepare();
    reset_tile = -1;
    for (int t = 0; t < tiles && reset_tile < 0; t++)
      if (map.tile_alive(t) && time_model.distance[t] == 2) reset_tile = t;
    if (reset_tile < 0) $fatal(1, "time_reset: no live tile two hops from the root");
  endfunction

  virtual task stimulus();
    longint    seen_largest;
    reg_data_t status;
    excluded[reset_tile] = 1;
    write_register(root, RegTimeRoot, 32'h1);
    $display("cycle %0d: tile %0d reset in mid-flood", cycle, reset_tile);
    reset_now = 1;

    // On a large mesh the reset tile can be up and configured again before
    // every other tile has been polled, so we see the reset start first
    while (!tile_in_reset.exists(reset_tile)) wait_cycles(1);
    wait_generation("with one tile in reset");
    while (tile_in_reset.exists(reset_tile)) wait_cycles(16);

    // The neighbours send fresh syncs once the links have trained again
    wait_cycles(settle);
    excluded.delete(reset_tile);
    read_register(reset_tile, RegTimeStatus, status);
    if (!status[TimeStatusValid])
      fail($sformatf("tile %0d has no time %0d cycles after its reset, STATUS %h", reset_tile,
                     settle, status));
    sample_window(window, "after the tile reset", seen_largest);

    // Traffic goes on until the masks are cleared and the requests that
    // follow have been issued
    while (fence_pending()) wait_cycles(16);
    done = 1;
  endtask
endclass
