// Sync, counter sampling, commit and retrain steps of the time-base tests

virtual class time_base_test extends timed_test;
  int          root;
  int          sync_limit = 20000;
  int          window = 1000;
  bit          sampling;
  longint      largest;
  longint      samples;
  int          model_misses;
  bit          excluded  [int];

  // Epoch flips and injected heads, watched at every tile edge
  bit          watch_commit;
  bit          quiet_commit;
  longint unsigned commit_at;
  bit          new_epoch;
  logic        last_epoch[int];
  longint      flip_time [int];
  int          straddles;
  int          epoch_errors;
  longint      head_time [int];

  virtual function void prepare();
    setup_model();
  endfunction

  function void setup_model();
    int skew = 0;
    time_model = new(tiles, Period);
    root = centre_tile();
    if (!map.tile_alive(root)) root = first_live();
    time_model.root = root;
    for (int t = 0; t < tiles; t++)
      time_model.clock_edge[t] = (clock_phase[t] + 1 + Period / 2) % Period;
    for (int t = 0; t < tiles; t++)
      for (int port = 0; port < MeshPorts; port++) begin
        int next = map.neighbour(t, port);
        int difference;
        if (next < 0 || !map.link_alive(t, port)) continue;
        difference = flight[t*MeshPorts+port] - flight[next*MeshPorts+(port^2)];
        if (difference < 0) difference = -difference;
        if (difference > skew) skew = difference;
      end
    time_model.hop_error = (Period + 127) / 128 + (skew + 1) / 2;
    measure_distances();
    $display("time model: root %0d, flight asymmetry up to %0d ps, phase error below %0d ps a hop",
             root, skew, time_model.hop_error);
  endfunction

  // Hops from the root over live links
  function void measure_distances();
    int queue[$];
    foreach (time_model.distance[t]) time_model.distance[t] = -1;
    time_model.distance[root] = 0;
    queue.push_back(root);
    while (queue.size() > 0) begin
      int here = queue.pop_front();
      for (int port = 0; port < MeshPorts; port++) begin
        int next = map.neighbour(here, port);
        if (next < 0 || !map.link_alive(here, port) || time_model.distance[next] >= 0) continue;
        time_model.distance[next] = time_model.distance[here] + 1;
        queue.push_back(next);
      end
    end
  endfunction

  // Wait until every live tile has a valid time of the root's generation
  task wait_generation(string why);
    reg_data_t status;
    reg_data_t root_status;
    int        waited;
    read_register(root, RegTimeStatus, root_status);
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t) || excluded.exists(t)) continue;
      waited = 0;
      do begin
        read_register(t, RegTimeStatus, status);
        waited += 8;
      end while ((!status[TimeStatusValid] || status[23:16] != root_status[23:16]) &&
                 waited < sync_limit);
      if (!status[TimeStatusValid] || status[23:16] != root_status[23:16])
        fail($sformatf("tile %0d: STATUS %h %s, the root is at generation %0d", t, status, why,
                       root_status[23:16]));
    end
    $display("cycle %0d: generation %0d on every live tile %s", cycle, root_status[23:16], why);
  endtask

  // Bring-up software: make the root, read every phase, put the cut in the
  // middle of the widest gap around the circle, and flood again
  task sync_with_cut();
    int phases[$];
    int widest = -1;
    int cut = 128;
    write_register(root, RegTimeRoot, 32'h1);
    wait_generation("after the first flood");
    for (int t = 0; t < tiles; t++) begin
      reg_data_t value;
      if (!map.tile_alive(t) || excluded.exists(t)) continue;
      read_register(t, RegTimePhase, value);
      phases.push_back(int'(value[7:0]));
    end
    phases.sort();
    foreach (phases[i]) begin
      int next = (i + 1 < phases.size()) ? phases[i+1] : phases[0] + 256;
      if (next - phases[i] > widest) begin
        widest = next - phases[i];
        cut = (phases[i] + widest / 2) % 256;
      end
    end
    if (cut == 0) cut = 256;
    write_register(root, RegTimeCut, reg_data_t'(cut));
    time_model.cut = cut;
    write_register(root, RegTimeCommand, TimeCommandFlood);
    wait_generation("after placing the cut");
    check_phases();
    $display("cycle %0d: cut at %0d/256 in a gap of %0d/256, %0d tiles near it", cycle, cut, widest,
             near_count());
  endtask

  // PHASE of every router against the window rule, where the model is sure
  task check_phases();
    for (int t = 0; t < tiles; t++) begin
      reg_data_t value;
      int        wanted;
      int        seen;
      int        tolerance;
      if (!map.tile_alive(t) || excluded.exists(t) || time_model.near_cut(t)) continue;
      read_register(t, RegTimePhase, value);
      seen = int'(signed'(value));
      wanted = (time_model.phase(t) * 256) / Period;
      tolerance = 2 + (time_model.hop_error * time_model.distance[t] * 256) / Period;
      if (seen - wanted > tolerance || wanted - seen > tolerance)
        fail($sformatf("tile %0d: PHASE %0d/256, the model says %0d/256 (%0d hops from the root)",
                       t, seen, wanted, time_model.distance[t]));
    end
  endtask

  function int near_count();
    int count = 0;
    for (int t = 0; t < tiles; t++) if (map.tile_alive(t) && time_model.near_cut(t)) count++;
    return count;
  endfunction

  // Every live counter 1 ps after an edge of edge_tile. A view holds the
  // counter as it was 1 ps after its own tile's last edge, so the model is
  // asked for the instant just before this call. A tile whose edge falls in
  // the same picosecond as edge_tile's has its view taken in the same
  // instant as this call, in either order, so it sits this sample out.
  function void sample_counters(int edge_tile);
    logic   [63:0] low = '1;
    logic   [63:0] high = '0;
    bit            any = 0;
    longint        at_time = longint'($time) - 1;
    bit            root_racy = root != edge_tile &&
        time_model.clock_edge[root] == time_model.clock_edge[edge_tile];
    for (int t = 0; t < tiles; t++) begin
      logic [63:0] value;
      if (!map.tile_alive(t) || excluded.exists(t) || tile_in_reset.exists(t)) continue;
      if (t != edge_tile && time_model.clock_edge[t] == time_model.clock_edge[edge_tile]) continue;
      if (!tile_view[t].time_valid) begin
        fail($sformatf("tile %0d has no valid time while the counters are sampled", t));
        continue;
      end
      value = tile_view[t].time_value;
      if (value < low) low = value;
      if (value > high) high = value;
      any = 1;
      if (t != root && !root_racy && !time_model.near_cut(t)) begin
        longint seen = longint'(value - tile_view[root].time_value);
        longint wanted = time_model.expected_difference(t, root, at_time);
        if (seen != wanted) begin
          model_misses++;
          if (model_misses <= 10)
            fail($sformatf("tile %0d counter is %0d from the root's, the model says %0d", t, seen,
                           wanted));
        end
      end
    end
    if (!any) return;
    samples++;
    if (longint'(high - low) > largest) largest = longint'(high - low);
  endfunction

  // Sample at every live tile's edges for a window of cycles
  task sample_window(int cycles, string label, output longint seen_largest);
    largest = 0;
    samples = 0;
    sampling = 1;
    wait_cycles(cycles);
    sampling = 0;
    seen_largest = largest;
    $display("time sync %s: largest counter difference %0d over %0d samples in %0d cycles", label,
             largest, samples, cycles);
    if (largest > 1)
      fail($sformatf("counters differed by %0d cycles %s, the target is one", largest, label));
  endtask

  virtual function void tile_edge(int tile);
    if (sampling) sample_counters(tile);
    if (watch_commit) watch_tile(tile);
  endfunction

  // The first cycle with the new epoch must be the one whose time is T.
  // A head shown on the injection port in cycle t was chosen in cycle
  // t - 1 and carries the epoch that the NI registered in cycle t - 2.
  // A request carries the epoch of its AR or AW handshake instead, which
  // comes before its injection, so after T it may still carry the old
  // epoch, but never the new one before.
  function void watch_tile(int tile);
    longint unsigned now = tile_view[tile].time_value;
    if (last_epoch.exists(tile) && tile_view[tile].epoch !== last_epoch[tile] &&
        !flip_time.exists(tile))
      flip_time[tile] = longint'(now);
    last_epoch[tile] = tile_view[tile].epoch;

    if (tile_view[tile].inject_valid && !vc_is_sched(tile_view[tile].inject_flit.vc)) begin
      flit_t flit = tile_view[tile].inject_flit;
      int    key = tile * 8 + int'(flit.vc);
      if (flit.head && !head_time.exists(key)) begin
        head_t head = unpack_head(flit.data);
        bit    wanted = (now - 2 >= commit_at) ? new_epoch : !new_epoch;
        bit    decided = head.base.kind == KIND_READ_REQ || head.base.kind == KIND_WRITE_REQ ||
                         head.base.kind == KIND_ATOMIC_REQ;
        if (head.base.epoch != wanted && !(decided && head.base.epoch == !new_epoch)) begin
          epoch_errors++;
          if (epoch_errors <= 10)
            fail($sformatf("tile %0d injected a %s head of epoch %0d at time %0d, commit at %0d",
                           tile, head.base.kind.name(), head.base.epoch, now, commit_at));
        end
        if (!flit.tail) head_time[key] = longint'(now);
      end else if (flit.tail && head_time.exists(key)) begin
        if (head_time[key] < longint'(commit_at) && now >= commit_at) straddles++;
        head_time.delete(key);
      end
    end
  endfunction

  function void start_watch(longint unsigned at, bit epoch_after);
    commit_at = at;
    new_epoch = epoch_after;
    flip_time.delete();
    last_epoch.delete();
    watch_commit = 1;
  endfunction

  // Every router flips in the cycle whose time is T
  function void check_flips();
    int flipped = 0;
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t) || excluded.exists(t)) continue;
      if (!flip_time.exists(t)) begin
        fail($sformatf("tile %0d never flipped its epoch for the commit at %0d", t, commit_at));
        continue;
      end
      flipped++;
      if (flip_time[t] != longint'(commit_at))
        fail($sformatf("tile %0d flipped its epoch at time %0d, the commit time is %0d", t,
                       flip_time[t], commit_at));
    end
    $display("commit: %0d routers flipped their epoch at time %0d", flipped, commit_at);
  endfunction

  // Keep retrain of a link between two inner tiles away from the root
  task retrain_inner_link(output int tile, output int port);
    reg_data_t status;
    int        polls = 0;
    tile = -1;
    port = int'(PORT_E);
    for (int t = 0; t < tiles && tile < 0; t++) begin
      int x = map.tile_x(t);
      int y = map.tile_y(t);
      if (x == 0 || y == 0 || y == rows - 1 || x >= cols - 2) continue;
      if (t == root || map.neighbour(t, port) == root || !map.link_alive(t, port)) continue;
      tile = t;
    end
    if (tile < 0) begin
      for (int t = 0; t < tiles && tile < 0; t++)
        if (map.link_alive(t, port)) tile = t;
      $display("no inner link away from the root, retraining %0d %s instead", tile,
               port_name(port));
    end
    $display("cycle %0d: retrain of link %0d %s forced", cycle, tile, port_name(port));
    write_register(tile, link_register(port, 0), 32'h3);
    do begin
      wait_cycles(16);
      read_register(tile, link_register(port, 3), status);
      polls += 16;
    end while (!(status[0] && !status[1]) && polls < 40000);
    if (!(status[0] && !status[1]))
      fail($sformatf("link %0d %s not up after the forced retrain", tile, port_name(port)));
  endtask

  // Tables of one bank on every live tile: its turn masks, its own table,
  // then its neighbours'
  task write_bank(int bank, lny_route_model model);
    for (int tile = 0; tile < tiles; tile++) begin
      if (!map.tile_alive(tile)) continue;
      post_write(tile, bank ? RegTurnRequestBank1 : RegTurnRequest, reg_data_t'(model.turn_mask[tile]));
      post_write(tile, bank ? RegTurnResponseBank1 : RegTurnResponse,
                 reg_data_t'(model.turn_mask[tile]));
      for (int table_index = 0; table_index < 5; table_index++) begin
        int owner = (table_index == 4) ? tile : map.neighbour(tile, table_index);
        if (owner < 0 || !map.tile_alive(owner)) continue;
        for (int entry = 0; entry < RectCount; entry++) begin
          if (entry < model.rect_count[owner]) begin
            post_write(tile, table_register(bank, table_index, entry, 0),
                       model.entry_word(owner, entry, 0));
            post_write(tile, table_register(bank, table_index, entry, 1),
                       model.entry_word(owner, entry, 1));
          end else begin
            post_write(tile, table_register(bank, table_index, entry, 1), 32'h0);
          end
        end
      end
    end
    wait_posted();
  endtask

  function reg_addr_t table_register(int bank, int table_index, int entry, int word);
    return RegTableBase + reg_addr_t'(((bank * 5 + table_index) * RectCount + entry) * 2 + word);
  endfunction

  // Arm every live router with one commit time and drain interval
  task arm_commit(longint unsigned at, int drain);
    drain_cycles = drain;
    for (int tile = 0; tile < tiles; tile++) begin
      if (!map.tile_alive(tile) || excluded.exists(tile)) continue;
      post_write(tile, RegCommitDrain, reg_data_t'(drain));
      post_write(tile, RegCommitLow, at[31:0]);
      post_write(tile, RegCommitHigh, at[63:32]);
      post_write(tile, RegCommitArm, 32'h1);
    end
    wait_posted();
    $display("cycle %0d: every router armed for a commit at time %0d, drain %0d", cycle, at,
             drain);
  endtask

  // Wait until a tile's own time reaches a value
  task wait_time(int tile, longint unsigned value);
    while (time_of(tile) < value) wait_cycles(1);
  endtask

  // Error log entries of one reason, over every live tile
  task count_logged(event_reason_e reason, output int count);
    count = 0;
    for (int t = 0; t < tiles; t++) begin
      reg_data_t info;
      string     reasons = "";
      if (!map.tile_alive(t)) continue;
      for (int slot = 0; slot < 16; slot++) begin
        read_register(t, RegGlobalBase + reg_addr_t'(16'h41 + 4 * slot), info);
        if (!info[31]) continue;
        reasons = {reasons, $sformatf(" %0d", info[3:0])};
        // An entry stands for its first event and the repeats counted in place
        if (info[3:0] == reason) count += 1 + int'(info[30:24]);
      end
      $display("tile %0d error log reasons:%s", t, reasons);
    end
  endtask
endclass
