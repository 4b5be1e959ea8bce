// 4x4 mesh whose TAP chains are driven by OpenOCD over remote_bitbang
//
// The tiles are wired here as lny_mesh wires them, because hierarchical
// verilation needs a router wrapper with fixed types.

`timescale 1ps / 1ps

module tb_tap_mesh
  import lny_pkg::*;
#(
    parameter int ROWS = 4,
    parameter int COLS = 4
);

  localparam int TILES = ROWS * COLS;
  localparam int Period = 2604;
  localparam int HalfPeriod = Period / 2;
  localparam int DefaultPort = 44853;

  // By default one remote_bitbang write holds the pins for four core
  // cycles, so TCK runs near 48 MHz against the 384 MHz core clock.
  // +tck_ps instead holds them for a time, so TCK runs free of the core
  // clock (10,000 ps gives 50 MHz).
  localparam int DefaultTckHalf = 4;

  localparam int Tables = 5;
  localparam int TableWords = 2 * Tables * RectCount;
  localparam logic [31:0] ExpectedIdCode = (DataBits == 256) ? 32'h2000_1001 : 32'h2000_2001;
  localparam logic [4:0] IrIdCode = 5'b00001;
  localparam logic [4:0] IrCfgAcc = 5'b01000;

  // Words of the time block written by lny_commit
  localparam reg_addr_t AddrCommitLo = 14'h040A;
  localparam reg_addr_t AddrCommitHi = 14'h040B;
  localparam reg_addr_t AddrCommitArm = 14'h040C;
  localparam reg_addr_t AddrTimeLo = 14'h0402;
  localparam reg_addr_t AddrPortStatus = 14'h020C;

  // The command of the requirements, as typed
  localparam string BringUp = {
    "openocd -f tests/openocd/chain4.cfg -c \"lny_idcode; ",
    "lny_load_table 2 tests/maps/dead3.tbl; lny_commit 0x9C40; shutdown\""
  };
  localparam string TableFile = "tests/maps/dead3.tbl";
  localparam int TableRouter = 2;
  localparam logic [63:0] CommitTime = 64'h9C40;

  // Bring-up at the real TCK: flood from router 1, load the table, then
  // commit CommitLead cycles after the time read from router 1
  localparam int TimeRouter = 1;
  localparam logic [63:0] CommitLead = 64'h4000;
  localparam string TimedBringUp = {
    "openocd -f tests/openocd/chain4.cfg -c \"lny_idcode; lny_flood 1; ",
    "lny_load_table 2 tests/maps/dead3.tbl; lny_commit [expr {[lny_time 1] + 0x4000}]; ",
    "shutdown\""
  };

  import "DPI-C" function int bitbang_listen(input int port);
  import "DPI-C" function int bitbang_spawn(input string command, input int port);
  import "DPI-C" function int bitbang_accept(input int wait_ms);
  import "DPI-C" function int bitbang_receive(input int wait_ms);
  import "DPI-C" function void bitbang_send(input int value);
  import "DPI-C" function void bitbang_close();
  import "DPI-C" function int bitbang_reap(input int pid, input int wait_ms);
  import "DPI-C" function longint bitbang_wall_ms();

  logic                                               clk;
  logic     [TILES-1:0]                               tile_clk;
  logic     [TILES-1:0]                               rst_n;
  logic     [TILES-1:0][MeshPorts-1:0][PhaseBits-1:0] link_phase;
  axi_req_t [TILES-1:0]                               core_req;
  axi_rsp_t [TILES-1:0]                               core_rsp;
  axi_req_t [TILES-1:0]                               mem_req;
  axi_rsp_t [TILES-1:0]                               mem_rsp;
  apb_req_t [TILES-1:0]                               apb_req;
  apb_rsp_t [TILES-1:0]                               apb_rsp;
  logic     [ ROWS-1:0]                               tck;
  logic     [ ROWS-1:0]                               tms;
  logic     [ ROWS-1:0]                               tdi;
  logic     [ ROWS-1:0]                               trst_n;
  logic     [ ROWS-1:0]                               tdo;
  logic     [TILES-1:0]                               irq;

  int                                                 errors;
  longint                                             cycles;
  longint                                             cycle_limit;
  int                                                 row;
  int                                                 tck_half;
  int                                                 tck_ps;
  logic     [TILES-1:0]                               clock_on;

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;
  assign tile_clk = {TILES{clk}} & clock_on;

  always @(posedge clk) cycles++;

  // Neighbours are joined without wire flight, so every link sees its
  // forwarded clock in phase with its own
  link_wires_t [TILES-1:0][MeshPorts-1:0] tx_wires;
  logic        [TILES-1:0][MeshPorts-1:0] tx_clk;
  link_wires_t [TILES-1:0][MeshPorts-1:0] rx_wires;
  logic        [TILES-1:0][MeshPorts-1:0] rx_clk;
  logic        [TILES-1:0]                tile_tdi;
  logic        [TILES-1:0]                tile_tdo;
  reg_req_t    [TILES-1:0]                time_req;
  logic        [TILES-1:0][TimeBits-1:0]  tile_time;
  logic        [TILES-1:0]                tile_time_valid;
  logic        [TILES-1:0]                tile_epoch;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    localparam int Row = tile / COLS;
    localparam int Column = tile % COLS;
    localparam int Neighbour[MeshPorts] = '{tile - COLS, tile + 1, tile + COLS, tile - 1};
    localparam bit Present[MeshPorts] = '{Row > 0, Column < COLS - 1, Row < ROWS - 1, Column > 0};

    for (genvar port = 0; port < MeshPorts; port++) begin : g_port
      if (Present[port]) begin : g_link
        assign rx_clk[tile][port]     = tx_clk[Neighbour[port]][port^2];
        assign rx_wires[tile][port]   = tx_wires[Neighbour[port]][port^2];
        assign link_phase[tile][port] = '0;
      end else begin : g_edge
        assign rx_clk[tile][port]     = 1'b0;
        assign rx_wires[tile][port]   = '0;
        assign link_phase[tile][port] = '0;
      end
    end

    // TDI enters the west tile of each row
    if (Column == 0) begin : g_chain_start
      assign tile_tdi[tile] = tdi[Row];
    end else begin : g_chain
      assign tile_tdi[tile] = tile_tdo[tile-1];
    end

    tb_tap_tile u_tile (
        .clk_i        (tile_clk[tile]),
        .rst_ni       (rst_n[tile]),
        .tile_xy_i    (tile_xy_t'{x: coord_t'(Column), y: coord_t'(Row)}),
        .mesh_max_i   (tile_xy_t'{x: coord_t'(COLS - 1), y: coord_t'(ROWS - 1)}),
        .link_tx_o    (tx_wires[tile]),
        .link_tx_clk_o(tx_clk[tile]),
        .link_rx_i    (rx_wires[tile]),
        .link_rx_clk_i(rx_clk[tile]),
        .link_phase_i (link_phase[tile]),
        .core_req_i   (core_req[tile]),
        .core_rsp_o   (core_rsp[tile]),
        .mem_req_o    (mem_req[tile]),
        .mem_rsp_i    (mem_rsp[tile]),
        .apb_req_i    (apb_req[tile]),
        .apb_rsp_o    (apb_rsp[tile]),
        .tck_i        (tck[Row]),
        .tms_i        (tms[Row]),
        .tdi_i        (tile_tdi[tile]),
        .trst_ni      (trst_n[Row]),
        .tdo_o        (tile_tdo[tile]),
        .irq_o        (irq[tile]),
        .time_req_o   (time_req[tile]),
        .time_o       (tile_time[tile]),
        .time_valid_o (tile_time_valid[tile]),
        .epoch_o      (tile_epoch[tile])
    );
  end

  for (genvar chain = 0; chain < ROWS; chain++) begin : g_tdo
    assign tdo[chain] = tile_tdo[chain*COLS+COLS-1];
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycles > cycle_limit) begin
      $error("watchdog: %0d cycles", cycles);
      bitbang_close();
      $finish;
    end
  end

  // APB manager of one tile
  task automatic apb_access(input int tile, input logic write, input reg_addr_t addr,
                            input reg_data_t wdata, output reg_data_t rdata, output logic error);
    int waited = 0;
    apb_req[tile] = '0;
    apb_req[tile].psel = 1'b1;
    apb_req[tile].paddr = {addr, 2'b00};
    apb_req[tile].pwrite = write;
    apb_req[tile].pwdata = wdata;
    apb_req[tile].pstrb = 4'hF;
    @(posedge clk);
    #1 apb_req[tile].penable = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_rsp[tile].pready && waited < 200);
    rdata = apb_rsp[tile].prdata;
    error = apb_rsp[tile].pslverr;
    if (!apb_rsp[tile].pready) fail($sformatf("tile %0d: no PREADY for word %h", tile, addr));
    #1 apb_req[tile] = '0;
  endtask

  // Chain monitor
  //
  // Follows the controller from TMS, keeps the instruction of every router
  // from full-length IR scans and decodes what each DR scan captured.
  // Routers are numbered by column, and the east one is nearest TDO.
  typedef enum int {
    TapReset,
    TapIdle,
    TapSelectDr,
    TapCaptureDr,
    TapShiftDr,
    TapExit1Dr,
    TapPauseDr,
    TapExit2Dr,
    TapUpdateDr,
    TapSelectIr,
    TapCaptureIr,
    TapShiftIr,
    TapExit1Ir,
    TapPauseIr,
    TapExit2Ir,
    TapUpdateIr
  } tap_state_e;

  tap_state_e       tap_state;
  logic       [4:0] instruction     [COLS];
  logic             ir_known;
  bit               shifted_in      [$];
  bit               shifted_out     [$];
  int               idcode_alone    [COLS];
  int               idcode_reads;
  int               cfgacc_scans    [COLS];
  int               cfgacc_waits    [COLS];

  function automatic tap_state_e tap_next(tap_state_e state, logic mode);
    case (state)
      TapReset: return mode ? TapReset : TapIdle;
      TapIdle: return mode ? TapSelectDr : TapIdle;
      TapSelectDr: return mode ? TapSelectIr : TapCaptureDr;
      TapCaptureDr: return mode ? TapExit1Dr : TapShiftDr;
      TapShiftDr: return mode ? TapExit1Dr : TapShiftDr;
      TapExit1Dr: return mode ? TapUpdateDr : TapPauseDr;
      TapPauseDr: return mode ? TapExit2Dr : TapPauseDr;
      TapExit2Dr: return mode ? TapUpdateDr : TapShiftDr;
      TapUpdateDr: return mode ? TapSelectDr : TapIdle;
      TapSelectIr: return mode ? TapReset : TapCaptureIr;
      TapCaptureIr: return mode ? TapExit1Ir : TapShiftIr;
      TapShiftIr: return mode ? TapExit1Ir : TapShiftIr;
      TapExit1Ir: return mode ? TapUpdateIr : TapPauseIr;
      TapPauseIr: return mode ? TapExit2Ir : TapPauseIr;
      TapExit2Ir: return mode ? TapUpdateIr : TapShiftIr;
      default: return mode ? TapSelectDr : TapIdle;
    endcase
  endfunction

  function automatic int register_length(logic [4:0] code);
    if (code == IrIdCode) return 32;
    if (code == IrCfgAcc) return 48;
    return 1;
  endfunction

  function automatic void decode_ir_scan();
    ir_known = (shifted_in.size() == 5 * COLS);
    if (!ir_known) return;
    for (int router = 0; router < COLS; router++) begin
      for (int bit_index = 0; bit_index < 5; bit_index++) begin
        instruction[router][bit_index] = shifted_in[5*(COLS-1-router)+bit_index];
      end
    end
  endfunction

  function automatic void decode_dr_scan();
    int offset = 0;
    int idcodes = 0;
    if (!ir_known) return;
    for (int router = COLS - 1; router >= 0; router--) begin
      int length = register_length(instruction[router]);
      if (offset + length > shifted_out.size()) return;
      if (instruction[router] == IrIdCode) begin
        logic [31:0] value;
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          value[bit_index] = shifted_out[offset+bit_index];
        end
        idcode_reads++;
        idcodes++;
        if (value != ExpectedIdCode) begin
          fail($sformatf("router %0d IDCODE %h, expected %h", router, value, ExpectedIdCode));
        end
      end
      if (instruction[router] == IrCfgAcc) begin
        cfgacc_scans[router]++;
        if ({shifted_out[offset+2], shifted_out[offset+1], shifted_out[offset]} == 3'b010) begin
          cfgacc_waits[router]++;
        end
      end
      offset += length;
    end
    if (idcodes == 1) begin
      for (int router = 0; router < COLS; router++) begin
        if (instruction[router] == IrIdCode && shifted_out.size() == 32 + COLS - 1) begin
          idcode_alone[router]++;
        end
      end
    end
  endfunction

  initial begin
    tap_state = TapReset;
    ir_known  = 1'b1;
    foreach (instruction[router]) instruction[router] = IrIdCode;
    foreach (idcode_alone[router]) idcode_alone[router] = 0;
    foreach (cfgacc_scans[router]) cfgacc_scans[router] = 0;
    foreach (cfgacc_waits[router]) cfgacc_waits[router] = 0;
    idcode_reads = 0;
  end

  always @(posedge tck[row] or negedge trst_n[row]) begin
    if (!trst_n[row]) begin
      tap_state = TapReset;
    end else begin
      case (tap_state)
        TapCaptureIr, TapCaptureDr: begin
          shifted_in.delete();
          shifted_out.delete();
        end
        TapShiftIr, TapShiftDr: begin
          shifted_in.push_back(tdi[row]);
          shifted_out.push_back(tdo[row]);
        end
        default: ;
      endcase
      tap_state = tap_next(tap_state, tms[row]);
      if (tap_state == TapReset) begin
        ir_known = 1'b1;
        foreach (instruction[router]) instruction[router] = IrIdCode;
      end
      if (tap_state == TapUpdateIr) decode_ir_scan();
      if (tap_state == TapUpdateDr) decode_dr_scan();
    end
  end

  // TCK cycles of the session
  logic   serving;
  longint tck_cycles;

  initial begin
    serving    = 1'b0;
    tck_cycles = 0;
  end

  always @(posedge tck[row]) begin
    if (serving) tck_cycles++;
  end

  // Register-bus writes that reach each router's time block
  reg_data_t           commit_lo  [COLS];
  reg_data_t           commit_hi  [COLS];
  int                  commit_arms[COLS];
  logic [TimeBits-1:0] time_read  [COLS];

  for (genvar column = 0; column < COLS; column++) begin : g_commit_watch
    logic valid_before;
    initial begin
      commit_lo[column]   = '0;
      commit_hi[column]   = '0;
      commit_arms[column] = 0;
      time_read[column]   = '0;
      valid_before        = 1'b0;
    end

    // A request stays valid until the cycle of its answer, so each access
    // is taken in the cycle in which valid rises
    always @(posedge clk) begin
      reg_req_t request;
      request = time_req[row*COLS+column];
      if (request.valid && !valid_before && request.write) begin
        if (request.addr == AddrCommitLo) commit_lo[column] = request.wdata;
        if (request.addr == AddrCommitHi) commit_hi[column] = request.wdata;
        if (request.addr == AddrCommitArm && request.wdata[0]) begin
          $display("tap_mesh: router %0d arm written at cycle %0d, time %h", column, cycles,
                   tile_time[row*COLS+column]);
          commit_arms[column]++;
        end
      end
      // TIME_LO answers with the time of the cycle that samples the read
      if (request.valid && !valid_before && !request.write && request.addr == AddrTimeLo) begin
        time_read[column] = tile_time[row*COLS+column];
      end
      valid_before = request.valid;
    end
  end

  // Epoch flips of the row, with the time and cycle that show them
  logic [TimeBits-1:0] flip_time [COLS];
  longint              flip_cycle[COLS];
  int                  flips     [COLS];

  for (genvar column = 0; column < COLS; column++) begin : g_flip_watch
    logic epoch_before;
    initial flips[column] = 0;
    always @(posedge clk) begin
      int tile;
      tile = row * COLS + column;
      if (rst_n[tile] && !$isunknown(epoch_before) && tile_epoch[tile] !== epoch_before) begin
        flips[column]++;
        flip_time[column]  = tile_time[tile];
        flip_cycle[column] = cycles;
      end
      epoch_before = tile_epoch[tile];
    end
  end

  task automatic hold_pins();
    if (tck_ps > 0) begin
      #(tck_ps);
    end else begin
      repeat (tck_half) @(posedge clk);
      #1;
    end
  endtask

  // remote_bitbang server
  //
  // Serves the chain of one row until OpenOCD quits or goes silent, and
  // returns OpenOCD's exit status when this testbench started it.
  task automatic serve(input logic start_openocd, input string command, input int port,
                       input int connect_wait_ms, output int exit_status);
    int pid = -1;
    int value;
    int bound;

    exit_status = 0;
    bound = bitbang_listen(port);
    if (bound < 0) begin
      fail($sformatf("cannot listen on 127.0.0.1:%0d", port));
      return;
    end
    if (start_openocd) begin
      $display("tap_mesh: running %s on port %0d", command, bound);
      pid = bitbang_spawn(command, bound);
      if (pid < 0) fail("cannot start OpenOCD");
    end else begin
      $display("tap_mesh: remote_bitbang on 127.0.0.1:%0d, waiting %0d s for OpenOCD", bound,
               connect_wait_ms / 1000);
    end
    if (!bitbang_accept(connect_wait_ms)) begin
      fail("no OpenOCD connected");
      if (pid >= 0) exit_status = bitbang_reap(pid, 0);
      return;
    end

    serving = 1'b1;
    forever begin
      value = bitbang_receive(60000);
      if (value < 0 || value == "Q") break;
      if (value >= "0" && value <= "7") begin
        tck[row] = value[2];
        tms[row] = value[1];
        tdi[row] = value[0];
        hold_pins();
      end else if (value == "R") begin
        bitbang_send(tdo[row] ? "1" : "0");
      end else if (value >= "r" && value <= "u") begin
        // TRST is the upper bit of the reset pair; SRST is not wired
        trst_n[row] = !(value == "t" || value == "u");
        hold_pins();
      end
    end
    serving = 1'b0;
    bitbang_close();
    if (pid >= 0) exit_status = bitbang_reap(pid, 10000);
    $display("tap_mesh: OpenOCD finished at cycle %0d with status %0d", cycles, exit_status);
  endtask

  // Expected table words and turn masks from the table file; the masks stay
  // at their reset value when the file has no turn line
  reg_data_t expected_turns[2];

  task automatic expected_table(output reg_data_t words[TableWords]);
    int    file;
    int    number = 0;
    string line;
    foreach (words[index]) words[index] = '0;
    expected_turns = '{32'h0A0A, 32'h0A0A};
    file = $fopen(TableFile, "r");
    if (file == 0) begin
      fail($sformatf("cannot read %s", TableFile));
      return;
    end
    while ($fgets(line, file)) begin
      string table_name;
      string ports;
      string primary;
      int entry, x_lo, x_hi, y_lo, y_hi;
      int table_index;
      int base;
      logic [4:0] port_set;
      number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "turn %h %h", expected_turns[0], expected_turns[1]) == 2) continue;
      if ($sscanf(line, "%s %d %d %d %d %d %s %s", table_name, entry, x_lo, x_hi, y_lo, y_hi, ports,
                  primary) != 8) begin
        fail($sformatf("%s:%0d: cannot read the line", TableFile, number));
        continue;
      end
      table_index = port_index(table_name[0]);
      port_set = '0;
      for (int position = 0; position < ports.len(); position++) begin
        port_set[port_index(ports[position])] = 1'b1;
      end
      base = (table_index * RectCount + entry) * 2;
      words[base] = {8'(y_hi), 8'(y_lo), 8'(x_hi), 8'(x_lo)};
      words[base+1] = {1'b1, 20'h0, 3'(port_index(primary[0])), 3'h0, port_set};
    end
    $fclose(file);
  endtask

  function automatic int port_index(byte name);
    case (name)
      "N": return 0;
      "E": return 1;
      "S": return 2;
      "W": return 3;
      default: return 4;
    endcase
  endfunction

  // The shadow bank is the one that is not live; both live is refused
  function automatic int shadow_bank(reg_data_t port_status);
    return (port_status[5:4] == 2'b10) ? 0 : 1;
  endfunction

  task automatic check_tables();
    reg_data_t expected[TableWords];
    reg_data_t value;
    logic      error;
    int        bank;
    int        mismatches;

    expected_table(expected);
    for (int column = 0; column < COLS; column++) begin
      int tile = row * COLS + column;
      apb_access(tile, 1'b0, AddrPortStatus, '0, value, error);
      bank = shadow_bank(value);
      mismatches = 0;
      for (int index = 0; index < TableWords; index++) begin
        reg_addr_t addr = reg_addr_t'(RegTableBase + bank * TableWords + index);
        reg_data_t want = (column == TableRouter) ? expected[index] : '0;
        // The rectangle of an entry that is not valid is never used, and
        // lny_load_table writes only the second word of such an entry
        if (column == TableRouter && index % 2 == 0 && !expected[index+1][31]) continue;
        apb_access(tile, 1'b0, addr, '0, value, error);
        if (error || value !== want) begin
          mismatches++;
          if (mismatches <= 4) begin
            fail($sformatf("router %0d table word %h: %h, expected %h", column, addr, value, want));
          end
        end
      end
      if (mismatches > 4) fail($sformatf("router %0d: %0d table words wrong", column, mismatches));
      if (column == TableRouter)
        for (int class_index = 0; class_index < 2; class_index++) begin
          reg_addr_t addr = reg_addr_t'(14'h0208 + 6 * bank + class_index);
          apb_access(tile, 1'b0, addr, '0, value, error);
          if (error || value !== expected_turns[class_index]) begin
            mismatches++;
            fail($sformatf("router %0d turn mask %h: %h, expected %h", column, addr, value,
                           expected_turns[class_index]));
          end
        end
      if (column == TableRouter && mismatches == 0) begin
        $display("tap_mesh: router %0d bank %0d holds the table of %s", column, bank, TableFile);
      end
    end
  endtask

  task automatic wait_for_time(logic [TimeBits-1:0] target);
    int first = row * COLS;
    while (tile_time[first] < target) @(posedge clk);
    #1;
  endtask

  initial begin
    int                  port;
    int                  connect_wait;
    int                  exit_status;
    logic                start_openocd;
    logic                check_commit;
    logic                timed;
    logic [TimeBits-1:0] commit_time;
    int                  idle_cycles;

    errors = 0;
    cycles = 0;
    if (!$value$plusargs("row=%d", row)) row = 0;
    if (!$value$plusargs("port=%d", port)) port = DefaultPort;
    if (!$value$plusargs("connect_wait=%d", connect_wait)) connect_wait = 300;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 4_000_000;
    if (!$value$plusargs("tck_half=%d", tck_half)) tck_half = DefaultTckHalf;
    if (!$value$plusargs("tck_ps=%d", tck_ps)) tck_ps = 0;

    // +quiet_rows stops the clocks of the other rows, which holds them in
    // reset and makes the run about four times faster
    for (int tile = 0; tile < TILES; tile++) begin
      clock_on[tile] = !$test$plusargs("quiet_rows") || (tile / COLS == row);
    end
    start_openocd = $test$plusargs("openocd");
    check_commit  = $test$plusargs("commit");
    timed         = $test$plusargs("timed");
    if (start_openocd) begin
      port = 0;
      if (!$value$plusargs("connect_wait=%d", connect_wait)) connect_wait = 30;
    end

    core_req = '0;
    mem_rsp = '0;
    apb_req = '0;
    tck = '0;
    tms = '1;
    tdi = '0;

    // Asynchronous resets need an edge
    trst_n = '1;
    rst_n = '1;
    #1;
    trst_n = '0;
    rst_n = '0;
    repeat (8) @(posedge clk);
    #1;

    // With +timed the tiles leave reset one cycle apart, so their times
    // agree only once the flood has set them
    if (timed) begin
      for (int tile = 0; tile < TILES; tile++) begin
        rst_n[tile] = clock_on[tile];
        @(posedge clk);
        #1;
      end
    end else begin
      rst_n = clock_on;
    end
    trst_n[row] = 1'b1;
    repeat (16) @(posedge clk);
    #1;

    if ($value$plusargs("idle=%d", idle_cycles)) begin
      longint start = bitbang_wall_ms();
      repeat (idle_cycles) @(posedge clk);
      $display("tap_mesh: %0d cycles in %0d ms", idle_cycles, bitbang_wall_ms() - start);
    end else begin
      serve(start_openocd, timed ? TimedBringUp : BringUp, port, connect_wait * 1000, exit_status);
      $display("tap_mesh: session of %0d TCK cycles, CFGACC scans per router %p, WAIT answers %p",
               tck_cycles, cfgacc_scans, cfgacc_waits);
    end

    if (start_openocd) begin
      for (int router = 0; router < COLS; router++) begin
        if (idcode_alone[router] == 0) fail($sformatf("router %0d: lny_idcode read no IDCODE", router));
      end
      $display("tap_mesh: %0d IDCODEs read", idcode_reads);
      check_tables();

      // The arm writes reach every router even while its time block
      // refuses them
      commit_time = timed ? time_read[TimeRouter] + CommitLead : CommitTime;
      if (timed) begin
        $display("tap_mesh: router %0d read time %h, commit expected at %h", TimeRouter,
                 time_read[TimeRouter], commit_time);
      end
      for (int router = 0; router < COLS; router++) begin
        if ({commit_hi[router], commit_lo[router]} != commit_time || commit_arms[router] == 0) begin
          fail($sformatf("router %0d: commit time %h, %0d arms", router,
                         {commit_hi[router], commit_lo[router]}, commit_arms[router]));
        end
      end

      if (check_commit) begin
        if (exit_status != 0) fail($sformatf("OpenOCD exit status %0d", exit_status));
        wait_for_time(commit_time + 16);
        for (int tile = 0; tile < TILES; tile++) begin
          if (timed && clock_on[tile] && !tile_time_valid[tile]) begin
            fail($sformatf("tile %0d: time not valid after the flood", tile));
          end
        end
        for (int router = 0; router < COLS; router++) begin
          if (flips[router] != 1 || flip_time[router] != commit_time) begin
            fail($sformatf("router %0d: %0d epoch flips, the last at time %h", router,
                           flips[router], flip_time[router]));
          end else begin
            $display("tap_mesh: router %0d committed at time %h in cycle %0d", router,
                     flip_time[router], flip_cycle[router]);
          end
          // Synced counters differ by one cycle at most
          if (flip_cycle[router] > flip_cycle[0] + 1 || flip_cycle[0] > flip_cycle[router] + 1) begin
            fail($sformatf("router %0d committed in cycle %0d, router 0 in cycle %0d", router,
                           flip_cycle[router], flip_cycle[0]));
          end
        end
      end else begin
        $display("tap_mesh: OpenOCD status %0d not judged, the commit is checked with +commit",
                 exit_status);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
