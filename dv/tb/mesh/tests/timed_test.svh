// Base of the time-base, commit and scheduled-traffic tests

// Time base registers
localparam reg_addr_t RegTimeRoot = RegTimeBase + 14'h000;
localparam reg_addr_t RegTimeCut = RegTimeBase + 14'h001;
localparam reg_addr_t RegTimeCommand = RegTimeBase + 14'h006;
localparam reg_addr_t RegTimeStatus = RegTimeBase + 14'h007;
localparam reg_addr_t RegTimePhase = RegTimeBase + 14'h008;
localparam reg_addr_t RegTimeEpoch = RegTimeBase + 14'h009;
localparam reg_addr_t RegCommitLow = RegTimeBase + 14'h00A;
localparam reg_addr_t RegCommitHigh = RegTimeBase + 14'h00B;
localparam reg_addr_t RegCommitArm = RegTimeBase + 14'h00C;
localparam reg_addr_t RegCommitDrain = RegTimeBase + 14'h00D;
localparam reg_data_t TimeCommandFlood = 32'h1;
localparam int TimeStatusValid = 0;

// Switch and link registers
localparam reg_addr_t RegTurnRequest = RegRouterBase + 14'h008;
localparam reg_addr_t RegTurnResponse = RegRouterBase + 14'h009;
localparam reg_addr_t RegTurnRequestBank1 = RegRouterBase + 14'h00E;
localparam reg_addr_t RegTurnResponseBank1 = RegRouterBase + 14'h00F;
localparam int LinkRetryLimit = 2;

// Slot registers
localparam reg_addr_t RegSlotReady = RegSlotCtrlBase + 14'h010;

function automatic reg_addr_t slot_length_register(int bank, int output_port);
  return RegSlotCtrlBase + reg_addr_t'(8 * bank + output_port);
endfunction

function automatic reg_addr_t slot_entry_register(int bank, int output_port, int slot);
  return RegSlotBase + reg_addr_t'(16'h1000 * bank + 16'h100 * output_port + slot);
endfunction

virtual class timed_test extends mesh_test;
  lny_time_model time_model;
  bit            done;

  function new();
    tile_views = 1;
  endfunction

  // Register writes before best-effort traffic, the stimulus while it
  // runs, and the test's own checks after the drain
  virtual task setup();
  endtask

  pure virtual task stimulus();

  virtual function void results();
  endfunction

  // New requests wait while the test sets up. The cores keep issuing while
  // the stimulus runs, and traffic lasts until the test is done.
  virtual task run();
    bit all_issued;
    wait_cycles(12);
    bring_up();
    stop_traffic = 1;
    phase = PhaseTraffic;
    setup();
    stop_traffic = 0;
    $display("cycle %0d: test set up, traffic starts", cycle);
    stimulus();
    do begin
      wait_cycles(1);
      all_issued = 1;
      for (int t = 0; t < tiles; t++)
        if (map.tile_alive(t) && scoreboard.issued[t] < txns_per_tile) all_issued = 0;
      if (reset_tile >= 0 && tile_in_reset.exists(reset_tile)) all_issued = 0;
    end while (!done || !(all_issued || stop_traffic));
    stop_traffic = 1;
    $display("cycle %0d: every tile has issued its requests, draining", cycle);
    drain();
    check();
    results();
  endtask

  function int first_live();
    for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) return t;
    return 0;
  endfunction

  function int centre_tile();
    return (rows / 2) * cols + cols / 2;
  endfunction

  // Time value of a tile as its core reads it
  function longint unsigned time_of(int tile);
    return tile_view.exists(tile) ? longint'(tile_view[tile].time_value) : 0;
  endfunction

  // Register access through the tile's APB driver
  task register(int tile, bit write, reg_addr_t addr, inout reg_data_t data, output bit error);
    register_op operation = new();
    operation.write = write;
    operation.addr = addr;
    operation.data = data;
    register_access(tile, operation);
    data = operation.data;
    error = operation.error;
  endtask

  task write_register(int tile, reg_addr_t addr, reg_data_t data);
    bit error;
    register(tile, 1'b1, addr, data, error);
    if (error)
      fail($sformatf("tile %0d: write of %h to %h answered with an error", tile, data, addr));
  endtask

  task read_register(int tile, reg_addr_t addr, output reg_data_t data);
    bit error;
    data = '0;
    register(tile, 1'b0, addr, data, error);
    if (error) fail($sformatf("tile %0d: read of %h answered with an error", tile, addr));
  endtask

  // Register writes handed to every tile's APB driver at once and then
  // waited for. Classes here avoid fork, because the package is also
  // compiled into the hierarchical tile block, which takes no timing.
  register_op posted[$];

  function void post_write(int tile, reg_addr_t addr, reg_data_t data);
    posted.push_back(queue_write(tile, addr, data));
  endfunction

  task wait_posted();
    wait_writes(posted);
    posted.delete();
  endtask

  task write_all(reg_addr_t addr, reg_data_t data);
    for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) post_write(t, addr, data);
    wait_posted();
  endtask
endclass
