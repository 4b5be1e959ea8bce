// Saturation throughput of the fault-free mesh and of a fault map, in one run

class mesh_test_saturation extends mesh_test;

  string fault_path = "tests/maps/dead3.map";
  // Past its knee the mesh delivers less and less as the open count climbs
  // to the outstanding limit, so the steps are close where the knee falls
  int    loads[$] = '{10, 15, 18, 21, 25, 30, 35, 40, 50, 70};
  int    warm_cycles = 500;
  int    window_cycles = 1500;
  real   knee_fraction = 0.9;
  real   required_ratio = 0.7;

  // Link loads and progress over the window, with +saturation_trace
  bit    trace;
  int    trace_step = 250;
  longint link_flits[];
  longint escape_flits[];

  virtual function void configure();
    string text;
    int    value;
    error_permille = 0;
    core_stall_permille = 0;
    sram_stall_permille = 0;
    max_outstanding = 32;
    txns_per_tile = 1 << 30;
    if ($value$plusargs("saturation_map=%s", text)) fault_path = text;
    if ($value$plusargs("window=%d", value)) window_cycles = value;
    if ($value$plusargs("warm=%d", value)) warm_cycles = value;
    if ($value$plusargs("loads=%s", text)) parse_loads(text);
    if ($value$plusargs("saturation_trace=%d", value)) trace = value != 0;
    tile_views = trace;
  endfunction

  // Flits leaving each router on each mesh port, and those on an escape VC
  virtual function void tile_edge(int tile);
    if (link_flits.size() == 0) return;
    for (int p = 0; p < MeshPorts; p++) begin
      flit_t flit;
      if (!tile_view[tile].tx_valid[p]) continue;
      flit = tile_view[tile].tx_flit[p];
      link_flits[tile*MeshPorts+p]++;
      if (!vc_is_sched(flit.vc) && flit.vc % VcsPerClass == AdaptiveVcs)
        escape_flits[tile*MeshPorts+p]++;
    end
  endfunction

  // Busiest links of the window in flits per cycle, with their escape share
  function void trace_links(string name, longint cycles);
    int order[$];
    for (int i = 0; i < link_flits.size(); i++) if (link_flits[i] > 0) order.push_back(i);
    order.rsort() with (link_flits[item]);
    for (int i = 0; i < order.size() && i < 6; i++)
      $display("saturation %s: link %s %s carries %.3f flits per cycle, %.0f %% on escape VCs",
               name, route.tile_name(order[i] / MeshPorts), port_name(order[i] % MeshPorts),
               real'(link_flits[order[i]]) / real'(cycles),
               100.0 * real'(escape_flits[order[i]]) / real'(link_flits[order[i]]));
  endfunction

  // Every distinct clock or flight edge costs a pass over the whole mesh, and
  // 64 phases with their link flights run the 8x8 mesh about 25 times slower
  // than the 4x4 one. We draw each tile's phase from four seeded values and
  // give every link one flight. The link latency does not depend on them.
  virtual function void prepare();
    int choices[4];
    int wire_flight = FlightMin + $urandom % (FlightMax - FlightMin + 1);
    foreach (choices[i]) choices[i] = $urandom % Period;
    for (int t = 0; t < tiles; t++) clock_phase[t] = choices[$urandom % 4];
    foreach (flight[i]) flight[i] = wire_flight;
    super.prepare();
  endfunction

  // Offered loads in transactions per thousand cycles, comma separated
  function void parse_loads(string text);
    int start = 0;
    loads.delete();
    for (int i = 0; i <= text.len(); i++)
      if (i == text.len() || text[i] == ",") begin
        if (i > start) loads.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    if (loads.size() == 0) $fatal(1, "+loads=%s names no load", text);
    for (int i = 1; i < loads.size(); i++)
      if (loads[i] <= loads[i-1]) $fatal(1, "+loads=%s must rise", text);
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
        if (faulty.neighbour(t, p) >= 0 && faulty.tile_alive(t) &&
            faulty.tile_alive(faulty.neighbour(t, p)) && !faulty.link_alive(t, p))
          fail($sformatf("%s: the saturation test supports dead tiles only", fault_path));
    map = faulty;
    route = new(map, RectCount);
    if (!route.build(adaptive)) $fatal(1, "routing tables: %s", route.error_text);
    route.report();
    map_generation++;
    wait_cycles(200);
    bring_up();
    sweep(fault_path, figure[1]);
    drain();
    check();

    if (figure[0] <= 0.0 || figure[1] <= 0.0) fail("a sweep measured no saturation throughput");
    else begin
      real ratio = figure[1] / figure[0];
      string where;
      real   bound = map.cut_bound(where);
      int    busiest;
      int    load = route.escape_load(busiest);
      $display("saturation: %s reaches %.1f %% of the fault-free throughput (%.3f against %.3f transactions per cycle), %.0f %% required, %.1f %% allowed by the narrowest cut (%s), busiest escape link %s %s with %0d routes",
               fault_path, 100.0 * ratio, figure[1], figure[0], 100.0 * required_ratio,
               100.0 * bound, where, route.tile_name(busiest / 4), port_name(busiest % 4), load);
      if (ratio < required_ratio)
        fail($sformatf("saturation throughput ratio %.3f below %.2f", ratio, required_ratio));
    end
  endtask

  // Loads rise until the accepted throughput falls below the knee fraction
  // of the offered one. The saturation throughput is the highest accepted
  // figure up to that load, for the whole mesh.
  task sweep(string name, output real saturation);
    int live = map.live_count();
    saturation = 0.0;
    foreach (loads[i]) begin
      int     start_count;
      longint start_beats;
      longint start_cycle;
      real    offered = real'(loads[i]) / 1000.0;
      real    accepted;
      real    beats;
      load_permille = loads[i];
      phase = PhaseTraffic;
      wait_cycles(warm_cycles);
      start_count = scoreboard.completed;
      start_beats = scoreboard.beats_completed;
      start_cycle = cycle;
      if (trace) begin
        link_flits = new[tiles * MeshPorts];
        escape_flits = new[tiles * MeshPorts];
        for (int step = 0; step < window_cycles; step += trace_step) begin
          int done = scoreboard.completed;
          wait_cycles(trace_step);
          $display("saturation %s: offered %.3f, cycle %0d: %0d completed in %0d cycles, %0d open",
                   name, offered, cycle, scoreboard.completed - done, trace_step,
                   scoreboard.open_count());
        end
        trace_links(name, cycle - start_cycle);
        link_flits.delete();
      end else wait_cycles(window_cycles);
      accepted = real'(scoreboard.completed - start_count) / real'(cycle - start_cycle);
      beats = real'(scoreboard.beats_completed - start_beats) / real'(cycle - start_cycle);
      $display("saturation %s: offered %.3f accepted %.4f per tile, mesh %.3f transactions (%.2f beats) per cycle, %0d open",
               name, offered, accepted / live, accepted, beats, scoreboard.open_count());
      if (accepted > saturation) saturation = accepted;
      if (accepted < knee_fraction * offered * live) begin
        $display("saturation %s: saturation point at offered %.3f, saturation throughput %.3f transactions per cycle on %0d tiles",
                 name, offered, saturation, live);
        return;
      end
    end
    fail($sformatf("saturation %s: the sweep never saturated", name));
  endtask

endclass
