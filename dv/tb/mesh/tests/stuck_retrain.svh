// A wire that sticks on a running link: the CRC-error limit retrains it

class stuck_retrain_test extends timed_test;
  int tile;
  int port;
  int bad_wire = 5;  // the testbench's first stuck position, in data group 0
  int limit = 20000;

  virtual function void configure();
    txns_per_tile = 120;
    load_permille = 300;
  endfunction

  virtual function void prepare();
    tile = -1;
    for (int t = 0; t < tiles && tile < 0; t++)
      for (int p = 0; p < MeshPorts && tile < 0; p++)
        if (map.link_alive(t, p)) begin
          tile = t;
          port = p;
        end
  endfunction

  virtual task stimulus();
    int        receiver = map.neighbour(tile, port);
    int        inbound = port ^ 2;
    reg_data_t retrains;
    reg_data_t remap;
    reg_data_t status;
    reg_data_t errors_before;
    reg_data_t errors_after;
    reg_data_t rewinds_before;
    reg_data_t rewinds_after;
    int        waited = 0;
    // The limit resets to off, and must sit below RETRY_LIMIT for a stuck wire
    write_register(tile, link_register(port, 16'h14), 32'd4);
    write_register(receiver, link_register(inbound, 16'h14), 32'd4);
    while (scoreboard.issued[tile] < txns_per_tile / 4) wait_cycles(16);
    stuck_link[tile*MeshPorts+port] = 1;
    $display("cycle %0d: wire %0d of link %0d %s stuck at 1", cycle, bad_wire, tile,
             port_name(port));

    // The receiver finds the wire at its own keep retrain
    do begin
      wait_cycles(64);
      waited += 64;
      read_register(receiver, link_register(inbound, 16'h12), retrains);
      read_register(receiver, link_register(inbound, 16'h07), remap);
    end while ((retrains == 0 || remap[6:0] != 7'(bad_wire)) && waited < limit);
    read_register(receiver, link_register(inbound, 3), status);
    $display("cycle %0d: %0d retrains, REMAP %h, STATUS %h at the receiver", cycle, retrains,
             remap, status);
    if (retrains == 0) fail("the stuck wire never started a retrain");
    if (remap[6:0] != 7'(bad_wire))
      fail($sformatf("REMAP %h does not name wire %0d", remap, bad_wire));
    if (status[3]) fail("the link went down instead of retraining");

    // Back at full rate once the wire is mapped out, with no CRC errors at
    // the receiver and no rewinds at the sender
    wait_cycles(200);
    read_register(receiver, link_register(inbound, 16'h10), errors_before);
    read_register(tile, link_register(port, 16'h11), rewinds_before);
    wait_cycles(2000);
    read_register(receiver, link_register(inbound, 16'h10), errors_after);
    read_register(tile, link_register(port, 16'h11), rewinds_after);
    $display("stuck_retrain: CRC_ERRORS %0d, then %0d 2,000 cycles later", errors_before,
             errors_after);
    $display("stuck_retrain: REWINDS %0d, then %0d 2,000 cycles later", rewinds_before,
             rewinds_after);
    if (errors_after != errors_before) fail("CRC errors still grow after the retrain");
    if (rewinds_after != rewinds_before) fail("the sender still rewinds after the retrain");
    done = 1;
  endtask
endclass
