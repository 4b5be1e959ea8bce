// End-to-end mesh testbench

`timescale 1ps / 1ps

`ifndef LNY_MESH_WIRES
`define LNY_MESH_WIRES u_mesh.link_wires
`endif
`define LNY_MESH_TILE(t) u_mesh.g_row[(t)/COLS].g_col[(t)%COLS].u_router
`ifndef LNY_TILE_TIME
`define LNY_TILE_TIME(t) `LNY_MESH_TILE(t).u_time
`endif

module tb_mesh
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;
  import tb_mesh_test_pkg::*;
#(
    parameter int ROWS = 4,
    parameter int COLS = 4
);

  localparam int TILES = ROWS * COLS;
  localparam int Period = 2604;
  localparam int HalfPeriod = Period / 2;
  localparam int StuckWires = 3;
  localparam int StuckPosition[StuckWires] = '{5, 64 + 2 + 17, WireCount - 6};
  localparam int FlightMin = 60;
  localparam int FlightMax = 300;
  localparam int CtrlWire = (DataBits / SpareGroup) * (SpareGroup + SparesPerGrp);

  // Tile clocks, resets and PHY phase codes
  wire      [TILES-1:0]                               clk;
  wire      [TILES-1:0]                               rst_n;
  logic     [TILES-1:0][MeshPorts-1:0][PhaseBits-1:0] link_phase;
  int                                                 clock_phase   [TILES];
  int                                                 flight        [TILES][MeshPorts];
  bit                                                 clocks_ready;
  bit                                                 map_ready;
  logic                                               ref_clk;

  axi_req_t [TILES-1:0] core_req;
  axi_rsp_t [TILES-1:0] core_rsp;
  axi_req_t [TILES-1:0] mem_req;
  axi_rsp_t [TILES-1:0] mem_rsp;
  apb_req_t [TILES-1:0] apb_req;
  apb_rsp_t [TILES-1:0] apb_rsp;
  logic     [ ROWS-1:0] tck;
  logic     [ ROWS-1:0] tms;
  logic     [ ROWS-1:0] tdi;
  logic     [ ROWS-1:0] trst_n;
  logic     [ ROWS-1:0] tdo;
  logic     [TILES-1:0] irq;

  logic      [TILES-1:0] sched_tx_valid;
  sched_tx_t [TILES-1:0] sched_tx;
  logic      [TILES-1:0] sched_tx_ready;
  logic      [TILES-1:0] sched_rx_valid;
  sched_rx_t [TILES-1:0] sched_rx;
  logic      [TILES-1:0] sched_rx_ready;

  bit                   kill_now;
  int                   kill_neighbour = -1;
  int                   flight_setting = -1;
  int                   flight_skew = -1;
  int                   trace_tile = -1;

  // Tests of the time base, commits and scheduled traffic
  timed_test               test;
  virtual tb_mesh_probe_if probes    [TILES];
  int                      probes_set;

  lny_mesh #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_mesh (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_phase_i    (link_phase),
      .core_req_i      (core_req),
      .core_rsp_o      (core_rsp),
      .mem_req_o       (mem_req),
      .mem_rsp_i       (mem_rsp),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .tck_i           (tck),
      .tms_i           (tms),
      .tdi_i           (tdi),
      .trst_ni         (trst_n),
      .tdo_o           (tdo),
      .irq_o           (irq),
      .sched_tx_valid_i(sched_tx_valid),
      .sched_tx_i      (sched_tx),
      .sched_tx_ready_o(sched_tx_ready),
      .sched_rx_valid_o(sched_rx_valid),
      .sched_rx_o      (sched_rx),
      .sched_rx_ready_i(sched_rx_ready)
  );

  // Settings from plusargs and the test name
  function automatic void read_settings();
    string text;
    int    value;
    if ($value$plusargs("seed=%d", value)) seed = value;
    if ($value$plusargs("test=%s", text)) test_name = text;
    if ($value$plusargs("mesh=%s", text)) begin
      int mesh_rows;
      int mesh_cols;
      if (parse_size(text, mesh_rows, mesh_cols) != 2)
        $fatal(1, "+mesh=%s is not of the form RxC", text);
      if (mesh_rows != ROWS || mesh_cols != COLS)
        $fatal(1, "+mesh=%s does not match the compiled mesh %0dx%0d (set -GROWS and -GCOLS)",
               text, ROWS, COLS);
    end
    if ($value$plusargs("traffic=%s", text) && text != "uniform")
      $fatal(1, "+traffic=%s is not supported, only uniform", text);

    case (test_name)
      "smoke": begin
        txns_per_tile = 40;
        error_permille = 0;
      end
      "random", "tables": ;
      "flips": flip_interval = 400;
      "stuck": stuck_permille = 300;
      "tile_reset": begin
        reset_tile = -2;
        timeout_cycles = 6000;
      end
      "link_kill": begin
        kill_tile = -2;
        timeout_cycles = 6000;
      end
      "tap_reset": ;
      "latency": link_latency = 4;
      "backpressure": begin
        sram_stall_permille = 600;
        core_stall_permille = 500;
        sram_latency = 60;
      end
      "ordering": id_count = 1;
      default: begin
        test = make_test(test_name);
        if (test == null) $fatal(1, "unknown +test=%s", test_name);
        test.configure();
      end
    endcase

    if ($value$plusargs("txns=%d", value)) txns_per_tile = value;
    if ($value$plusargs("load=%s", text)) load_permille = int'(text.atoreal() * 1000.0);
    if ($value$plusargs("latency=%d", value)) link_latency = value;
    if ($value$plusargs("timeout=%d", value)) timeout_cycles = value;
    if ($value$plusargs("bank=%d", value)) table_bank = value;
    if ($value$plusargs("adaptive=%d", value)) adaptive = value != 0;
    if ($value$plusargs("flip_interval=%d", value)) flip_interval = value;
    if ($value$plusargs("max_cycles=%d", value)) cycle_limit = value;
    if ($value$plusargs("flight=%d", value)) flight_setting = value;
    if ($value$plusargs("flight_skew=%d", value)) flight_skew = value;
    if ($value$plusargs("trace=%d", value)) trace_tile = value;
    if (flight_setting >= HalfPeriod / 4)
      $fatal(1, "+flight=%0d must stay below %0d ps", flight_setting, HalfPeriod / 4);
    if ($value$plusargs("outstanding=%d", value)) max_outstanding = value;
  endfunction

  function automatic int mix(int a, int b);
    logic [31:0] word = 32'(a) * 32'h9E3779B1 + 32'(b) * 32'h7FEB352D + 32'h165667B1;
    word = word ^ (word >> 15);
    word = word * 32'h846CA68B;
    return int'(word ^ (word >> 16)) & 32'h7FFF_FFFF;
  endfunction

  // Random phase per tile and flight per inbound link. The PHY code of an
  // inbound link is the delay from a local rising edge to the next
  // forwarded edge, in 1/64 cycle. With +flight_skew the two directions of
  // a link differ by at most that many ps, as wires of one length would.
  function automatic void make_clocks();
    for (int t = 0; t < TILES; t++) clock_phase[t] = mix(seed, t) % Period;
    for (int t = 0; t < TILES; t++) begin
      for (int p = 0; p < MeshPorts; p++) begin
        int next = map.neighbour(t, p);
        flight[t][p] = (flight_setting >= 0) ? flight_setting :
            FlightMin + mix(seed + 1, 4 * t + p) % (FlightMax - FlightMin + 1);
        if (flight_setting < 0 && flight_skew >= 0 && next >= 0 && next < t) begin
          flight[t][p] = flight[next][p^2] - flight_skew +
              mix(seed + 2, 4 * t + p) % (2 * flight_skew + 1);
          if (flight[t][p] < FlightMin) flight[t][p] = FlightMin;
          if (flight[t][p] > FlightMax) flight[t][p] = FlightMax;
        end
        tile_flight[t*MeshPorts+p] = flight[t][p];
        link_phase[t][p] = '0;
        if (next >= 0) begin
          int delay = (clock_phase[next] + flight[t][p] - clock_phase[t] + 2 * Period) % Period;
          link_phase[t][p] = PhaseBits'((64 * delay) / Period);
        end
      end
    end
  endfunction

  initial begin
    string path;
    read_settings();
    void'($urandom(seed));
    rows = ROWS;
    cols = COLS;
    tiles = TILES;
    map = new(ROWS, COLS);
    if ($value$plusargs("faults=%s", path) && !map.load(path)) $fatal(1, "%s", map.error_text);
    route = new(map, RectCount);
    if (!route.build(adaptive)) $fatal(1, "routing tables: %s", route.error_text);
    route.report();
    expected = new();
    sram = new();
    scoreboard = new();
    for (int t = 0; t < TILES; t++) begin
      scoreboard.issued[t] = 0;
      scoreboard.outstanding[t] = 0;
    end
    if (reset_tile == -2) begin
      do reset_tile = $urandom % TILES; while (!map.tile_alive(reset_tile));
    end
    if (kill_tile == -2) begin
      do begin
        kill_tile = $urandom % TILES;
        kill_port = $urandom % MeshPorts;
      end while (!map.link_alive(kill_tile, kill_port));
      kill_neighbour = map.neighbour(kill_tile, kill_port);
    end
    make_clocks();
    for (int t = 0; t < TILES; t++) tile_phase[t] = clock_phase[t];
    if (test != null) begin
      wait (probes_set == TILES);
      test.probe = probes;
      test.prepare();
    end
    $display("tb_mesh: %0dx%0d %s build, test %s, seed %0d, %0d live tiles, L %0d, load %0d/1000",
             ROWS, COLS, (RectCount == 8) ? "small" : "large", test_name, seed, map.live_count(),
             link_latency, load_permille);
    map_ready = 1;
    clocks_ready = 1;
  end

  // Reference clock for the cycle count and the watchdog
  initial begin
    ref_clk = 1'b0;
    forever #(HalfPeriod) ref_clk = ~ref_clk;
  end

  always @(posedge ref_clk) begin
    cycle++;
    if (cycle > cycle_limit) begin
      fail($sformatf("watchdog: %0d cycles in phase %0d, %0d transactions open", cycle_limit,
                     phase, scoreboard.open_count()));
      scoreboard.show_open(10);
      $display("TEST FAILED");
      $finish;
    end
    if (phase >= PhaseTraffic && cycle % 256 == 0)
      scoreboard.check_age(2 * timeout_cycles + 5000);
  end

  // Tiles
  for (genvar t = 0; t < TILES; t++) begin : g_tile
    logic tile_clk;
    logic tile_rst_n;

    assign clk[t] = tile_clk;
    assign rst_n[t] = tile_rst_n;

    // Router boundary and time base for the tests
    tb_mesh_probe_if u_probe ();

    assign u_probe.clk          = tile_clk;
    assign u_probe.rst_n        = tile_rst_n;
    assign u_probe.time_value   = `LNY_TILE_TIME(t).time_o;
    assign u_probe.time_valid   = `LNY_TILE_TIME(t).time_valid_o;
    assign u_probe.epoch        = `LNY_TILE_TIME(t).epoch_o;
    assign u_probe.rx_valid     = `LNY_MESH_TILE(t).rx_valid;
    assign u_probe.rx_flit      = `LNY_MESH_TILE(t).rx_flit;
    assign u_probe.tx_valid     = `LNY_MESH_TILE(t).tx_valid;
    assign u_probe.tx_flit      = `LNY_MESH_TILE(t).tx_flit;
    assign u_probe.inject_valid = `LNY_MESH_TILE(t).inject_valid;
    assign u_probe.inject_flit  = `LNY_MESH_TILE(t).inject_flit;
    assign u_probe.eject_valid  = `LNY_MESH_TILE(t).eject_valid;
    assign u_probe.eject_flit   = `LNY_MESH_TILE(t).eject_flit;

    // Scheduled stream ports, driven by the test through the probe
    assign sched_tx_valid[t]      = u_probe.sched_tx_valid;
    assign sched_tx[t]            = u_probe.sched_tx;
    assign u_probe.sched_tx_ready = sched_tx_ready[t];
    assign u_probe.sched_rx_valid = sched_rx_valid[t];
    assign u_probe.sched_rx       = sched_rx[t];
    assign sched_rx_ready[t]      = u_probe.sched_rx_ready;

    initial begin
      u_probe.sched_tx_valid = 1'b0;
      u_probe.sched_tx = '0;
      u_probe.sched_rx_ready = 1'b1;
      probes[t] = u_probe;
      probes_set++;
    end

    // Every edge reaches the test 1 ps later, once the edge's values settled
    always @(posedge tile_clk) begin
      if (test != null && phase >= PhaseTrain && map.tile_alive(t)) begin
        #1;
        test.tile_edge(t);
      end
    end

    initial begin
      tile_clk = 1'b0;
      wait (clocks_ready);
      #(clock_phase[t] + 1);
      forever #(HalfPeriod) tile_clk = ~tile_clk;
    end

    // Dead tiles stay in reset. A live tile may be reset once under traffic.
    // The reset starts with a falling edge before the first clock edge,
    // because a reset that is low from time zero never triggers the
    // asynchronous reset of a flop that starts at a random value.
    initial begin
      tile_rst_n = 1'b1;
      #1 tile_rst_n = 1'b0;
      wait (clocks_ready);
      if (map.tile_alive(t)) begin
        repeat (8) @(posedge tile_clk);
        #1 tile_rst_n = 1'b1;
        if (reset_tile == t) begin
          wait (phase == PhaseTraffic);
          if (reset_by_test) wait (reset_now);
          else while (scoreboard.issued[t] < txns_per_tile / 2) @(posedge tile_clk);
          $display("cycle %0d: tile %0d reset under traffic", cycle, t);
          scoreboard.disturb(t);
          tile_in_reset[t] = 1;
          scoreboard.event_points.sample(3);
          @(posedge tile_clk);
          #1 tile_rst_n = 1'b0;
          repeat (reset_cycles) @(posedge tile_clk);
          @(negedge tile_clk);
          probe_tile = t;
          probe_armed = 1;
          @(posedge tile_clk);
          #1 tile_rst_n = 1'b1;
          @(negedge tile_clk);
          probe_armed = 0;
          $display("cycle %0d: tile %0d out of reset", cycle, t);
        end
      end
    end

    // Handshake trace of one tile, for debugging
    always @(posedge tile_clk) begin
      if (trace_tile == t && tile_rst_n) begin
        if (core_req[t].ar_valid && core_rsp[t].ar_ready)
          $display("cycle %0d tile %0d core AR id %0d addr %h len %0d", cycle, t,
                   core_req[t].ar.id, core_req[t].ar.addr, core_req[t].ar.len);
        if (core_req[t].aw_valid && core_rsp[t].aw_ready)
          $display("cycle %0d tile %0d core AW id %0d addr %h len %0d user %0d", cycle, t,
                   core_req[t].aw.id, core_req[t].aw.addr, core_req[t].aw.len,
                   core_req[t].aw.user);
        if (core_rsp[t].r_valid && core_req[t].r_ready)
          $display("cycle %0d tile %0d core R id %0d resp %0d last %0d", cycle, t,
                   core_rsp[t].r.id, core_rsp[t].r.resp, core_rsp[t].r.last);
        if (core_rsp[t].b_valid && core_req[t].b_ready)
          $display("cycle %0d tile %0d core B id %0d resp %0d", cycle, t, core_rsp[t].b.id,
                   core_rsp[t].b.resp);
        if (mem_req[t].ar_valid && mem_rsp[t].ar_ready)
          $display("cycle %0d tile %0d mem AR addr %h len %0d", cycle, t, mem_req[t].ar.addr,
                   mem_req[t].ar.len);
        if (mem_req[t].aw_valid && mem_rsp[t].aw_ready)
          $display("cycle %0d tile %0d mem AW addr %h len %0d", cycle, t, mem_req[t].aw.addr,
                   mem_req[t].aw.len);
        if (mem_rsp[t].r_valid && mem_req[t].r_ready)
          $display("cycle %0d tile %0d mem R last %0d", cycle, t, mem_rsp[t].r.last);
        if (mem_rsp[t].b_valid && mem_req[t].b_ready)
          $display("cycle %0d tile %0d mem B", cycle, t);
        if (`LNY_MESH_TILE(t).inject_valid)
          $display("cycle %0d tile %0d inject vc %0d head %0d tail %0d %h", cycle, t,
                   `LNY_MESH_TILE(t).inject_flit.vc, `LNY_MESH_TILE(t).inject_flit.head,
                   `LNY_MESH_TILE(t).inject_flit.tail, `LNY_MESH_TILE(t).inject_flit.data[HeadBits-1:0]);
        if (`LNY_MESH_TILE(t).eject_valid)
          $display("cycle %0d tile %0d eject vc %0d head %0d tail %0d %h", cycle, t,
                   `LNY_MESH_TILE(t).eject_flit.vc, `LNY_MESH_TILE(t).eject_flit.head,
                   `LNY_MESH_TILE(t).eject_flit.tail, `LNY_MESH_TILE(t).eject_flit.data[HeadBits-1:0]);
        for (int p = 0; p < MeshPorts; p++) begin
          if (`LNY_MESH_TILE(t).tx_valid[p])
            $display("cycle %0d tile %0d out %s vc %0d head %0d tail %0d", cycle, t, port_name(p),
                     `LNY_MESH_TILE(t).tx_flit[p].vc, `LNY_MESH_TILE(t).tx_flit[p].head,
                     `LNY_MESH_TILE(t).tx_flit[p].tail);
          if (`LNY_MESH_TILE(t).rx_valid[p])
            $display("cycle %0d tile %0d in %s vc %0d head %0d tail %0d", cycle, t, port_name(p),
                     `LNY_MESH_TILE(t).rx_flit[p].vc, `LNY_MESH_TILE(t).rx_flit[p].head,
                     `LNY_MESH_TILE(t).rx_flit[p].tail);
        end
      end
    end

    tb_mesh_core #(
        .TILE(t)
    ) u_core (
        .clk_i (tile_clk),
        .rst_ni(tile_rst_n),
        .req_o (core_req[t]),
        .rsp_i (core_rsp[t])
    );

    tb_mesh_sram #(
        .TILE(t)
    ) u_sram (
        .clk_i (tile_clk),
        .rst_ni(tile_rst_n),
        .req_i (mem_req[t]),
        .rsp_o (mem_rsp[t])
    );

    tb_mesh_apb #(
        .TILE(t)
    ) u_apb (
        .clk_i (tile_clk),
        .rst_ni(tile_rst_n),
        .req_o (apb_req[t]),
        .rsp_i (apb_rsp[t])
    );

    // Wire models on the outbound wires of each mesh port
    for (genvar p = 0; p < MeshPorts; p++) begin : g_port
      localparam bit Present = (p == 0) ? (t / COLS > 0) : (p == 1) ? (t % COLS < COLS - 1) :
                               (p == 2) ? (t / COLS < ROWS - 1) : (t % COLS > 0);
      if (Present) begin : g_wires
        localparam int Neighbour = (p == 0) ? t - COLS : (p == 1) ? t + 1 : (p == 2) ? t + COLS : t - 1;

        link_wires_t flipped;
        logic        stuck_value;
        int          stuck_choice;
        logic        clock_level;

        // The mesh joins the forwarded clock without delay, so we force the
        // inbound clock net to a copy delayed by the link's flight. The data
        // wires stay put, which is safe because they hold for a whole cycle
        // around the crossing write.
        initial begin
          wait (clocks_ready);
          if (flight[t][p] > 0) begin
            forever begin
              @(u_mesh.link_clk[Neighbour][p^2]);
              clock_level = u_mesh.link_clk[Neighbour][p^2];
              #(flight[t][p]);
              force u_mesh.rx_clk[t][p] = clock_level;
            end
          end
        end

        // Dead links and stuck wires from the start
        initial begin
          wait (map_ready);
          if (map.tile_alive(t) && map.tile_alive(map.neighbour(t, p)) &&
              !map.link_alive(t, p)) begin
            force `LNY_MESH_WIRES[t][p] = '0;
          end else if (map.link_alive(t, p) && ($urandom % 1000) < stuck_permille) begin
            stuck_choice = $urandom % StuckWires;
            stuck_value = $urandom % 2;
            stuck_wires++;
            scoreboard.event_points.sample(1);
            case (stuck_choice)
              0: force `LNY_MESH_WIRES[t][p][StuckPosition[0]] = stuck_value;
              1: force `LNY_MESH_WIRES[t][p][StuckPosition[1]] = stuck_value;
              default: force `LNY_MESH_WIRES[t][p][StuckPosition[2]] = stuck_value;
            endcase
          end
        end

        // Single-word bit flips, held across the receiver's sampling edge
        initial begin
          wait (phase == PhaseTraffic);
          if (flip_interval > 0 && map.link_alive(t, p)) begin
            while (phase == PhaseTraffic) begin
              #(Period * (1 + $urandom % (2 * flip_interval)));
              if (phase != PhaseTraffic) break;
              if (tile_in_reset.exists(t) || tile_in_reset.exists(map.neighbour(t, p))) continue;
              @(posedge tile_clk);
              #(Period / 8);
              flipped = `LNY_MESH_WIRES[t][p];
              flipped[$urandom%WireCount] ^= 1'b1;
              force `LNY_MESH_WIRES[t][p] = flipped;
              #(Period / 2);
              release `LNY_MESH_WIRES[t][p];
              flips++;
              scoreboard.event_points.sample(0);
            end
          end
        end

        // Every flit or credit word of the link corrupted while a test asks
        // for it. Idle words pass, so the link sees no long run of CRC
        // errors and stays up, replaying.
        initial begin
          link_wires_t word;
          wait (map_ready);
          forever begin
            @(posedge tile_clk);
            if (!corrupt_link.exists(t * MeshPorts + p)) continue;
            #(Period / 8);
            word = `LNY_MESH_WIRES[t][p];
            if (!word[CtrlWire]) begin
              word[0] = ~word[0];
              force `LNY_MESH_WIRES[t][p] = word;
              #(Period / 2);
              release `LNY_MESH_WIRES[t][p];
            end
          end
        end

        // One wire stuck from the middle of a run
        initial begin
          wait (map_ready);
          while (!stuck_link.exists(t * MeshPorts + p)) @(posedge tile_clk);
          force `LNY_MESH_WIRES[t][p][StuckPosition[0]] = 1'b1;
        end

        // A link killed under traffic, both directions
        initial begin
          wait (kill_now);
          if ((kill_tile == t && kill_port == p) ||
              (kill_neighbour == t && kill_port == (p ^ 2))) begin
            force `LNY_MESH_WIRES[t][p] = '0;
          end
        end
      end
    end
  end

  // Link kill and TAP reset under traffic
  initial begin
    tck = '0;
    tms = '0;
    tdi = '0;
    trst_n = '0;
    wait (phase == PhaseTraffic);
    trst_n = '1;
    if (kill_tile >= 0) begin
      while (scoreboard.issued[kill_tile] < txns_per_tile / 2) @(posedge ref_clk);
      $display("cycle %0d: link %0d %s killed", cycle, kill_tile, port_name(kill_port));
      scoreboard.disturb(kill_tile);
      scoreboard.disturb(kill_neighbour);
      scoreboard.event_points.sample(2);
      kill_now = 1;
    end
    if (test_name == "tap_reset") begin
      repeat (500) @(posedge ref_clk);
      trst_n = '0;
      repeat (20) @(posedge ref_clk);
      trst_n = '1;
      scoreboard.event_points.sample(6);
    end
  end

  // Run sequence
  initial begin
    longint drain_start;
    wait (clocks_ready);
    if (test_name == "tables") begin
      $display("tables built and checked for every source and destination");
      finish_run();
    end
    repeat (12) @(posedge ref_clk);
    phase = PhaseTrain;
    while (configured < map.live_count()) @(posedge ref_clk);
    if (test != null) test.setup();
    $display("cycle %0d: bring-up done on %0d tiles, traffic starts", cycle, configured);
    phase = PhaseTraffic;
    if (test != null) begin
      fork
        test.stimulus();
      join_none
    end

    forever begin
      bit done;
      done = 1;
      @(posedge ref_clk);
      for (int t = 0; t < TILES; t++)
        if (map.tile_alive(t) && !stop_traffic && scoreboard.issued[t] < txns_per_tile) done = 0;
      if (test != null && !test.done) done = 0;
      if (reset_tile >= 0 && tile_in_reset.exists(reset_tile)) done = 0;
      if (done) break;
    end
    $display("cycle %0d: every tile has issued its requests, draining", cycle);
    phase = PhaseDrain;
    drain_start = cycle;
    while (scoreboard.open_count() > 0 && cycle - drain_start < 2 * timeout_cycles + 10000)
      @(posedge ref_clk);
    if (scoreboard.open_count() > 0) begin
      scoreboard.show_open(10);
      fail($sformatf("%0d transactions never answered", scoreboard.open_count()));
    end
    repeat (50) @(posedge ref_clk);
    phase = PhaseCheck;
    scoreboard.check_memory();
    scoreboard.report();
    if (test != null) test.results();
    $display("cycles %0d, bit flips %0d, stuck wires %0d", cycle, flips, stuck_wires);
    finish_run();
  end

  task automatic finish_run();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

endmodule
