// Saturation throughput of the fault-free mesh and of a fault map, in one run

class mesh_test_saturation extends mesh_test;

  string fault_path = "tests/maps/dead3.map";
  int    loads[$] = '{10, 20, 30, 40, 50, 70, 100};
  int    warm_cycles = 1500;
  int    window_cycles = 2500;
  real   required_ratio = 0.7;

  virtual function void configure();
    string text;
    int    value;
    error_permille = 0;
    max_outstanding = 64;
    txns_per_tile = 1 << 30;
    if ($value$plusargs("saturation_map=%s", text)) fault_path = text;
    if ($value$plusargs("window=%d", value)) window_cycles = value;
    if ($value$plusargs("warm=%d", value)) warm_cycles = value;
  endfunction

  virtual task run();
    real figure[2];
    lny_fault_map faulty;

    if (map.fault_count() != 0) fail("the saturation test starts from the fault-free mesh, give no +faults");
    wait_cycles(12);
    bring_up();
    sweep("fault-free", figure[0]);
    drain();

    // The second map's tiles die, and software rebuilds the tables
    faulty = new(rows, cols);
    if (!faulty.load(fault_path)) $fatal(1, "%s", faulty.error_text);
    for (int t = 0; t < tiles; t++)
      for (int p = 0; p < MeshPorts; p++)
        if (faulty.tile_alive(t) && faulty.tile_alive(faulty.neighbour(t, p)) &&
            !faulty.link_alive(t, p))
          fail($sformatf("%s: the saturation test supports dead tiles only", fault_path));
    map = faulty;
    route = new(map, RectCount);
    if (!route.build(adaptive)) $fatal(1, "routing tables: %s", route.error_text);
    route.report();
    map_generation++;
    wait_cycles(2000);
    bring_up();
    sweep(fault_path, figure[1]);
    drain();
    check();

    if (figure[0] <= 0.0) fail("no fault-free saturation throughput measured");
    else begin
      real ratio = figure[1] / figure[0];
      $display("saturation: %s reaches %.1f %% of the fault-free throughput (%.4f against %.4f transactions per tile and cycle), %.0f %% required",
               fault_path, 100.0 * ratio, figure[1], figure[0], 100.0 * required_ratio);
      if (ratio < required_ratio)
        fail($sformatf("saturation throughput ratio %.3f below %.2f", ratio, required_ratio));
    end
  endtask

  // Accepted throughput at every offered load. The saturation throughput is
  // the highest accepted figure, and a sweep that never saturates fails.
  task sweep(string name, output real saturation);
    int  live = map.live_count();
    int  knee = -1;
    saturation = 0.0;
    foreach (loads[i]) begin
      int     start_count;
      longint start_beats;
      real    offered = real'(loads[i]) / 1000.0;
      real    accepted;
      real    beats;
      load_permille = loads[i];
      phase = PhaseTraffic;
      wait_cycles(warm_cycles);
      start_count = scoreboard.completed;
      start_beats = scoreboard.beats_completed;
      wait_cycles(window_cycles);
      accepted = real'(scoreboard.completed - start_count) / real'(window_cycles * live);
      beats = real'(scoreboard.beats_completed - start_beats) / real'(window_cycles * live);
      $display("saturation %s: offered %.3f accepted %.4f transactions (%.3f beats) per tile and cycle",
               name, offered, accepted, beats);
      if (accepted > saturation) saturation = accepted;
      if (knee < 0 && accepted < 0.9 * offered) knee = loads[i];
    end
    if (knee < 0) fail($sformatf("saturation %s: the sweep never saturated", name));
    else
      $display("saturation %s: saturation point at offered %.3f, saturation throughput %.4f",
               name, real'(knee) / 1000.0, saturation);
  endtask

endclass
