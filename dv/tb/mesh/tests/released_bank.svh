// A packet that reaches a router after its bank was released

class released_bank_test extends time_base_test;
  int lead = 1500;
  int drain;
  int writes = 12;
  int source;
  int target;
  int port;
  bit trigger_armed;
  int answers;

  localparam reg_addr_t RegDrops = RegCountBase + 14'h02C;
  localparam reg_addr_t RegTimeouts = RegCountBase + 14'h02D;

  // Only this test's writes run, and every one of them may end by timeout
  virtual function void configure();
    txns_per_tile = 0;
    timeout_cycles = 400;
  endfunction

  virtual function void prepare();
    super.prepare();
    source = root;
    port = int'(PORT_E);
    if (!map.link_alive(source, port)) port = int'(PORT_W);
    target = map.neighbour(source, port);
  endfunction

  // Rewinds must not take the link down while its words are corrupted. The
  // target rewinds too, because its acknowledgments ride in the corrupted
  // words.
  virtual task setup();
    sync_with_cut();
    write_register(source, link_register(port, LinkRetryLimit), 32'd255);
    write_register(target, link_register(port ^ 2, LinkRetryLimit), 32'd255);
  endtask

  // The link from source to target loses every flit from the first head
  // it launches, so old-epoch heads wait in the replay buffer, counted by
  // neither router, until both have released the old bank
  virtual function void tile_edge(int tile);
    super.tile_edge(tile);

    // Error responses that a dropping router's NI sends back to the source
    if (tile != source && tile_view[tile].inject_valid && tile_view[tile].inject_flit.head &&
        !vc_is_sched(tile_view[tile].inject_flit.vc)) begin
      head_t head = unpack_head(tile_view[tile].inject_flit.data);
      if (head.base.kind == KIND_ERROR_RSP &&
          head.base.dst == tile_xy_t'({coord_t'(map.tile_y(source)), coord_t'(map.tile_x(source))}))
        answers++;
    end
    if (trigger_armed && tile == source && tile_view[source].tx_valid[port] &&
        tile_view[source].tx_flit[port].head && !vc_is_sched(tile_view[source].tx_flit[port].vc)) begin
      corrupt_link[source*MeshPorts+port] = 1;
      trigger_armed = 0;
      $display("cycle %0d: link %0d %s corrupted from time %0d", cycle, source, port_name(port),
               time_of(source));
    end
  endfunction

  // Sum of one counter over every live tile
  task read_total(reg_addr_t addr, output longint total);
    total = 0;
    for (int t = 0; t < tiles; t++) begin
      reg_data_t value;
      if (!map.tile_alive(t)) continue;
      read_register(t, addr, value);
      total += longint'(value);
    end
  endtask

  virtual task stimulus();
    longint unsigned at;
    int              logged;
    longint          drops_before;
    longint          drops_after;
    reg_data_t       timeouts_before;
    reg_data_t       timeouts_after;
    mesh_txn         sent[$];
    int              failed;
    drain = timeout_cycles + 100;
    read_total(RegDrops, drops_before);
    read_register(source, RegTimeouts, timeouts_before);
    write_bank(1, route);
    at = time_of(root) + longint'(lead);
    start_watch(at, 1'b1);
    arm_commit(at, drain);

    wait_time(source, at - 300);
    for (int i = 0; i < writes; i++) begin
      mesh_txn txn = scoreboard.make_write(source, target, axi_id_t'(i % 4),
                                           scoreboard.own_base(source) + longint'(16 * i), 16);
      txn.may_fail = 1;
      directed[source].push_back(txn);
      sent.push_back(txn);
    end
    wait_time(source, at - 200);
    trigger_armed = 1;
    wait_time(source, at - 5);
    if (trigger_armed) begin
      trigger_armed = 0;
      fail("no head left the source before the commit");
    end

    wait_time(source, at + longint'(drain) + 600);
    corrupt_link.delete(source * MeshPorts + port);
    $display("cycle %0d: link %0d %s clean again", cycle, source, port_name(port));
    check_flips();
    begin
      reg_data_t sent;
      reg_data_t received;
      read_register(source, link_register(port, 3), sent);
      read_register(target, link_register(port ^ 2, 3), received);
      $display("released_bank: link STATUS %h at the source, %h at the target", sent, received);
    end
    while (scoreboard.open_count() > 0 && time_of(root) < at + longint'(drain) + 20000)
      wait_cycles(64);
    count_logged(EVENT_RELEASED_BANK, logged);
    read_total(RegDrops, drops_after);
    read_register(source, RegTimeouts, timeouts_after);
    foreach (sent[i]) if (sent[i].failed) failed++;
    $display("released_bank: %0d drops on a released bank logged, DROPS +%0d, %0d error responses sent to the source",
             logged, drops_after - drops_before, answers);
    $display("released_bank: %0d of %0d writes ended with SLVERR, TIMEOUTS at the source +%0d",
             failed, sent.size(), timeouts_after - timeouts_before);
    if (logged == 0) fail("no packet was dropped on a released bank");
    if (drops_after - drops_before != longint'(logged))
      fail($sformatf("DROPS grew by %0d, the error logs hold %0d released-bank drops",
                     drops_after - drops_before, logged));

    // Only write requests cross the corrupted direction, so every drop is a
    // request head and gets one error response. With DRAIN at least TIMEOUT
    // the write has timed out by then, so the source drops the answer as
    // stale and the write ends by its timeout.
    if (answers != logged)
      fail($sformatf("%0d error responses for %0d requests dropped on a released bank", answers,
                     logged));
    if (timeouts_after - timeouts_before != reg_data_t'(failed))
      fail($sformatf("%0d writes ended with SLVERR, TIMEOUTS at the source grew by %0d", failed,
                     timeouts_after - timeouts_before));
    done = 1;
  endtask
endclass
