// Reconfiguration target: a commit under traffic that moves primary paths

class commit_straddle_test extends time_base_test;
  lny_fault_map   alternate_map;
  lny_route_model alternate;
  int             lead = 4000;
  int             pairs = 4;
  int             moved_paths;
  int             timeout_source;
  int             timeout_target;
  mesh_txn        ordered_first [$];
  mesh_txn        ordered_second[$];
  mesh_txn        timed_out;
  mesh_txn        after_timeout;
  mesh_txn        held_open     [$];

  // This load saturates the 8x8 small mesh, where a random request's
  // answer can take longer than 1,500 cycles and would end by the timeout
  // that only the test's own write may meet. Larger meshes therefore get a
  // longer timeout.
  virtual function void configure();
    txns_per_tile = 120;
    load_permille = 300;
    timeout_cycles = (tiles > 16) ? 6000 : 1500;
  endfunction

  // Bank 1 routes around one more inner link, so many primary paths move.
  // Its turn mask must also hold in bank 0's routes, so both banks run
  // under the turns that both forbid.
  virtual function void prepare();
    int cut_tile = -1;
    super.prepare();
    alternate_map = new(rows, cols);
    foreach (map.dead_tile[t]) alternate_map.dead_tile[t] = 1;
    foreach (map.dead_link[l]) alternate_map.dead_link[l] = 1;
    for (int t = 0; t < tiles && cut_tile < 0; t++)
      if (map.tile_x(t) == cols / 2 - 1 && map.tile_y(t) == rows / 2 &&
          map.link_alive(t, int'(PORT_E)))
        cut_tile = t;
    if (cut_tile < 0) $fatal(1, "commit_straddle: no inner link to route around");
    alternate_map.kill_link(cut_tile, int'(PORT_E));
    alternate = new(alternate_map, RectCount);
    if (!alternate.build(adaptive)) $fatal(1, "bank 1 tables: %s", alternate.error_text);
    alternate.report();
    for (int src = 0; src < tiles; src++)
      for (int dst = 0; dst < tiles; dst++)
        if (src != dst && map.tile_alive(src) && map.tile_alive(dst) &&
            primary_path(route, src, dst) != primary_path(alternate, src, dst))
          moved_paths++;
    $display("commit_straddle: %0d source and destination pairs change primary path", moved_paths);
    if (moved_paths == 0) $fatal(1, "commit_straddle: bank 1 moves no primary path");

    // The timed-out write goes to a corner that random traffic then avoids
    timeout_target = 0;
    while (!map.tile_alive(timeout_target)) timeout_target++;
    timeout_source = tiles - 1;
    while (!map.tile_alive(timeout_source)) timeout_source--;
  endfunction

  function string primary_path(lny_route_model model, int src, int dst);
    string text = "";
    int    here = src;
    for (int hop = 0; hop < tiles && here != dst; hop++) begin
      route_t next = model.lookup(here, dst);
      text = {text, port_name(int'(next.primary))};
      here = model.map.neighbour(here, int'(next.primary));
      if (here < 0) break;
    end
    return text;
  endfunction

  // A free 16-beat range in the source's own region at the destination
  function longint free_range(int src, int dst, axi_id_t id);
    longint base = scoreboard.own_base(src);
    longint span = (PrivateBytes >> BeatShift) - 16;
    for (int attempt = 0; attempt < 64; attempt++) begin
      longint first = base + (longint'($urandom) % (span / 16)) * 16;
      if (scoreboard.beats_free(src, dst, first, 16, 1, id)) return first;
    end
    return -1;
  endfunction

  // Same-ID writes to one address on both sides of the commit, on pairs
  // whose primary path moves
  int     pair_source[$];
  int     pair_target[$];
  longint pair_first [$];

  function void choose_pairs();
    for (int src = 0; src < tiles && pair_source.size() < pairs; src++) begin
      for (int dst = tiles - 1; dst >= 0; dst--) begin
        longint first;
        if (src == dst || !map.tile_alive(src) || !map.tile_alive(dst)) continue;
        if (src == timeout_source || dst == timeout_target || src == timeout_target) continue;
        if (primary_path(route, src, dst) == primary_path(alternate, src, dst)) continue;
        first = free_range(src, dst, 2);
        if (first < 0) continue;
        pair_source.push_back(src);
        pair_target.push_back(dst);
        pair_first.push_back(first);
        break;
      end
    end
    $display("commit_straddle: %0d same-ID write pairs across the commit", pair_source.size());
    if (pair_source.size() == 0)
      fail("no source and destination pair for same-ID writes across the commit");
  endfunction

  function void send_pairs(bit second);
    foreach (pair_source[i]) begin
      mesh_txn txn = scoreboard.make_write(pair_source[i], pair_target[i], 2, pair_first[i], 16);
      directed[pair_source[i]].push_back(txn);
      if (second) ordered_second.push_back(txn);
      else ordered_first.push_back(txn);
    end
  endfunction

  // The escape-hop checker then holds the routers to the masks written here
  virtual task setup();
    sync_with_cut();
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      route.turn_mask[t] &= alternate.turn_mask[t];
      write_register(t, RegTurnRequest, reg_data_t'(route.turn_mask[t]));
      write_register(t, RegTurnResponse, reg_data_t'(route.turn_mask[t]));
    end
  endtask

  // One timeline around T: the SRAM of the timeout target held, a write
  // into it that times out across T, same-ID pairs 40 cycles before and 2
  // cycles after T, a same-ID write to the timed-out address after T, and
  // the SRAM released after the timeout
  virtual task stimulus();
    longint unsigned at;
    longint          timeout_first;
    write_bank(1, alternate);
    at = time_of(root) + longint'(lead);
    start_watch(at, 1'b1);
    choose_pairs();
    timeout_first = free_range(timeout_source, timeout_target, 1);
    if (timeout_first < 0) fail("no free range for the timed-out write");
    quiet[timeout_target] = 1;
    arm_commit(at, timeout_cycles + 200);

    wait_time(root, at - 900);
    sram_hold[timeout_target] = 1;

    // The hold outlasts TIMEOUT, so a request not yet performed there ends by
    // its timeout with SLVERR, and one already performed is answered OKAY.
    foreach (scoreboard.open[serial]) begin
      mesh_txn txn = scoreboard.open[serial];
      if (txn.dst != timeout_target || txn.kind == TXN_ERROR) continue;
      txn.may_fail = 1;
      held_open.push_back(txn);
    end
    $display("cycle %0d: SRAM of tile %0d held with %0d requests to it open", cycle,
             timeout_target, held_open.size());
    wait_time(timeout_source, at - 800);
    timed_out = scoreboard.make_write(timeout_source, timeout_target, 1, timeout_first, 16);
    timed_out.resp = RESP_SLVERR;
    directed[timeout_source].push_back(timed_out);
    wait_time(root, at - 40);
    send_pairs(0);
    wait_time(root, at + 2);
    send_pairs(1);
    wait_time(timeout_source, at + 50);
    after_timeout = scoreboard.make_write(timeout_source, timeout_target, 1, timeout_first, 16);
    directed[timeout_source].push_back(after_timeout);
    wait_time(root, at + 64);
    check_flips();

    // The SRAM is let go 250 cycles past the first write's deadline, so
    // past the sweep's 130 as well, and about 550 cycles before the second
    // write's deadline. That one runs from its own AW at T + 50, also
    // while the write waits for the first one to time out.
    wait_time(root, at - 800 + longint'(timeout_cycles) + 250);
    sram_hold.delete(timeout_target);
    $display("cycle %0d: SRAM of tile %0d released after the timeout", cycle, timeout_target);
    wait_time(root, at + longint'(2 * timeout_cycles) + 1000);
    quiet.delete(timeout_target);
    done = 1;
  endtask

  virtual function void results();
    int held_failed = 0;
    foreach (held_open[i]) if (held_open[i].failed) held_failed++;
    $display("commit_straddle: %0d of %0d requests open at the hold ended with SLVERR",
             held_failed, held_open.size());
    $display("commit_straddle: %0d packets straddled the commit, %0d same-ID pairs, %0d heads with a wrong epoch",
             straddles, ordered_second.size(), epoch_errors);
    if (straddles == 0) fail("no packet had its head and tail on both sides of the commit");
    if (ordered_second.size() == 0) fail("no same-ID write pair crossed the commit");
    if (timed_out == null || !timed_out.write_done)
      fail("the write meant to time out across the commit was not answered");
  endfunction
endclass
