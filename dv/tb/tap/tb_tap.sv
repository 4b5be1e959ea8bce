// Four lny_cfg TAPs in one row chain, driven over JTAG and APB

module tb_tap;

  import lny_pkg::*;
  import cfg_apb_pkg::*;
  import tap_pkg::*;
  import tap_env_pkg::*;

  localparam int EventCount = 1;
  localparam logic [31:0] DefaultIdcode = (DataBits == 256) ? 32'h2000_1001 : 32'h2000_2001;
  localparam int ApbWaitLimit = 200;

  // Tile 0 keeps the default IDCODE, the others differ in the version field
  function automatic logic [3:0] tile_version(int tile);
    return 4'(tile + 2);
  endfunction

  function automatic logic [31:0] tile_idcode(int tile);
    return {tile_version(tile), DefaultIdcode[27:0]};
  endfunction

  tap_if bus ();

  logic                        clk       [Taps];
  logic                        tdo       [Taps];
  reg_req_t   [RegTargets-1:0] target_req[Taps];
  reg_rsp_t   [RegTargets-1:0] target_rsp[Taps];
  log_event_t [EventCount-1:0] events;
  logic                        irq       [Taps];
  int                          phase_ps  [Taps];

  logic                        rst_n     [Taps];
  apb_req_t                    apb_req   [Taps];
  apb_rsp_t                    apb_rsp   [Taps];
  tap_chain_model              model;
  tap_driver                   driver;
  cfgacc_checker               scoreboard;

  int                          seed;
  string                       test_name;
  int                          errors;
  realtime                     time_limit;
  bit                          traffic_on;
  int                          apb_transfers;
  bit                          phases_drawn = 1'b0;

  assign events = '0;

  // Clocks of unrelated phase
  for (genvar tile = 0; tile < Taps; tile++) begin : g_tile
    initial begin
      clk[tile] = 1'b0;
      wait (phases_drawn);
      #(phase_ps[tile]);
      forever #(CoreHalfPs) clk[tile] = ~clk[tile];
    end

    lny_cfg #(
        .apb_req_t (apb_req_t),
        .apb_rsp_t (apb_rsp_t),
        .reg_req_t (reg_req_t),
        .reg_rsp_t (reg_rsp_t),
        .EventCount(EventCount),
        .IdVersion (tile_version(tile))
    ) u_cfg (
        .clk_i       (clk[tile]),
        .rst_ni      (rst_n[tile]),
        .tile_xy_i   (tile_xy_t'{x: CoordBits'(tile), y: CoordBits'(1)}),
        .mesh_max_i  (tile_xy_t'{x: CoordBits'(Taps - 1), y: CoordBits'(3)}),
        .time_i      ('0),
        .apb_req_i   (apb_req[tile]),
        .apb_rsp_o   (apb_rsp[tile]),
        .target_req_o(target_req[tile]),
        .target_rsp_i(target_rsp[tile]),
        .event_i     (events),
        .flit_valid_i('0),
        .flit_vc_i   ('0),
        .irq_o       (irq[tile]),
        .tck_i       (bus.tck),
        .tms_i       (bus.tms),
        .tdi_i       ((tile == 0) ? bus.tdi : tdo[(tile == 0) ? 0 : tile-1]),
        .trst_ni     (bus.trst_n),
        .tdo_o       (tdo[tile])
    );

    for (genvar target = 0; target < RegTargets; target++) begin : g_target
      tap_target #(
          .Tile (tile),
          .Index(target)
      ) u_target (
          .clk_i (clk[tile]),
          .rst_ni(rst_n[tile]),
          .req_i (target_req[tile][target]),
          .rsp_o (target_rsp[tile][target])
      );
    end

    // No transfer while the tile is in reset
    always @(posedge clk[tile]) begin
      if (!rst_n[tile]) begin
        if (apb_rsp[tile].pready) fail($sformatf("tile %0d: PREADY during reset", tile));
        for (int target = 0; target < RegTargets; target++) begin
          if (target_req[tile][target].valid) begin
            fail($sformatf("tile %0d: target %0d valid during reset", tile, target));
          end
        end
      end
    end
  end

  assign bus.tdo = tdo[Taps-1];

  // Constant indices only: an event control on clk[tile] with a variable
  // index did not wake up in the simulator.
  task automatic tile_edge(int tile);
    case (tile)
      0: @(posedge clk[0]);
      1: @(posedge clk[1]);
      2: @(posedge clk[2]);
      default: @(posedge clk[3]);
    endcase
  endtask

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Watchdog on simulated time
  initial begin
    #1;
    while ($realtime < time_limit) #(1000 * TckHalfPs);
    fail($sformatf("watchdog: test %s still running at %0t", test_name, $realtime));
    $finish;
  end

  `include "tb_tap_apb.svh"
  `include "tb_tap_tests.svh"

  initial begin
    logic [IdcodeBits-1:0] idcodes[Taps];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cfgacc";
    void'($urandom(seed));
    errors = 0;
    apb_transfers = 0;
    traffic_on = 1'b0;
    time_limit = 4.0e9;

    foreach (idcodes[t]) idcodes[t] = tile_idcode(t);
    model   = new(idcodes);
    driver  = new(bus, model);
    scoreboard = new();
    for (int t = 0; t < Taps; t++) begin
      phase_ps[t] = $urandom_range(CorePeriodPs - 1);
      forced_latency[t] = -1;
      scoreboard.idcode[t] = idcodes[t];
      scoreboard.tile_xy[t] = {8'(1), 8'(t)};
      scoreboard.mesh_max[t] = {8'(3), 8'(Taps - 1)};
    end
    phases_drawn = 1'b1;
    $display("core clock phases: %0d %0d %0d %0d ps", phase_ps[0], phase_ps[1], phase_ps[2],
             phase_ps[3]);

    // Power-up: TRST_N and every core reset together, as real edges
    bus.tck = 1'b0;
    bus.tms = 1'b1;
    bus.tdi = 1'b0;
    bus.trst_n = 1'b1;
    for (int t = 0; t < Taps; t++) begin
      rst_n[t] = 1'b1;
      apb_req[t] = '0;
    end
    #1;
    bus.trst_n = 1'b0;
    foreach (rst_n[t]) rst_n[t] = 1'b0;
    #(4 * TckHalfPs);
    foreach (rst_n[t]) rst_n[t] = 1'b1;
    #($urandom_range(2 * TckHalfPs));
    bus.trst_n = 1'b1;
    model.reset();
    #(4 * TckHalfPs);

    case (test_name)
      "states":             test_states();
      "chain":              test_chain();
      "cfgacc":             test_cfgacc();
      "wait":               test_wait();
      "fault":              test_fault();
      "trst_access":        test_trst_access();
      "core_reset":         test_core_reset();
      "reset_capture":      test_reset_capture();
      "reset_phases":       test_reset_phases();
      "reset_edges":        test_reset_edges();
      "tap_trst_handshake": test_trst_handshake();
      "tap_apb_same_cycle": test_same_cycle();
      "answer_time":        test_answer_time();
      default:              fail($sformatf("unknown test %s", test_name));
    endcase

    // Let the last accesses finish and route their log entries
    traffic_on = 1'b0;
    #(200 * CorePeriodPs);
    scoreboard.process_log();

    errors += driver.errors + scoreboard.errors;
    if (driver.checked_bits == 0) fail("no TDO bit was checked");
    $display("test %s: %0d TDO bits checked, %0d TAP accesses, %0d APB transfers", test_name,
             driver.checked_bits, scoreboard.tap_accesses, apb_transfers);
    $display("acks: %0d OK, %0d WAIT, %0d FAULT, %0d updates ignored in a core reset",
             scoreboard.acks[0], scoreboard.acks[1], scoreboard.acks[2],
             scoreboard.ignored_in_reset);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
