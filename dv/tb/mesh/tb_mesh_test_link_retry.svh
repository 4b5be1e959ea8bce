// A link taken down by its retry limit under traffic, retrained and unmasked

class mesh_test_link_retry extends timed_test;
  localparam int RetryLimit = 3;
  localparam int TrainWait = 40000;

  int tile;
  int port;
  int receiver;
  int inbound;
  int more_txns = 40;

  function new();
    tile_views = 0;
  endfunction

  virtual function void configure();
    txns_per_tile = 120;
    load_permille = 300;
    timeout_cycles = 1500;
  endfunction

  virtual function void prepare();
    do begin
      tile = $urandom % tiles;
      port = $urandom % MeshPorts;
    end while (!map.tile_alive(tile) || !map.link_alive(tile, port));
    receiver = map.neighbour(tile, port);
    inbound = port ^ 2;
  endfunction

  task read_status(int at, int at_port, output reg_data_t status);
    read_register(at, link_register(at_port, 3), status);
  endtask

  // Flits of both classes sent on one output, as the counters give them
  task sent_flits(int at, int at_port, output longint unsigned flits);
    reg_data_t requests;
    reg_data_t responses;
    read_register(at, RegCountBase + reg_addr_t'(4 * at_port), requests);
    read_register(at, RegCountBase + reg_addr_t'(4 * at_port + 1), responses);
    flits = longint'(requests) + longint'(responses);
  endtask

  virtual task stimulus();
    reg_data_t       status;
    reg_data_t       rewinds;
    reg_data_t       retrains;
    reg_data_t       dead;
    longint          down_at;
    longint unsigned forward_before;
    longint unsigned forward_after;
    longint unsigned backward_before;
    longint unsigned backward_after;
    int              waited = 0;

    write_register(tile, link_register(port, 2), RetryLimit);
    while (scoreboard.issued[tile] < txns_per_tile / 4) wait_cycles(16);

    // Every flit and credit word from the sender fails its CRC, so the
    // sender rewinds without progress until its retry limit takes it down
    $display("cycle %0d: words from tile %0d %s corrupted", cycle, tile, port_name(port));
    scoreboard.disturb(tile);
    scoreboard.disturb(receiver);
    corrupt_link[tile*MeshPorts+port] = 1;
    do begin
      wait_cycles(16);
      waited += 16;
      read_status(tile, port, status);
    end while (!status[3] && waited < TrainWait);
    corrupt_link.delete(tile * MeshPorts + port);
    down_at = cycle;
    if (!status[3]) begin
      fail($sformatf("tile %0d %s: no link-down %0d cycles into the corruption, STATUS %h", tile,
                     port_name(port), waited, status));
      done = 1;
      return;
    end
    read_register(tile, link_register(port, 16'h11), rewinds);
    $display("cycle %0d: tile %0d %s down after %0d rewinds, STATUS %h", cycle, tile,
             port_name(port), rewinds, status);
    if (rewinds <= RetryLimit)
      fail($sformatf("link down after %0d rewinds, the retry limit is %0d", rewinds, RetryLimit));

    // Both ends train again with no tile reset and keep their mask bits
    for (int i = 0; i < 2; i++) begin
      int at = i ? receiver : tile;
      int at_port = i ? inbound : port;
      waited = 0;
      do begin
        wait_cycles(32);
        waited += 32;
        read_status(at, at_port, status);
      end while ((!status[0] || status[1]) && waited < TrainWait);
      $display("cycle %0d: tile %0d %s STATUS %h", cycle, at, port_name(at_port), status);
      if (!status[0] || status[1])
        fail($sformatf("tile %0d %s did not train again, STATUS %h", at, port_name(at_port),
                       status));
      if (!status[3])
        fail($sformatf("tile %0d %s lost its mask bit before software cleared it, STATUS %h", at,
                       port_name(at_port), status));
      read_register(at, link_register(at_port, 16'h12), retrains);
      if (retrains == 0) fail($sformatf("tile %0d %s counts no retrain", at, port_name(at_port)));
    end

    // Software waits the drain interval from the link-down, then clears both masks
    wait_cycles(drain_interval() - int'(cycle - down_at));
    sent_flits(tile, port, forward_before);
    sent_flits(receiver, inbound, backward_before);
    write_register(tile, link_register(port, 0), 32'h5);
    write_register(receiver, link_register(inbound, 0), 32'h5);
    $display("cycle %0d: masks of link %0d %s cleared, %0d cycles after the link-down", cycle, tile,
             port_name(port), cycle - down_at);
    for (int i = 0; i < 2; i++) begin
      int at = i ? receiver : tile;
      int at_port = i ? inbound : port;
      read_register(at, RegRouterBase + 14'h00C, dead);
      if (dead[at_port] || dead[3:0] != map.dead_mask(at))
        fail($sformatf("tile %0d: PORT_STATUS dead mask %b after the clear, expected %b", at,
                       dead[3:0], map.dead_mask(at)));
    end

    // From here every request must succeed, the link's own included
    disturbed.delete(tile);
    disturbed.delete(receiver);
    txns_per_tile += more_txns;
    while (scoreboard.issued[tile] < txns_per_tile || scoreboard.issued[receiver] < txns_per_tile)
      wait_cycles(16);
    wait_cycles(500);
    sent_flits(tile, port, forward_after);
    sent_flits(receiver, inbound, backward_after);
    $display("link_retry: %0d flits sent %s and %0d back after the clear", forward_after -
             forward_before, port_name(port), backward_after - backward_before);
    if (forward_after == forward_before || backward_after == backward_before)
      fail("the link carried no traffic after its masks were cleared");
    done = 1;
  endtask
endclass
