// End-to-end mesh testbench

`timescale 1ps / 1ps

`define LNY_FLAT_TILE(t) u_mesh.g_row[(t)/COLS].g_col[(t)%COLS].u_router

module tb_mesh
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;
  import tb_mesh_agent_pkg::*;
#(
    parameter int ROWS = 4,
    parameter int COLS = 4
);

  localparam int TILES = ROWS * COLS;

  wire  [TILES-1:0]                               clk;
  wire  [TILES-1:0]                               rst_n;
`ifdef LNY_TB_FLAT_MESH
  logic [TILES-1:0][MeshPorts-1:0][PhaseBits-1:0] link_phase;
`else
  wire  [TILES-1:0][MeshPorts-1:0][PhaseBits-1:0] link_phase;
`endif
  logic                                           ref_clk;

  axi_rsp_t [TILES-1:0] core_rsp;
  axi_req_t [TILES-1:0] mem_req;
  apb_rsp_t [TILES-1:0] apb_rsp;
  logic     [ ROWS-1:0] tck;
  logic     [ ROWS-1:0] tms;
  logic     [ ROWS-1:0] tdi;
  logic     [ ROWS-1:0] trst_n;
  logic     [ ROWS-1:0] tdo;
  logic     [TILES-1:0] irq;
`ifdef LNY_TB_FLAT_MESH
  axi_req_t [TILES-1:0] core_req;
  axi_rsp_t [TILES-1:0] mem_rsp;
  apb_req_t [TILES-1:0] apb_req;
`endif

  // Scheduled stream ports and the router probes of the tests
  logic      [TILES-1:0] sched_tx_ready;
  logic      [TILES-1:0] sched_rx_valid;
  sched_rx_t [TILES-1:0] sched_rx;
  logic      [TILES-1:0] sched_rx_ready;
`ifdef LNY_TB_FLAT_MESH
  logic      [TILES-1:0] sched_tx_valid;
  sched_tx_t [TILES-1:0] sched_tx;
