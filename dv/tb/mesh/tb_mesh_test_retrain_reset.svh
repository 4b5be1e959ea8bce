// Core reset of a tile while one of its links runs a keep retrain

class mesh_test_retrain_reset extends timed_test;
  int port;
  int neighbour;
  int tries = 20;

  function new();
    tile_views = 0;
  endfunction

  virtual function void configure();
    txns_per_tile = 120;
    load_permille = 300;
    timeout_cycles = 1500;
    reset_by_test = 1;
  endfunction

  virtual function void prepare();
    do begin
      reset_tile = $urandom % tiles;
      port = $urandom % MeshPorts;
    end while (!map.tile_alive(reset_tile) || !map.link_alive(reset_tile, port));
    neighbour = map.neighbour(reset_tile, port);
  endfunction

  virtual task stimulus();
    reg_data_t status;
    reg_data_t retrains;
    bit        hit = 0;
    while (scoreboard.issued[reset_tile] < txns_per_tile / 3) wait_cycles(16);

    // CONTROL = enable | retrain, then the reset as soon as a read shows
    // the keep retrain running
    for (int attempt = 0; attempt < tries && !hit; attempt++) begin
      write_register(reset_tile, link_register(port, 0), 32'h3);
      read_register(reset_tile, link_register(port, 3), status);
      hit = status[0] && status[1] && status[11];
      if (!hit) wait_cycles(200);
    end
    $display("cycle %0d: tile %0d %s STATUS %h, keep retrain %0s", cycle, reset_tile,
             port_name(port), status, hit ? "running" : "not seen");
    if (!hit) begin
      fail($sformatf("no read caught the keep retrain of tile %0d %s in %0d tries", reset_tile,
                     port_name(port), tries));
      done = 1;
      return;
    end
    reset_now = 1;
    while (!tile_in_reset.exists(reset_tile)) wait_cycles(1);
    while (tile_in_reset.exists(reset_tile)) wait_cycles(16);

    // The neighbour went down with the reset and holds its mask until the fence
    read_register(neighbour, link_register(port ^ 2, 3), status);
    read_register(neighbour, link_register(port ^ 2, 16'h12), retrains);
    $display("cycle %0d: tile %0d out of reset and set up, neighbour %0d %s STATUS %h, %0d retrains",
             cycle, reset_tile, neighbour, port_name(port ^ 2), status, retrains);
    if (!status[0] || !status[3])
      fail($sformatf("neighbour %0d %s: STATUS %h after the reset, expected up and masked",
                     neighbour, port_name(port ^ 2), status));
    while (fence_pending()) wait_cycles(16);
    read_register(neighbour, RegRouterBase + 14'h00C, status);
    if (status[3:0] != map.dead_mask(neighbour))
      fail($sformatf("tile %0d: PORT_STATUS dead mask %b after the fence, expected %b", neighbour,
                     status[3:0], map.dead_mask(neighbour)));
    done = 1;
  endtask
endclass
