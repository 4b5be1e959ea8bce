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
  int    past_knee = 0;

  // With +saturation_trace every window also prints its progress, the flits
  // held in the routers per class and the destinations with most requests open
  bit    trace;
  int    trace_step = 250;
  int    open_step = 25;

  // Link counts take one cycle in sample_every outside a trace, because the
  // tile views slow the run by about half when taken in every cycle
  int    sample_every = 4;

  // Window counts from the tile views
  bit     counting;
  longint link_flits[];
  longint escape_flits[];
  longint class_flits[2];
  longint class_escape[2];
  longint eject_requests[];

  // Flits of each class inside each router, counted at its boundary from
  // the empty mesh, and their sum over the window's cycles
  longint held[];
  longint held_sum[];

  // ESCAPE_WAIT of every router from +escape_wait=N, and reservations per
  // VC from +reserve=a,b,..., written with INJECT_SHARED to match
  int     escape_wait = -1;
  int     reserve[$];

  // The step that gave a sweep's figure, for the summary
  string  best_links;
  real    best_escape[2];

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
    if ($value$plusargs("loads=%s", text)) begin
      parse_list(text, loads);
      if (loads.size() == 0) $fatal(1, "+loads=%s names no load", text);
      for (int i = 1; i < loads.size(); i++)
        if (loads[i] <= loads[i-1]) $fatal(1, "+loads=%s must rise", text);
    end
    if ($value$plusargs("escape_wait=%d", value)) begin
      if (value < 0 || value > 255) $fatal(1, "+escape_wait=%0d is not an 8-bit count", value);
      escape_wait = value;
    end
    if ($value$plusargs("reserve=%s", text)) begin
      int total = 0;
      parse_list(text, reserve);
      foreach (reserve[v]) total += reserve[v];
      if (reserve.size() != VcCount || total > BufferFlits)
        $fatal(1, "+reserve=%s needs %0d values adding up to at most %0d", text, VcCount,
               BufferFlits);
      foreach (reserve[v])
        if (v != int'(VcSched) && reserve[v] < 1)
          $fatal(1, "+reserve=%s leaves VC %0d without a reserved flit, which only VC %0d may",
                 text, v, VcSched);
    end
    if ($value$plusargs("past_knee=%d", value)) past_knee = value;
    if ($value$plusargs("saturation_trace=%d", value)) trace = value != 0;
    if ($value$plusargs("sample=%d", value)) sample_every = value > 0 ? value : 1;
  endfunction

  // Flits leaving each router on each mesh port, with their class and VC,
  // and in a trace the flits entering and leaving each router
  virtual function void tile_edge(int tile);
    int slot;
    if (!counting) return;
    for (int p = 0; p < MeshPorts; p++) begin
      flit_t flit;
      if (!tile_view[tile].tx_valid[p]) continue;
      flit = tile_view[tile].tx_flit[p];
      if (vc_is_sched(flit.vc)) continue;
      slot = int'(vc_class(flit.vc));
      link_flits[tile*MeshPorts+p]++;
      class_flits[slot]++;
      if (vc_is_escape(flit.vc)) begin
        escape_flits[tile*MeshPorts+p]++;
        class_escape[slot]++;
      end
      if (trace) held[tile*2+slot]--;
    end
    if (tile_view[tile].eject_valid && !vc_is_sched(tile_view[tile].eject_flit.vc) &&
        vc_class(tile_view[tile].eject_flit.vc) == CLASS_REQ)
      eject_requests[tile]++;
    if (!trace) return;

    for (int p = 0; p < MeshPorts; p++) begin
      if (!tile_view[tile].rx_valid[p] || vc_is_sched(tile_view[tile].rx_flit[p].vc)) continue;
      slot = tile * 2 + int'(vc_class(tile_view[tile].rx_flit[p].vc));
      held[slot]++;
    end
    if (tile_view[tile].inject_valid) begin
      slot = tile * 2 + int'(vc_class(tile_view[tile].inject_flit.vc));
      held[slot]++;
    end
    if (tile_view[tile].eject_valid) begin
      slot = tile * 2 + int'(vc_class(tile_view[tile].eject_flit.vc));
      held[slot]--;
    end
    held_sum[tile*2] += held[tile*2];
    held_sum[tile*2+1] += held[tile*2+1];
  endfunction

  function void clear_counts();
    link_flits = new[tiles * MeshPorts];
    escape_flits = new[tiles * MeshPorts];
    eject_requests = new[tiles];
    held_sum = new[tiles * 2];
    class_flits = '{0, 0};
    class_escape = '{0, 0};
    rate_cycles.delete();
    rate_offered.delete();
    rate_accepted.delete();
  endfunction

  function real share(longint part, longint whole);
    return whole > 0 ? 100.0 * real'(part) / real'(whole) : 0.0;
  endfunction

  // Busiest links of the window in flits per cycle, with their escape share
  function string busiest_links(longint cycles, int count);
    int    order[$];
    string text = "";
    for (int i = 0; i < link_flits.size(); i++) if (link_flits[i] > 0) order.push_back(i);
    order.rsort() with (link_flits[item]);
    for (int i = 0; i < order.size() && i < count; i++)
      text = {text, $sformatf("%s%s %s %.3f (%.0f %%)", i > 0 ? ", " : "",
                              route.tile_name(order[i] / MeshPorts), port_name(order[i] % MeshPorts),
                              real'(link_flits[order[i]]) / real'(cycles),
                              share(escape_flits[order[i]], link_flits[order[i]]))};
    return text;
  endfunction

  // Core cycles with a request waiting on AR or AW, which stays low while
  // the NIs take every request at once
  function real waiting_share();
    longint cycles = 0;
    longint waiting = 0;
    foreach (rate_cycles[t]) cycles += rate_cycles[t];
    foreach (rate_offered[t]) waiting += rate_offered[t];
    return share(waiting, cycles);
  endfunction

  // Router flits per class and the destinations with most requests open
  function void trace_window(string name, longint cycles);
    int    open_at[int];
    int    order[$];
    real   request_mean = 0.0;
    real   response_mean = 0.0;
    int    fullest = 0;
    string text = "";
    for (int t = 0; t < tiles; t++) begin
      request_mean += real'(held_sum[t*2]) / real'(cycles);
      response_mean += real'(held_sum[t*2+1]) / real'(cycles);
      if (held_sum[t*2] + held_sum[t*2+1] > held_sum[fullest*2] + held_sum[fullest*2+1])
        fullest = t;
    end
    $display("saturation %s: routers hold %.1f request and %.1f response flits on average, most at %s (%.1f and %.1f)",
             name, request_mean / map.live_count(), response_mean / map.live_count(),
             route.tile_name(fullest), real'(held_sum[fullest*2]) / real'(cycles),
             real'(held_sum[fullest*2+1]) / real'(cycles));
    for (int y = 0; y < rows; y++) begin
      string line = "";
      for (int x = 0; x < cols; x++) begin
        int t = map.tile_index(x, y);
        if (!map.tile_alive(t)) line = {line, "   --/--"};
        else line = {line, $sformatf(" %3.0f/%3.0f", real'(held_sum[t*2]) / real'(cycles),
                                     real'(held_sum[t*2+1]) / real'(cycles))};
      end
      $display("saturation %s: request/response flits held, row %0d:%s", name, y, line);
    end

    foreach (scoreboard.open[serial]) begin
      int dst = scoreboard.open[serial].dst;
      open_at[dst] = open_at.exists(dst) ? open_at[dst] + 1 : 1;
    end
    foreach (open_at[t]) order.push_back(t);
    order.rsort() with (open_at[item]);
    for (int i = 0; i < order.size() && i < 5; i++)
      text = {text, $sformatf("%s%s %0d (%.3f request flits ejected per cycle)",
                              i > 0 ? ", " : "", route.tile_name(order[i]), open_at[order[i]],
                              real'(eject_requests[order[i]]) / real'(cycles))};
    $display("saturation %s: most open by destination: %s", name, text);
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

  // Comma-separated numbers, such as the offered loads in transactions per
  // thousand cycles
  function void parse_list(string text, ref int values[$]);
    int start = 0;
    values.delete();
    for (int i = 0; i <= text.len(); i++)
      if (i == text.len() || text[i] == ",") begin
        if (i > start) values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
  endfunction

  // Registers that every router gets after each bring-up, before traffic.
  // The drivers serve a test's accesses only in the traffic phase, so it
  // starts at load 0. Lowered reservations go first, so the sum never
  // passes the buffer. The first bring-up has already ended its start wait.
  task program_routers();
    register_op writes[$];
    int         total = 0;
    load_permille = 0;
    phase = PhaseTraffic;
    if (bring_up_round > 1) end_start_wait();
    if (escape_wait < 0 && reserve.size() == 0) return;
    foreach (reserve[v]) total += reserve[v];
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      if (escape_wait >= 0)
        writes.push_back(queue_write(t, RegRouterBase + reg_addr_t'(16'h10),
                                     reg_data_t'(escape_wait)));
      if (reserve.size() == 0) continue;
      writes.push_back(queue_write(t, RegNiBase + reg_addr_t'(2), reg_data_t'(BufferFlits - total)));
      foreach (reserve[v])
        if (reserve[v] <= 2) writes.push_back(queue_write(t, RegRouterBase + reg_addr_t'(v),
                                                          reg_data_t'(reserve[v])));
      foreach (reserve[v])
        if (reserve[v] > 2) writes.push_back(queue_write(t, RegRouterBase + reg_addr_t'(v),
                                                         reg_data_t'(reserve[v])));
    end
    wait_writes(writes);
    if (escape_wait >= 0)
      $display("cycle %0d: ESCAPE_WAIT %0d written in %0d routers", cycle, escape_wait,
               map.live_count());
    if (reserve.size() > 0)
      $display("cycle %0d: reservations %p and INJECT_SHARED %0d written in %0d routers", cycle,
               reserve, BufferFlits - total, map.live_count());
  endtask

  virtual task run();
    real   figure[2];
    string links[2];
    real   escape[2][2];
    lny_fault_map faulty;

    if (map.fault_count() != 0) fail("the saturation test starts from the fault-free mesh, give no +faults");
    wait_cycles(12);
    bring_up();
    program_routers();
    sweep("fault-free", figure[0]);
    links[0] = best_links;
    escape[0] = best_escape;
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
    program_routers();
    sweep(fault_path, figure[1]);
    links[1] = best_links;
    escape[1] = best_escape;
    drain();
    check();

    $display("saturation: busiest links at the fault-free figure, flits per cycle (escape share): %s",
             links[0]);
    $display("saturation: busiest links at the %s figure, flits per cycle (escape share): %s",
             fault_path, links[1]);
    $display("saturation: escape VCs carry %.0f %% of request and %.0f %% of response link flits at the fault-free figure, %.0f %% and %.0f %% at the %s figure",
             escape[0][0], escape[0][1], escape[1][0], escape[1][1], fault_path);
    if (figure[0] <= 0.0 || figure[1] <= 0.0) fail("a sweep measured no saturation throughput");
    else begin
      real ratio = figure[1] / figure[0];
      string where;
      real   bound = map.cut_bound(where);
      int    busiest;
      int    load = route.escape_load(busiest);
      $display("saturation: %s reaches %.1f %% of the fault-free throughput (%.3f against %.3f transactions per cycle), %.0f %% required, %.1f %% allowed by the narrowest cut (%s), busiest escape link %s %s with %0d routes, ESCAPE_WAIT %0d",
               fault_path, 100.0 * ratio, figure[1], figure[0], 100.0 * required_ratio,
               100.0 * bound, where, route.tile_name(busiest / 4), port_name(busiest % 4), load,
               escape_wait < 0 ? 0 : escape_wait);
      if (ratio < required_ratio)
        fail($sformatf("saturation throughput ratio %.3f below %.2f", ratio, required_ratio));
    end
  endtask

  // Loads rise until the accepted throughput falls below the knee fraction
  // of the offered one. The saturation throughput is the highest accepted
  // figure up to that load, for the whole mesh. With +past_knee=N the sweep
  // goes on for N more loads, which leaves the figure unchanged.
  task sweep(string name, output real saturation);
    int live = map.live_count();
    int knee = -1;
    saturation = 0.0;

    // A trace counts the routers' flits from the empty mesh
    if (trace) begin
      held = new[tiles * 2];
      clear_counts();
      counting = 1;
      tile_views = 1;
    end

    foreach (loads[i]) begin
      int     start_count;
      longint start_beats;
      longint start_cycle;
      longint open_sum = 0;
      int     open_samples = 0;
      int     step_done;
      longint sampled = 0;
      real    offered = real'(loads[i]) / 1000.0;
      real    accepted;
      real    beats;
      real    latency;
      load_permille = loads[i];
      phase = PhaseTraffic;
      wait_cycles(warm_cycles);

      start_count = scoreboard.completed;
      start_beats = scoreboard.beats_completed;
      start_cycle = cycle;
      step_done = start_count;
      clear_counts();
      counting = 1;
      rate_window = 1;
      for (int step = 0; step < window_cycles; step++) begin
        tile_views = trace || step % sample_every == 0;
        if (tile_views) sampled++;
        wait_cycles(1);
        if ((step + 1) % open_step == 0) begin
          open_sum += scoreboard.open_count();
          open_samples++;
        end
        if (trace && (step + 1) % trace_step == 0) begin
          $display("saturation %s: offered %.3f, cycle %0d: %0d completed in %0d cycles, %0d open",
                   name, offered, cycle, scoreboard.completed - step_done, trace_step,
                   scoreboard.open_count());
          step_done = scoreboard.completed;
        end
      end
      rate_window = 0;
      if (!trace) begin
        counting = 0;
        tile_views = 0;
      end

      accepted = real'(scoreboard.completed - start_count) / real'(cycle - start_cycle);
      beats = real'(scoreboard.beats_completed - start_beats) / real'(cycle - start_cycle);
      latency = accepted > 0.0 ? real'(open_sum) / real'(open_samples) / accepted : 0.0;
      $display("saturation %s: offered %.3f accepted %.4f per tile, mesh %.3f transactions (%.2f beats) per cycle, %0d open, %.0f cycles per transaction, AR or AW valid in %.1f %% of core cycles, escape VCs carry %.0f %% of request and %.0f %% of response link flits, busiest links %s",
               name, offered, accepted / live, accepted, beats, scoreboard.open_count(), latency,
               waiting_share(), share(class_escape[0], class_flits[0]),
               share(class_escape[1], class_flits[1]), busiest_links(sampled, 3));
      if (trace) trace_window(name, cycle - start_cycle);

      if (knee < 0 && accepted > saturation) begin
        saturation = accepted;
        best_links = busiest_links(sampled, 6);
        best_escape[0] = share(class_escape[0], class_flits[0]);
        best_escape[1] = share(class_escape[1], class_flits[1]);
      end
      if (knee < 0 && accepted < knee_fraction * offered * live) begin
        knee = i;
        $display("saturation %s: saturation point at offered %.3f, saturation throughput %.3f transactions per cycle on %0d tiles",
                 name, offered, saturation, live);
      end
      if (knee >= 0 && i >= knee + past_knee) break;
    end
    counting = 0;
    tile_views = 0;
    if (knee < 0) fail($sformatf("saturation %s: the sweep never saturated", name));
  endtask

endclass