`endif

  logic      [ TimeBits-1:0] probe_time        [TILES];
  logic                      probe_time_valid  [TILES];
  logic                      probe_epoch       [TILES];
  logic      [MeshPorts-1:0] probe_rx_valid    [TILES];
  flit_t     [MeshPorts-1:0] probe_rx_flit     [TILES];
  logic      [MeshPorts-1:0] probe_tx_valid    [TILES];
  flit_t     [MeshPorts-1:0] probe_tx_flit     [TILES];
  logic                      probe_inject_valid[TILES];
  flit_t                     probe_inject_flit [TILES];
  logic                      probe_eject_valid [TILES];
  flit_t                     probe_eject_flit  [TILES];

  assign sched_rx_ready = '1;

`ifdef LNY_TB_FLAT_MESH
  for (genvar t = 0; t < TILES; t++) begin : g_flat_probe
    assign probe_time[t]         = `LNY_FLAT_TILE(t).u_time.time_o;
    assign probe_time_valid[t]   = `LNY_FLAT_TILE(t).u_time.time_valid_o;
    assign probe_epoch[t]        = `LNY_FLAT_TILE(t).u_time.epoch_o;
    assign probe_rx_valid[t]     = `LNY_FLAT_TILE(t).rx_valid;
    assign probe_rx_flit[t]      = `LNY_FLAT_TILE(t).rx_flit;
    assign probe_tx_valid[t]     = `LNY_FLAT_TILE(t).tx_valid;
    assign probe_tx_flit[t]      = `LNY_FLAT_TILE(t).tx_flit;
    assign probe_inject_valid[t] = `LNY_FLAT_TILE(t).inject_valid;
    assign probe_inject_flit[t]  = `LNY_FLAT_TILE(t).inject_flit;
    assign probe_eject_valid[t]  = `LNY_FLAT_TILE(t).eject_valid;
    assign probe_eject_flit[t]   = `LNY_FLAT_TILE(t).eject_flit;
  end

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

`else
  // Routers wired as lny_mesh does, one tile wrapper per position, so that
  // hierarchical verilation compiles the router once
  wire link_wires_t [MeshPorts-1:0] tile_tx     [TILES];
  wire logic        [MeshPorts-1:0] tile_tx_clk [TILES];
  wire logic                        tile_tdo    [TILES];

  for (genvar t = 0; t < TILES; t++) begin : g_mesh
    // Inputs of the tile
    // The block's combinational update runs whenever a process that writes
    // one of its inputs has run, and a slice of a shared array counts every
    // writer of the array. Each tile therefore reads variables of its own,
    // written by processes that wake on this tile's or link's events alone,
    // so that one tile's traffic does not wake the other tiles. The PHY
    // codes and the TAP inputs, which the test's timed processes write, are
    // taken at the tile's rising edges.
    wire link_wires_t [MeshPorts-1:0]           rx_in;
    wire logic        [MeshPorts-1:0]           rx_clk_in;
    logic        [MeshPorts-1:0][PhaseBits-1:0] phase_in;
    logic                                       tms_in;
    logic                                       tdi_in;

    always @(posedge clk[t]) begin
      phase_in <= link_phase[t];
      tms_in <= tms[t/COLS];
      tdi_in <= (t % COLS == 0) ? tdi[t/COLS] : tile_tdo[(t>0)?t-1:0];
    end

    // Wire models of the inbound direction of each link
    for (genvar p = 0; p < MeshPorts; p++) begin : g_port
      localparam bit Present = (p == 0) ? (t / COLS > 0) : (p == 1) ? (t % COLS < COLS - 1) :
                               (p == 2) ? (t / COLS < ROWS - 1) : (t % COLS > 0);
      localparam int Neighbour = (p == 0) ? t - COLS : (p == 1) ? t + 1 : (p == 2) ? t + COLS : t - 1;
      if (Present) begin : g_wire
        tb_mesh_wire u_wire (
            .tile_i  (Neighbour),
            .port_i  (p ^ 2),
            .clk_i   (clk[Neighbour]),
            .tx_i    (tile_tx[Neighbour][p^2]),
            .tx_clk_i(tile_tx_clk[Neighbour][p^2]),
            .rx_o    (rx_in[p]),
            .rx_clk_o(rx_clk_in[p])
        );
      end else begin : g_edge
        assign rx_in[p] = '0;
        assign rx_clk_in[p] = 1'b0;
      end
    end

    tb_mesh_tile u_tile (
        .clk_i               (clk[t]),
        .rst_ni              (rst_n[t]),
        .tile_xy_i           ('{y: coord_t'(t / COLS), x: coord_t'(t % COLS)}),
        .mesh_max_i          ('{y: coord_t'(ROWS - 1), x: coord_t'(COLS - 1)}),
        .link_tx_o           (tile_tx[t]),
        .link_tx_clk_o       (tile_tx_clk[t]),
        .link_rx_i           (rx_in),
        .link_rx_clk_i       (rx_clk_in),
        .link_phase_i        (phase_in),
        .core_req_i          (g_tile[t].core_req_tile),
        .core_rsp_o          (core_rsp[t]),
        .mem_req_o           (mem_req[t]),
        .mem_rsp_i           (g_tile[t].mem_rsp_tile),
        .apb_req_i           (g_tile[t].apb_req_tile),
        .apb_rsp_o           (apb_rsp[t]),
        .tck_i               (tck[t/COLS]),
        .tms_i               (tms_in),
        .tdi_i               (tdi_in),
        .trst_ni             (trst_n[t/COLS]),
        .tdo_o               (tile_tdo[t]),
        .irq_o               (irq[t]),
        .sched_tx_valid_i    (g_tile[t].sched_tx_valid_tile),
        .sched_tx_i          (g_tile[t].sched_tx_tile),
        .sched_tx_ready_o    (sched_tx_ready[t]),
        .sched_rx_valid_o    (sched_rx_valid[t]),
        .sched_rx_o          (sched_rx[t]),
        .sched_rx_ready_i    (1'b1),
        .probe_time_o        (probe_time[t]),
        .probe_time_valid_o  (probe_time_valid[t]),
        .probe_epoch_o       (probe_epoch[t]),
        .probe_rx_valid_o    (probe_rx_valid[t]),
        .probe_rx_flit_o     (probe_rx_flit[t]),
        .probe_tx_valid_o    (probe_tx_valid[t]),
        .probe_tx_flit_o     (probe_tx_flit[t]),
        .probe_inject_valid_o(probe_inject_valid[t]),
        .probe_inject_flit_o (probe_inject_flit[t]),
        .probe_eject_valid_o (probe_eject_valid[t]),
        .probe_eject_flit_o  (probe_eject_flit[t])
    );
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_chain
    assign tdo[r] = tile_tdo[r*COLS+COLS-1];
  end
`endif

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

    // A mesh larger than 4x4 keeps the 4x4 total of 3,200 requests, shared
    // out over its tiles, unless the test or +txns says otherwise
    if (TILES > 16) txns_per_tile = 3200 / TILES;

    test = make_test(test_name);
    if (test == null) $fatal(1, "unknown +test=%s", test_name);
    test.configure();

    if ($value$plusargs("txns=%d", value)) txns_per_tile = value;
    if ($value$plusargs("load=%s", text)) load_permille = int'(text.atoreal() * 1000.0);
    if ($value$plusargs("latency=%d", value)) link_latency = value;
    if ($value$plusargs("timeout=%d", value)) timeout_cycles = value;
    if ($value$plusargs("drain=%d", value)) drain_cycles = value;
    if ($value$plusargs("sram_latency=%d", value)) sram_latency = value;
    if ($value$plusargs("bank=%d", value)) table_bank = value;
    if ($value$plusargs("adaptive=%d", value)) adaptive = value != 0;
    if ($value$plusargs("flip_interval=%d", value)) flip_interval = value;
    if ($value$plusargs("max_cycles=%d", value)) cycle_limit = value;
    if ($value$plusargs("flight=%d", value)) flight_setting = value;
    if ($value$plusargs("flight_skew=%d", value)) flight_skew = value;
    if ($value$plusargs("trace=%d", value)) trace_tile = value;
    if ($value$plusargs("progress=%d", value)) progress_interval = value;
`ifdef LNY_TB_FLAT_MESH
    if (test_name == "drift") $fatal(1, "+test=drift needs the delayed data wires of the tile build");
`endif
    if (flight_setting >= HalfPeriod / 4)
      $fatal(1, "+flight=%0d must stay below %0d ps", flight_setting, HalfPeriod / 4);
    if ($value$plusargs("outstanding=%d", value)) max_outstanding = value;
  endfunction

  initial begin
    string path;
    rows = ROWS;
    cols = COLS;
    tiles = TILES;
    read_settings();
    void'($urandom(seed));
    map = new(ROWS, COLS);
    if ($value$plusargs("faults=%s", path) && !map.load(path)) $fatal(1, "%s", map.error_text);
    route = new(map, RectCount);
    if (!route.build(adaptive)) $fatal(1, "routing tables: %s", route.error_text);
    route.report();
    expected = new();
    sram = new();
    scoreboard = new();
    hops = new();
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
    test.prepare();
`ifdef LNY_TB_FLAT_MESH
    for (int t = 0; t < TILES; t++)
      for (int p = 0; p < MeshPorts; p++) link_phase[t][p] = phase_code(t, p);
`endif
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

  int progress_interval;

  always @(posedge ref_clk) begin
    cycle++;
    if (progress_interval > 0 && cycle % progress_interval == 0)
      $display("cycle %0d: phase %0d, %0d tiles configured, %0d transactions open", cycle, phase,
               configured, scoreboard.open_count());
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

  // Tile clocks and drivers
  for (genvar t = 0; t < TILES; t++) begin : g_tile
    axi_req_t  core_req_tile;
    axi_rsp_t  mem_rsp_tile;
    apb_req_t  apb_req_tile;
    logic      sched_tx_valid_tile;
    sched_tx_t sched_tx_tile;

`ifdef LNY_TB_FLAT_MESH
    assign core_req[t] = core_req_tile;
    assign mem_rsp[t] = mem_rsp_tile;
    assign apb_req[t] = apb_req_tile;
    assign sched_tx_valid[t] = sched_tx_valid_tile;
    assign sched_tx[t] = sched_tx_tile;
`endif

    // Only the tests that read the tile views pay for the extra time slot
    always @(posedge clk[t]) begin
      if (test != null && test.tile_views) begin
        #1;
        tile_watch::take_view(t, rst_n[t], probe_time[t], probe_time_valid[t], probe_epoch[t],
                              probe_rx_valid[t], probe_rx_flit[t], probe_tx_valid[t],
                              probe_tx_flit[t], probe_inject_valid[t], probe_inject_flit[t],
                              probe_eject_valid[t], probe_eject_flit[t], sched_tx_ready[t],
                              sched_rx_valid[t], sched_rx[t], sched_rx_ready[t]);
      end
    end

    // Packet heads in and out of the traced tile's NI, where the tile views do not trace them
    always @(posedge clk[t]) begin
      if (trace_tile == t && rst_n[t] && !(test != null && test.tile_views)) begin
        head_t head;
        if (probe_inject_valid[t] && probe_inject_flit[t].head) begin
          head = unpack_head(probe_inject_flit[t].data);
          $display("cycle %0d: tile %0d inject %s dst %0d,%0d id %0d tag %0d gen %0d len %0d op %0d resp %0d epoch %0d",
                   cycle, t, head.base.kind.name(), head.base.dst.x, head.base.dst.y, head.id,
                   head.tag, head.gen, head.len, head.atomic_op, head.resp, head.base.epoch);
        end
        if (probe_eject_valid[t] && probe_eject_flit[t].head) begin
          head = unpack_head(probe_eject_flit[t].data);
          $display("cycle %0d: tile %0d eject %s src %0d,%0d vc %0d tail %0d id %0d tag %0d gen %0d len %0d op %0d resp %0d epoch %0d",
                   cycle, t, head.base.kind.name(), head.base.src.x, head.base.src.y,
                   probe_eject_flit[t].vc, probe_eject_flit[t].tail, head.id, head.tag, head.gen,
                   head.len, head.atomic_op, head.resp, head.base.epoch);
        end
      end
    end

`ifdef LNY_TB_FLAT_MESH
    tb_mesh_clock u_clock (
        .tile_i (t),
        .clk_o  (clk[t]),
        .rst_no (rst_n[t]),
        .phase_o()
    );

    // PHY codes that follow a moved clock, a little after the tile's edge
    always @(posedge clk[t]) begin
      if (clock_moved) begin
        #1;
        for (int p = 0; p < MeshPorts; p++) link_phase[t][p] = phase_code(t, p);
      end
    end
`else
    tb_mesh_clock u_clock (
        .tile_i (t),
        .clk_o  (clk[t]),
        .rst_no (rst_n[t]),
        .phase_o(link_phase[t])
    );
`endif

    tb_mesh_core u_core (
        .tile_i          (t),
        .clk_i           (clk[t]),
        .rst_ni          (rst_n[t]),
        .req_o           (core_req_tile),
        .rsp_i           (core_rsp[t]),
        .time_i          (probe_time[t]),
        .sched_tx_valid_o(sched_tx_valid_tile),
        .sched_tx_o      (sched_tx_tile),
        .sched_tx_ready_i(sched_tx_ready[t])
    );

    tb_mesh_sram u_sram (
        .tile_i(t),
        .clk_i (clk[t]),
        .rst_ni(rst_n[t]),
        .req_i (mem_req[t]),
        .rsp_o (mem_rsp_tile)
    );

    tb_mesh_apb u_apb (
        .tile_i(t),
        .clk_i (clk[t]),
        .rst_ni(rst_n[t]),
        .req_o (apb_req_tile),
        .rsp_i (apb_rsp[t])
    );
  end

`ifdef LNY_TB_FLAT_MESH
  // Wire models on the nets inside lny_mesh. It joins the forwarded clock
  // without delay, so we force the inbound clock net to a copy delayed by
  // the flight. The data wires cannot be delayed here, which is safe only
  // while the flight is short.
  for (genvar t = 0; t < TILES; t++) begin : g_flat
    for (genvar p = 0; p < MeshPorts; p++) begin : g_port
      localparam bit Present = (p == 0) ? (t / COLS > 0) : (p == 1) ? (t % COLS < COLS - 1) :
                               (p == 2) ? (t / COLS < ROWS - 1) : (t % COLS > 0);
      if (Present) begin : g_wires
        localparam int Neighbour = (p == 0) ? t - COLS : (p == 1) ? t + 1 : (p == 2) ? t + COLS : t - 1;

        link_wires_t flipped;
        logic        stuck_value;
        logic        clock_level;
        int          position;

        initial begin
          wait (clocks_ready);
          if (flight[4*t+p] > 0) begin
            forever begin
              @(u_mesh.link_clk[Neighbour][p^2]);
              clock_level = u_mesh.link_clk[Neighbour][p^2];
              #(flight[4*t+p]);
              force u_mesh.rx_clk[t][p] = clock_level;
            end
          end
        end

        tb_mesh_hop_monitor u_monitor (
            .tile_i (t),
            .port_i (p),
            .clk_i  (clk[t]),
            .wires_i(u_mesh.link_wires[t][p])
        );

        tb_mesh_wire_count u_count (
            .tile_i  (t),
            .port_i  (p),
            .clk_i   (clk[t]),
            .tx_i    (u_mesh.link_wires[t][p]),
            .rx_clk_i(u_mesh.rx_clk[Neighbour][p^2]),
            .rx_i    (u_mesh.link_wires[t][p])
        );

        // Dead links and stuck wires from the start
        initial begin
          wait (map_ready);
          if (map.tile_alive(t) && map.tile_alive(map.neighbour(t, p)) &&
              !map.link_alive(t, p)) begin
            force u_mesh.link_wires[t][p] = '0;
          end else if (map.link_alive(t, p) && ($urandom % 1000) < stuck_permille) begin
            position = $urandom % StuckWires;
            stuck_value = $urandom % 2;
            stuck_wires++;
            scoreboard.event_points.sample(1);
            case (position)
              0: force u_mesh.link_wires[t][p][StuckPosition[0]] = stuck_value;
              1: force u_mesh.link_wires[t][p][StuckPosition[1]] = stuck_value;
              default: force u_mesh.link_wires[t][p][StuckPosition[2]] = stuck_value;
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
              @(posedge clk[t]);
              #(Period / 8);
              flipped = u_mesh.link_wires[t][p];
              flipped[$urandom%WireCount] ^= 1'b1;
              force u_mesh.link_wires[t][p] = flipped;
              #(Period / 2);
              release u_mesh.link_wires[t][p];
              flips++;
              scoreboard.event_points.sample(0);
            end
          end
        end

        // Every flit or credit word corrupted while a test asks for it
        initial begin
          link_wires_t word;
          wait (map_ready);
          forever begin
            @(posedge clk[t]);
            if (!corrupt_link.exists(4 * t + p)) continue;
            #(Period / 8);
            word = u_mesh.link_wires[t][p];
            if (!word[CtrlWire]) begin
              word[0] = ~word[0];
              force u_mesh.link_wires[t][p] = word;
              #(Period / 2);
              release u_mesh.link_wires[t][p];
            end
          end
        end

        // Every wire held low while a test asks for it. The forwarded
        // clock runs on.
        initial begin
          bit low;
          low = 0;
          wait (map_ready);
          forever begin
            @(posedge clk[t]);
            if (low_link.exists(4 * t + p) != low) begin
              low = !low;
              if (low) force u_mesh.link_wires[t][p] = '0;
              else release u_mesh.link_wires[t][p];
            end
          end
        end

        // One wire stuck from the middle of a run
        initial begin
          wait (map_ready);
          while (!stuck_link.exists(4 * t + p)) @(posedge clk[t]);
          force u_mesh.link_wires[t][p][StuckPosition[0]] = 1'b1;
        end

        // A link killed under traffic, both directions
        initial begin
          wait (kill_now);
          if ((kill_tile == t && kill_port == p) ||
              (kill_neighbour == t && kill_port == (p ^ 2))) begin
            force u_mesh.link_wires[t][p] = '0;
          end
        end
      end
    end
  end
`endif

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
    if (tap_reset_pulse) begin
      repeat (500) @(posedge ref_clk);
      trst_n = '0;
      repeat (20) @(posedge ref_clk);
      trst_n = '1;
      scoreboard.event_points.sample(6);
    end
  end

  // Run sequence
  initial begin
    wait (clocks_ready);
    test.run();
    finish_run();
  end

  // Masks cleared after a tile reset
  initial begin
    wait (clocks_ready);
    test.unfence();
  end

  task automatic finish_run();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

endmodule
