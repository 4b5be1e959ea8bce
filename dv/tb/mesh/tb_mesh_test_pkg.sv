// Mesh tests of the time base, table commits and scheduled traffic

package tb_mesh_test_pkg;
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import lny_ref_sched_pkg::*;
  import tb_mesh_pkg::*;

  localparam int Period = 2604;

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
  localparam int TimeStatusReleased = 3;

  // Switch, link and NI registers
  localparam reg_addr_t RegTurnRequest = RegRouterBase + 14'h008;
  localparam reg_addr_t RegTurnResponse = RegRouterBase + 14'h009;
  localparam reg_addr_t RegTimeout = RegNiBase + 14'h000;
  localparam int LinkRetryLimit = 2;

  // Slot registers
  localparam reg_addr_t RegSlotReady = RegSlotCtrlBase + 14'h010;
  localparam reg_addr_t RegSchedInjected = RegSlotCtrlBase + 14'h013;
  localparam reg_addr_t RegSchedLate = RegSlotCtrlBase + 14'h014;
  localparam reg_addr_t RegSchedDelivered = RegSlotCtrlBase + 14'h015;

  function automatic reg_addr_t slot_length_register(int bank, int output_port);
    return RegSlotCtrlBase + reg_addr_t'(8 * bank + output_port);
  endfunction

  function automatic reg_addr_t slot_entry_register(int bank, int output_port, int slot);
    return RegSlotBase + reg_addr_t'(16'h1000 * bank + 16'h100 * output_port + slot);
  endfunction

  virtual class timed_test;
    virtual tb_mesh_probe_if probe[];
    lny_time_model           time_model;
    bit                      done;

    // Settings, then preparation once the map and clocks are known, the
    // stimulus under traffic and the checks after the drain
    pure virtual function void configure();
    virtual function void prepare();
    endfunction
    pure virtual task stimulus();
    virtual function void results();
    endfunction

    // Called 1 ps after every rising edge of every live tile clock
    virtual function void tile_edge(int tile);
    endfunction

    // Register writes and the like before best-effort traffic starts
    virtual task setup();
    endtask

    function int first_live();
      for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) return t;
      return 0;
    endfunction

    task wait_cycles(int count);
      repeat (count) @(posedge probe[first_live()].clk);
    endtask

    // Register access through the tile's APB driver
    task register(int tile, bit write, reg_addr_t addr, inout reg_data_t data, output bit error);
      reg_access request = new();
      request.write = write;
      request.addr = addr;
      request.data = data;
      register_queue[tile].push_back(request);
      while (!request.done) @(posedge probe[tile].clk);
      data = request.data;
      error = request.error;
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

    // The same write on every live tile at once. Threads that a test keeps
    // running rule out wait fork, so the writes are counted instead.
    int pending;

    task wait_pending();
      while (pending > 0) wait_cycles(1);
    endtask

    task write_all(reg_addr_t addr, reg_data_t data);
      for (int t = 0; t < tiles; t++) begin
        automatic int tile = t;
        if (!map.tile_alive(tile)) continue;
        pending++;
        fork
          begin
            write_register(tile, addr, data);
            pending--;
          end
        join_none
      end
      wait_pending();
    endtask

    function reg_addr_t link_register(int port, int offset);
      return RegLinkBase + reg_addr_t'(64 * port + offset);
    endfunction

    // Time value of a tile as its core reads it
    function longint unsigned time_of(int tile);
      return longint'(probe[tile].time_value);
    endfunction

    function int centre_tile();
      return (rows / 2) * cols + cols / 2;
    endfunction
  endclass

  `include "tests/time_base.svh"
  `include "tests/time_sync.svh"
  `include "tests/time_reset.svh"
  `include "tests/commit_time.svh"
  `include "tests/commit_straddle.svh"
  `include "tests/released_bank.svh"
  `include "tests/sched_base.svh"
  `include "tests/sched_exact.svh"
  `include "tests/sched_commit.svh"
  `include "tests/sched_reset.svh"
  `include "tests/sim.svh"
  `include "tests/stuck_retrain.svh"

  // Tests of this package by name, null for the tests of tb_mesh itself
  function automatic timed_test make_test(string name);
    case (name)
      "time_sync": begin
        time_sync_test test = new();
        return test;
      end
      "time_reset": begin
        time_reset_test test = new();
        return test;
      end
      "commit_time": begin
        commit_time_test test = new();
        return test;
      end
      "commit_straddle": begin
        commit_straddle_test test = new();
        return test;
      end
      "released_bank": begin
        released_bank_test test = new();
        return test;
      end
      "sched_exact": begin
        sched_exact_test test = new();
        return test;
      end
      "sched_commit": begin
        sched_commit_test test = new();
        return test;
      end
      "sched_reset": begin
        sched_reset_test test = new();
        return test;
      end
      "sim": begin
        sim_test test = new();
        return test;
      end
      "stuck_retrain": begin
        stuck_retrain_test test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
