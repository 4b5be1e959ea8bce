// Time base after a tile clock drifts past half a cycle and its links retrain,
// with +parent_down after the tile's parent link has been down and back, and
// with +parent_stays_down while the tile's link to the root stays down

class time_drift_test extends time_base_test;
  localparam int DriftLimit = 32;
  localparam int StepPs = (Period + 63) / 64;
  localparam int LinkWait = 40000;

  int drift_tile = -1;
  int episodes = 1;
  int steps = 34;
  int settle = 800;
  bit busy;
  bit parent_down;
  bit parent_stays_down;
  int down_port = -1;
  int rates[$];
  int amounts[$];
  int redraws;

  // Link ends at the drifting tile, as the model's codes move
  int end_tile[$];
  int end_port[$];
  int end_link[$];
  int last_code[$];
  int model_moved[$];
  int flagged_at[int];

  virtual function void configure();
    txns_per_tile = 0;
    load_permille = 100;
    busy = $test$plusargs("busy");
    if (busy) txns_per_tile = 1 << 30;

    // Software waits DRAIN after the link-down before it clears the masks,
    // and DRAIN follows TIMEOUT, so a short TIMEOUT keeps that wait short
    parent_down = $test$plusargs("parent_down");
    parent_stays_down = $test$plusargs("parent_stays_down");
    if (parent_down && parent_stays_down)
      $fatal(1, "+parent_down and +parent_stays_down exclude each other");
    if (parent_down || parent_stays_down) begin
      episodes = 2;
      timeout_cycles = 2000;
    end
  endfunction

  virtual function void prepare();
    int value;
    int fixed_rate = 0;
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("episodes=%d", episodes));
    void'($value$plusargs("drift_steps=%d", steps));
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("drift_rate=%d", fixed_rate));
    if (fixed_rate <= -StepPs || fixed_rate >= StepPs)
      $fatal(1, "+drift_rate=%0d must stay below one code step (%0d ps) a cycle", fixed_rate,
             StepPs);
    if (steps <= DriftLimit || steps >= 2 * DriftLimit)
      $fatal(1, "+drift_steps=%0d must pass half a cycle once, 33 to 63", steps);

    setup_model();
    root = $urandom % tiles;
    if ($value$plusargs("root=%d", value)) root = value;
    do drift_tile = $urandom % tiles;
    while (drift_tile == root || (parent_stays_down && port_toward(drift_tile, root) < 0));
    if ($value$plusargs("drift_tile=%d", value)) drift_tile = value;
    if (!map.tile_alive(root) || !map.tile_alive(drift_tile) || root == drift_tile)
      $fatal(1, "root %0d and drifting tile %0d must be two live tiles", root, drift_tile);
    if (parent_stays_down) begin
      down_port = port_toward(drift_tile, root);
      if (down_port < 0)
        $fatal(1, "tile %0d has no live link to the root %0d", drift_tile, root);
    end
    time_model.root = root;

    // With +parent_stays_down the phases keep clear of the cut for the
    // longer paths around the link that goes down, which cover the shorter
    // ones before it
    measure_live_distances();

    // Rate and direction of every episode, 1 or 2 ps a cycle unless +drift_rate says
    for (int e = 0; e < episodes; e++) begin
      int rate = (fixed_rate != 0) ? fixed_rate : ((($urandom % 2) ? 1 : -1) * (1 + $urandom % 2));
      rates.push_back(rate);
      amounts.push_back(((rate > 0) ? 1 : -1) * ((steps * Period + 63) / 64));
    end
    if (parent_down || parent_stays_down) aim_drifts();

    // The cut stays at 128, so tile phases that come near it before or after
    // a drift are drawn again. The bound on counters holds only for phases
    // farther from the cut than the phase error.
    while (!phases_clear()) begin
      redraws++;
      if (redraws > 200) $fatal(1, "no clock phases keep clear of the cut");
      for (int t = 0; t < tiles; t++) clock_phase[t] = mix(seed + 100 + redraws, t) % Period;
      for (int t = 0; t < tiles; t++)
        time_model.clock_edge[t] = (clock_phase[t] + 1 + Period / 2) % Period;
      if (parent_down || parent_stays_down) aim_drifts();
    end
    measure_distances();
    $display("time_drift: root %0d, tile %0d drifts in %0d episodes of %0d code steps, clock phases drawn %0d more times",
             root, drift_tile, episodes, steps, redraws);
  endfunction

  // Port of a tile whose live link leads to another, or -1
  function int port_toward(int tile, int other);
    for (int port = 0; port < MeshPorts; port++)
      if (map.neighbour(tile, port) == other && map.link_alive(tile, port)) return port;
    return -1;
  endfunction

  // A link in use, neither dead in the map nor taken down by the test
  function bit link_live(int tile, int port);
    int next = map.neighbour(tile, port);
    if (next < 0 || !map.link_alive(tile, port)) return 0;
    if (down_port < 0) return 1;
    return !((tile == drift_tile && port == down_port) ||
             (next == drift_tile && (port ^ 2) == down_port));
  endfunction

  // Hops from the root over the links in use
  function void measure_live_distances();
    int queue[$];
    foreach (time_model.distance[t]) time_model.distance[t] = -1;
    time_model.distance[root] = 0;
    queue.push_back(root);
    while (queue.size() > 0) begin
      int here = queue.pop_front();
      for (int port = 0; port < MeshPorts; port++) begin
        int next = map.neighbour(here, port);
        if (!link_live(here, port) || time_model.distance[next] >= 0) continue;
        time_model.distance[next] = time_model.distance[here] + 1;
        queue.push_back(next);
      end
    end
  endfunction

  // With +parent_down or +parent_stays_down every episode has the first
  // one's rate and moves the tile's edge away from the root's, so its phase
  // crosses the cut each time
  function void aim_drifts();
    int offset = 0;
    int size = (rates[0] < 0) ? -rates[0] : rates[0];
    for (int e = 0; e < episodes; e++) begin
      int gap = ((time_model.clock_edge[drift_tile] + offset - time_model.clock_edge[root]) %
                 Period + 2 * Period) % Period;
      int sign = (gap < Period / 2) ? 1 : -1;
      rates[e] = sign * size;
      amounts[e] = sign * ((steps * Period + 63) / 64);
      offset += amounts[e];
    end
  endfunction

  // Every tile farther from the cut than its phase error, two code steps
  // and eight cycles of the move, before the drift and after each episode
  function bit phases_clear();
    int offset = 0;
    int fastest = 0;
    foreach (rates[e]) begin
      if (rates[e] > fastest) fastest = rates[e];
      if (-rates[e] > fastest) fastest = -rates[e];
    end
    for (int stage = 0; stage <= episodes; stage++) begin
      if (stage > 0) offset += amounts[stage-1];
      for (int t = 0; t < tiles; t++) begin
        int edge_time = time_model.clock_edge[t] + ((t == drift_tile) ? offset : 0);
        int gap = ((edge_time - time_model.clock_edge[root]) % Period + 2 * Period) % Period -
            time_model.cut_time();
        if (t == root || !map.tile_alive(t)) continue;
        if (gap < 0) gap = -gap;
        if (Period - gap < gap) gap = Period - gap;
        if (gap <= time_model.hop_error * time_model.distance[t] + 2 * StepPs + 8 * fastest)
          return 0;
      end
    end
    return 1;
  endfunction

  virtual task setup();
    bit none[int];
    // Bring-up flooded from the centre tile, which gives up the root here
    if (centre_tile() != root) write_register(centre_tile(), RegTimeRoot, 32'h0);
    write_register(root, RegTimeRoot, 32'h1);
    wait_generation("after the flood");
    check_phases_within(0, none);
  endtask

  virtual task stimulus();
    longint seen;
    sample_window(window, "after sync", seen);
    if (parent_down) parent_link_down();
    if (parent_stays_down) root_link_down();
    for (int e = 0; e < episodes; e++) drift_episode(e);
    done = 1;
    stop_traffic = 1;
  endtask

  // The drifting tile's parent link, taken down by its enable at the tile's
  // end and enabled again. The tile keeps its time meanwhile and may take a
  // parent over another link once its neighbours have answered. After the
  // training it has a parent nearer the root, the old one, whose fresh sync
  // offers fewer hops, or one it took meanwhile.
  task parent_link_down();
    reg_data_t status;
    reg_data_t root_status;
    int        parent;
    int        upper;
    int        found;
    int        waited;
    longint    down_at;
    longint    seen;
    bit        none[int];

    read_register(root, RegTimeStatus, root_status);
    read_register(drift_tile, RegTimeStatus, status);
    parent = int'(status[10:8]);
    if (parent >= MeshPorts) begin
      fail($sformatf("tile %0d has no parent after the flood, STATUS %h", drift_tile, status));
      return;
    end
    upper = map.neighbour(drift_tile, parent);

    // Enable cleared until both ends read down
    $display("cycle %0d: parent link %0d %s of tile %0d taken down", cycle, drift_tile,
             port_name(parent), drift_tile);
    write_register(drift_tile, link_register(parent, 0), 32'h0);
    down_at = cycle;
    wait_link(drift_tile, parent, 0);
    wait_link(upper, parent ^ 2, 0);
    read_register(drift_tile, RegTimeStatus, status);
    $display("cycle %0d: both ends down, tile %0d STATUS %h", cycle, drift_tile, status);
    found = int'(status[10:8]);
    if (found == parent || (found >= MeshPorts && found != 7) ||
        (found < MeshPorts && !map.link_alive(drift_tile, found)))
      fail($sformatf("tile %0d: STATUS parent %0d with its parent link down, expected 7 or a live port",
                     drift_tile, found));
    if (!status[TimeStatusValid] || status[23:16] != root_status[23:16])
      fail($sformatf("tile %0d lost its time or generation with its parent link down, STATUS %h",
                     drift_tile, status));
    sample_window(window, "with the parent link down", seen);

    // Enabled again, a full training of both ends
    write_register(drift_tile, link_register(parent, 0), 32'h1);
    wait_link(drift_tile, parent, 1);
    wait_link(upper, parent ^ 2, 1);
    $display("cycle %0d: parent link of tile %0d up again, %0d cycles after the link-down",
             cycle, drift_tile, cycle - down_at);

    // A parent again, nearer the root than the tile
    waited = 0;
    do begin
      read_register(drift_tile, RegTimeStatus, status);
      found = int'(status[10:8]);
      waited += 8;
    end while (!nearer_parent(found) && waited < 2000);
    $display("cycle %0d: tile %0d STATUS %h, parent %0d (%s before the link-down)", cycle,
             drift_tile, status, found, port_name(parent));
    if (found >= MeshPorts)
      fail($sformatf("tile %0d: STATUS parent %0d %0d cycles after its parent link came back, expected a port",
                     drift_tile, found, waited));
    else if (!nearer_parent(found))
      fail($sformatf("tile %0d took port %s as its parent, which is not nearer the root",
                     drift_tile, port_name(found)));
    if (status[23:16] != root_status[23:16])
      fail($sformatf("tile %0d: generation %0d after its parent link came back, the root's is %0d",
                     drift_tile, status[23:16], root_status[23:16]));

    // Masks cleared a drain interval after the link-down
    if (int'(cycle - down_at) < drain_interval())
      wait_cycles(drain_interval() - int'(cycle - down_at));
    write_register(drift_tile, link_register(parent, 0), 32'h5);
    write_register(upper, link_register(parent ^ 2, 0), 32'h5);
    for (int side = 0; side < 2; side++) begin
      int        at = side ? upper : drift_tile;
      int        at_port = side ? (parent ^ 2) : parent;
      reg_data_t link_status;
      read_register(at, link_register(at_port, 3), link_status);
      if (link_status[3] || !link_status[0])
        fail($sformatf("tile %0d %s: STATUS %h after the mask was cleared", at, port_name(at_port),
                       link_status));
    end
    $display("cycle %0d: masks of link %0d %s cleared, %0d cycles after the link-down", cycle,
             drift_tile, port_name(parent), cycle - down_at);

    wait_generation("after the parent link came back");
    check_phases_within(0, none);
    sample_window(window, "after the parent link came back", seen);
  endtask

  function bit nearer_parent(int port);
    int next = (port < MeshPorts) ? map.neighbour(drift_tile, port) : -1;
    return next >= 0 && time_model.distance[next] < time_model.distance[drift_tile];
  endfunction

  // The drifting tile's link to the root, taken down by its enable at the
  // tile's end and left down. No flood follows, so the tile's time from
  // then on can only come through its other links.
  task root_link_down();
    reg_data_t status;
    reg_data_t root_status;
    longint    down_at;
    longint    seen;
    bit        none[int];

    read_register(root, RegTimeStatus, root_status);
    read_register(drift_tile, RegTimeStatus, status);
    $display("cycle %0d: link %0d %s to the root taken down for good, tile %0d STATUS %h", cycle,
             drift_tile, port_name(down_port), drift_tile, status);
    write_register(drift_tile, link_register(down_port, 0), 32'h0);
    down_at = cycle;
    wait_link(drift_tile, down_port, 0);
    wait_link(root, down_port ^ 2, 0);
    measure_live_distances();
    read_register(drift_tile, RegTimeStatus, status);
    $display("cycle %0d: both ends down, tile %0d STATUS %h, %0d hops from the root now", cycle,
             drift_tile, status, time_model.distance[drift_tile]);
    if (!status[TimeStatusValid] || status[23:16] != root_status[23:16])
      fail($sformatf("tile %0d lost its time or generation with its root link down, STATUS %h",
                     drift_tile, status));
    sample_window(window, "with the root link down", seen);

    // Masks cleared a drain interval after the link-down. Each end keeps
    // its enable, so the tile's end stays disabled and the link down.
    if (int'(cycle - down_at) < drain_interval())
      wait_cycles(drain_interval() - int'(cycle - down_at));
    write_register(root, link_register(down_port ^ 2, 0), 32'h5);
    write_register(drift_tile, link_register(down_port, 0), 32'h4);
    $display("cycle %0d: masks of link %0d %s cleared, %0d cycles after the link-down", cycle,
             drift_tile, port_name(down_port), cycle - down_at);
    expect_root_link_down("after the masks were cleared");
    expect_new_parent("after the masks were cleared");

    check_phases_within(0, none);
  endtask

  // Once its neighbours have answered, the tile takes one that offers hops
  // as its parent, over a link that is still up
  task expect_new_parent(string when);
    reg_data_t status;
    int        parent;
    read_register(drift_tile, RegTimeStatus, status);
    parent = int'(status[10:8]);
    $display("cycle %0d: tile %0d STATUS %h %s", cycle, drift_tile, status, when);
    if (parent >= MeshPorts || !link_live(drift_tile, parent))
      fail($sformatf("tile %0d: STATUS parent %0d %s, expected a port whose link is up",
                     drift_tile, parent, when));
  endtask

  // Both ends of the link taken down still read down
  task expect_root_link_down(string when);
    for (int side = 0; side < 2; side++) begin
      int        at = side ? root : drift_tile;
      int        at_port = side ? (down_port ^ 2) : down_port;
      reg_data_t link_status;
      read_register(at, link_register(at_port, 3), link_status);
      if (!link_status[2])
        fail($sformatf("tile %0d %s: STATUS %h %s, the link should be down", at,
                       port_name(at_port), link_status, when));
    end
  endtask

  // Link STATUS polled until the end reads down, or up and not training
  task wait_link(int tile, int port, bit up);
    reg_data_t status;
    int        waited = 0;
    do begin
      wait_cycles(16);
      waited += 16;
      read_register(tile, link_register(port, 3), status);
    end while ((up ? !(status[0] && !status[1]) : !status[2]) && waited < LinkWait);
    if (up ? !(status[0] && !status[1]) : !status[2])
      fail($sformatf("tile %0d %s: not %s after %0d cycles, STATUS %h", tile, port_name(port),
                     up ? "up" : "down", waited, status));
  endtask

  task drift_episode(int episode);
    int        parent;
    int        residual = 0;
    int        lag = 0;
    int        moved;
    int        retrains_before[$];
    bit        extra[int];
    reg_data_t value;
    longint    start = cycle;
    longint    seen;

    // Trained codes and retrain counts of both ends of every link at the tile
    end_tile.delete();
    end_port.delete();
    end_link.delete();
    last_code.delete();
    model_moved.delete();
    flagged_at.delete();
    for (int port = 0; port < MeshPorts; port++) begin
      int next = map.neighbour(drift_tile, port);
      if (!link_live(drift_tile, port)) continue;
      for (int side = 0; side < 2; side++) begin
        end_tile.push_back(side ? next : drift_tile);
        end_port.push_back(side ? (port ^ 2) : port);
        end_link.push_back(port);
        read_register(end_tile[$], link_register(end_port[$], 'h05), value);
        last_code.push_back(int'(value[5:0]));
        model_moved.push_back(0);
        read_register(end_tile[$], link_register(end_port[$], 'h12), value);
        retrains_before.push_back(int'(value));
      end
    end
    read_register(drift_tile, RegTimeStatus, value);
    parent = int'(value[10:8]);

    // The last episode's retrains measured their codes while the clock was
    // still moving, so the codes may already sit a step or two off. The move
    // is made longer by that much, so that it still passes half a cycle when
    // it goes back the other way.
    follow_codes(0);
    foreach (model_moved[i]) begin
      int behind = (model_moved[i] < 0) ? -model_moved[i] : model_moved[i];
      if (behind > lag) lag = behind;
    end
    amounts[episode] += ((amounts[episode] > 0) ? 1 : -1) * lag * StepPs;

    // The clock moves, and we note how far it had moved when the model's
    // code first passed half a cycle on each link, where its retrain starts
    $display("cycle %0d: episode %0d, tile %0d clock moves %0d ps at %0d ps a cycle", cycle,
             episode, drift_tile, amounts[episode], rates[episode]);
    clock_rate[drift_tile] = rates[episode];
    clock_left[drift_tile] = amounts[episode];
    while (clock_left[drift_tile] != 0) begin
      wait_cycles(1);
      follow_codes(amounts[episode] - clock_left[drift_tile]);
    end
    time_model.clock_edge[drift_tile] = (clock_phase[drift_tile] + 1 + Period / 2) % Period;
    $display("cycle %0d: clock of tile %0d moved by %0d ps in %0d cycles", cycle, drift_tile,
             amounts[episode], cycle - start);

    // A link's offset and the fresh sync carry the phase from the start of
    // its retrain, a few cycles after the flag, so later moves widen the bound
    for (int port = 0; port < MeshPorts; port++) begin
      if (!link_live(drift_tile, port)) continue;
      if (!flagged_at.exists(port)) begin
        fail($sformatf("episode %0d: no code of link %0d %s passed half a cycle", episode,
                       drift_tile, port_name(port)));
        continue;
      end
      moved = amounts[episode] - flagged_at[port];
      if (moved < 0) moved = -moved;
      moved += 8 * ((rates[episode] < 0) ? -rates[episode] : rates[episode]);
      if (moved > residual) residual = moved;
    end
    if (parent < MeshPorts && !flagged_at.exists(parent))
      fail($sformatf("episode %0d: the parent link %s of tile %0d never passed half a cycle",
                     episode, port_name(parent), drift_tile));

    wait_cycles(settle);
    check_retrains(episode, retrains_before);
    wait_generation($sformatf("after drift episode %0d", episode));
    if (parent_down) begin
      read_register(drift_tile, RegTimeStatus, value);
      if (value[10:8] >= MeshPorts)
        fail($sformatf("tile %0d: STATUS parent %0d after drift episode %0d, expected a port",
                       drift_tile, value[10:8], episode));
    end
    if (parent_stays_down) begin
      expect_new_parent($sformatf("after drift episode %0d", episode));
      expect_root_link_down($sformatf("after drift episode %0d", episode));
    end

    // The drifting tile and the routers below it on the flood tree
    for (int t = 0; t < tiles; t++) begin
      int here = t;
      for (int hop = 0; hop < tiles && here != root && here >= 0; hop++) begin
        reg_data_t status;
        if (here == drift_tile) begin
          extra[t] = 1;
          break;
        end
        read_register(here, RegTimeStatus, status);
        if (status[10:8] >= MeshPorts) break;
        here = map.neighbour(here, int'(status[10:8]));
      end
    end
    check_phases_within((residual * 256 + Period - 1) / Period, extra);
    sample_window(window, $sformatf("after drift episode %0d", episode), seen);
  endtask

  // Model codes of every end since its training, unwrapped
  function void follow_codes(int moved_ps);
    foreach (end_tile[i]) begin
      int code = int'(phase_code(end_tile[i], end_port[i]));
      int difference = (code - last_code[i] + 64) % 64;
      if (difference >= 32) difference -= 64;
      model_moved[i] += difference;
      last_code[i] = code;
      if ((model_moved[i] > DriftLimit || model_moved[i] < -DriftLimit) &&
          !flagged_at.exists(end_link[i]))
        flagged_at[end_link[i]] = moved_ps;
    end
  endfunction

  // One keep retrain at each end, no link-down, and every link up again
  task check_retrains(int episode, int counts[$]);
    foreach (end_tile[i]) begin
      reg_data_t retrains;
      reg_data_t status;
      read_register(end_tile[i], link_register(end_port[i], 'h12), retrains);
      read_register(end_tile[i], link_register(end_port[i], 'h03), status);
      $display("episode %0d: tile %0d %s RETRAINS %0d (%0d before), STATUS %h", episode,
               end_tile[i], port_name(end_port[i]), retrains, counts[i], status);
      if (int'(retrains) != counts[i] + 1)
        fail($sformatf("tile %0d %s: %0d retrains in drift episode %0d, expected 1", end_tile[i],
                       port_name(end_port[i]), int'(retrains) - counts[i], episode));
      if (status[3])
        fail($sformatf("tile %0d %s: the link went down in drift episode %0d, STATUS %h",
                       end_tile[i], port_name(end_port[i]), episode, status));
      if (!status[0] || status[1] || !status[11])
        fail($sformatf("tile %0d %s: not up after its keep retrain, STATUS %h", end_tile[i],
                       port_name(end_port[i]), status));
    end
  endtask

  // PHASE of every router against its true phase, with the bound of the
  // flood tree and, for the tiles marked, a wider one. All are printed
  // before any is judged.
  task check_phases_within(int widen, bit marked[int]);
    int seen[int];
    int wanted[int];
    int tolerance[int];
    for (int t = 0; t < tiles; t++) begin
      reg_data_t value;
      if (!map.tile_alive(t)) continue;
      read_register(t, RegTimePhase, value);
      seen[t] = int'(signed'(value));
      wanted[t] = (time_model.phase(t) * 256) / Period;
      tolerance[t] = 2 + (time_model.hop_error * time_model.distance[t] * 256) / Period;
      if (marked.exists(t)) tolerance[t] += widen;
      $display("tile %0d: PHASE %0d/256, true phase %0d ps (%0d/256), %0d hops, bound %0d/256", t,
               seen[t], time_model.phase(t), wanted[t], time_model.distance[t], tolerance[t]);
    end
    foreach (seen[t]) begin
      if (time_model.near_cut(t)) continue;
      if (seen[t] - wanted[t] > tolerance[t] || wanted[t] - seen[t] > tolerance[t])
        fail($sformatf("tile %0d: PHASE %0d/256, its true phase is %0d/256 (%0d hops from the root)",
                       t, seen[t], wanted[t], time_model.distance[t]));
    end
  endtask
endclass
