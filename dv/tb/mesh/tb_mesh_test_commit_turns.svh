// A commit under traffic to a map with one more dead link and other turn masks

class commit_turns_test extends time_base_test;
  localparam reg_addr_t RegNiControl = RegNiBase + 14'h008;

  lny_fault_map   next_map;
  lny_route_model next_route;
  int             lead = 3000;
  int             drops;

  virtual function void configure();
    txns_per_tile = 120;
    load_permille = 300;
    timeout_cycles = (tiles > 16) ? 6000 : 1500;
  endfunction

  // Bank 1 routes around one more inner link, the first one whose new
  // tables change a turn mask. The builder's check of both banks' escape
  // turns decides whether the commit must be quiet.
  virtual function void prepare();
    string where;
    super.prepare();
    for (int t = 0; t < tiles && next_route == null; t++) begin
      lny_route_model candidate;
      bit             differs = 0;
      if (map.tile_x(t) == 0 || map.tile_x(t) >= cols - 2 || map.tile_y(t) == 0 ||
          map.tile_y(t) == rows - 1 || !map.link_alive(t, int'(PORT_E)))
        continue;
      next_map = new(rows, cols);
      foreach (map.dead_tile[d]) next_map.dead_tile[d] = 1;
      foreach (map.dead_link[l]) next_map.dead_link[l] = 1;
      next_map.kill_link(t, int'(PORT_E));
      candidate = new(next_map, RectCount);
      if (!candidate.build(adaptive)) $fatal(1, "bank 1 tables: %s", candidate.error_text);
      for (int u = 0; u < tiles; u++)
        if (map.tile_alive(u) && candidate.turn_mask[u] != route.turn_mask[u]) differs = 1;
      if (differs) begin
        next_route = candidate;
        $display("commit_turns: bank 1 routes around the link east of tile %0d", t);
      end
    end
    if (next_route == null) $fatal(1, "commit_turns: no inner link whose loss changes a turn mask");
    next_route.report();
    quiet_commit = route.union_cyclic(next_route, where);
    if (quiet_commit)
      $display("commit_turns: the escape turns of both banks close a cycle (%s), quiet commit",
               where);
    else $display("commit_turns: the escape turns of both banks stay acyclic, ordinary commit");
  endfunction

  // The hop checker takes one mask for both epochs, so it gets the turns
  // that both banks forbid. The routers keep each bank's own masks.
  virtual task setup();
    sync_with_cut();
    for (int t = 0; t < tiles; t++) route.turn_mask[t] &= next_route.turn_mask[t];
  endtask

  virtual task stimulus();
    longint unsigned at;
    int              drain = timeout_cycles + 200;
    write_bank(1, next_route);
    if (quiet_commit) begin
      for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) post_write(t, RegNiControl, 32'h1);
      wait_posted();
    end
    at = time_of(root) + longint'(lead);
    start_watch(at, 1'b1);
    arm_commit(at, drain);
    wait_time(root, at + 64);
    check_flips();
    wait_time(root, at + longint'(drain) + 1000);
    if (quiet_commit) begin
      for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) post_write(t, RegNiControl, 32'h0);
      wait_posted();
    end
    count_drops();
    done = 1;
  endtask

  // Guard drops in the error logs of every live router
  task count_drops();
    drops = 0;
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      for (int slot = 0; slot < 16; slot++) begin
        reg_data_t info;
        read_register(t, RegGlobalBase + reg_addr_t'(16'h41 + 4 * slot), info);
        if (info[31] && info[3:0] inside {EVENT_TURN_DENIED, EVENT_DEAD_OUTPUT, EVENT_EMPTY_SET,
                                         EVENT_RELEASED_BANK})
          drops++;
      end
    end
  endtask

  virtual function void results();
    $display("commit_turns: %s commit, %0d packets straddled it, %0d heads with a wrong epoch, %0d guard drops logged",
             quiet_commit ? "quiet" : "ordinary", straddles, epoch_errors, drops);
    if (drops != 0) fail($sformatf("%0d packets dropped by the guard across the commit", drops));
  endfunction
endclass
