// Gate-level run of the routed small router at the centre of a plus of four
// RTL routers: link training, a register read, and traffic through all five
// ports, with every output of the netlist checked for X after reset

`timescale 1ps / 1ps

module tb_gls;
  import lny_pkg::*;

  localparam int Period = 2604;
  localparam int Flight = 100;
  localparam logic [PhaseBits-1:0] Phase = PhaseBits'((64 * Flight) / Period);
  localparam int Neighbours = MeshPorts;
  localparam int LinkTimeout = 3000;
  localparam int StartTimeout = 70000;
  localparam int RunTimeout = 80000;
  localparam int TimeFlood = 200;
  localparam int XCheckDelay = 16;
  localparam logic [31:0] IdcodeSmall = 32'h2000_2001;

  logic clk;
  logic rst_n;
  logic trst_n;
  int   cycle;
  int   errors;
  bit   x_check;

  // Tile coordinates: the netlist at (1, 1), neighbour p across its port p
  function automatic tile_xy_t side_xy(int port);
    case (port)
      int'(PORT_N): return '{x: coord_t'(1), y: coord_t'(0)};
      int'(PORT_E): return '{x: coord_t'(2), y: coord_t'(1)};
      int'(PORT_S): return '{x: coord_t'(1), y: coord_t'(2)};
      default:      return '{x: coord_t'(0), y: coord_t'(1)};
    endcase
  endfunction

  localparam tile_xy_t CentreXy = '{x: coord_t'(1), y: coord_t'(1)};
  localparam tile_xy_t MeshMax = '{x: coord_t'(2), y: coord_t'(2)};

  // Delays of the layout, where the run names them
  initial begin
    string sdf_file;
    if ($value$plusargs("sdf=%s", sdf_file)) $sdf_annotate(sdf_file, u_centre);
  end

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 499) $display("cycle %0d", cycle + 1);
  end

  // Centre: the routed netlist
  link_wires_t [MeshPorts-1:0] centre_tx;
  logic        [MeshPorts-1:0] centre_tx_clk;
  link_wires_t [MeshPorts-1:0] centre_rx;
  logic        [MeshPorts-1:0] centre_rx_clk;
  axi_req_t                    centre_core_req;
  axi_rsp_t                    centre_core_rsp;
  axi_req_t                    centre_mem_req;
  axi_rsp_t                    centre_mem_rsp;
  apb_req_t                    centre_apb_req;
  apb_rsp_t                    centre_apb_rsp;
  logic                        centre_tdo;
  logic                        centre_irq;
  logic                        centre_sched_tx_ready;
  logic                        centre_sched_rx_valid;
  sched_rx_t                   centre_sched_rx;

  lny_router_gates u_centre (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tile_xy_i       (CentreXy),
      .mesh_max_i      (MeshMax),
      .link_tx_o       (centre_tx),
      .link_tx_clk_o   (centre_tx_clk),
      .link_rx_i       (centre_rx),
      .link_rx_clk_i   (centre_rx_clk),
      .link_phase_i    ({MeshPorts{Phase}}),
      .core_req_i      (centre_core_req),
      .core_rsp_o      (centre_core_rsp),
      .mem_req_o       (centre_mem_req),
      .mem_rsp_i       (centre_mem_rsp),
      .apb_req_i       (centre_apb_req),
      .apb_rsp_o       (centre_apb_rsp),
      .tck_i           (1'b0),
      .tms_i           (1'b1),
      .tdi_i           (1'b0),
      .trst_ni         (trst_n),
      .tdo_o           (centre_tdo),
      .irq_o           (centre_irq),
      .sched_tx_valid_i(1'b0),
      .sched_tx_i      ('0),
      .sched_tx_ready_o(centre_sched_tx_ready),
      .sched_rx_valid_o(centre_sched_rx_valid),
      .sched_rx_o      (centre_sched_rx),
      .sched_rx_ready_i(1'b1)
  );

  tb_gls_core u_centre_core (
      .clk_i(clk),
      .req_o(centre_core_req),
      .rsp_i(centre_core_rsp)
  );

  tb_gls_sram u_centre_sram (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (centre_mem_req),
      .rsp_o (centre_mem_rsp)
  );

  // Neighbours: RTL routers, each with its own core and SRAM. Their links
  // away from the centre have no partner and stay down.
  link_wires_t [Neighbours-1:0][MeshPorts-1:0] side_tx;
  logic        [Neighbours-1:0][MeshPorts-1:0] side_tx_clk;
  link_wires_t [Neighbours-1:0][MeshPorts-1:0] side_rx;
  logic        [Neighbours-1:0][MeshPorts-1:0] side_rx_clk;
  axi_req_t    [Neighbours-1:0]                side_core_req;
  axi_rsp_t    [Neighbours-1:0]                side_core_rsp;
  axi_req_t    [Neighbours-1:0]                side_mem_req;
  axi_rsp_t    [Neighbours-1:0]                side_mem_rsp;

  for (genvar side = 0; side < Neighbours; side++) begin : g_side
    localparam int Facing = side ^ 2;

    for (genvar port = 0; port < MeshPorts; port++) begin : g_port
      if (port == Facing) begin : g_linked
        assign #Flight side_rx[side][port] = centre_tx[side];
        assign #Flight side_rx_clk[side][port] = centre_tx_clk[side];
        assign #Flight centre_rx[side] = side_tx[side][port];
        assign #Flight centre_rx_clk[side] = side_tx_clk[side][port];
      end else begin : g_open
        assign side_rx[side][port] = '0;
        assign side_rx_clk[side][port] = 1'b0;
      end
    end

    lny_router u_router (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .tile_xy_i       (side_xy(side)),
        .mesh_max_i      (MeshMax),
        .link_tx_o       (side_tx[side]),
        .link_tx_clk_o   (side_tx_clk[side]),
        .link_rx_i       (side_rx[side]),
        .link_rx_clk_i   (side_rx_clk[side]),
        .link_phase_i    ({MeshPorts{Phase}}),
        .core_req_i      (side_core_req[side]),
        .core_rsp_o      (side_core_rsp[side]),
        .mem_req_o       (side_mem_req[side]),
        .mem_rsp_i       (side_mem_rsp[side]),
        .apb_req_i       ('0),
        .apb_rsp_o       (),
        .tck_i           (1'b0),
        .tms_i           (1'b1),
        .tdi_i           (1'b0),
        .trst_ni         (trst_n),
        .tdo_o           (),
        .irq_o           (),
        .sched_tx_valid_i(1'b0),
        .sched_tx_i      ('0),
        .sched_tx_ready_o(),
        .sched_rx_valid_o(),
        .sched_rx_o      (),
        .sched_rx_ready_i(1'b1)
    );

    tb_gls_core u_core (
        .clk_i(clk),
        .req_o(side_core_req[side]),
        .rsp_i(side_core_rsp[side])
    );

    tb_gls_sram u_sram (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (side_mem_req[side]),
        .rsp_o (side_mem_rsp[side])
    );
  end

  // Every output of the netlist must be known from a few cycles after
  // reset. Data fields count only while their valid is set.
  function automatic string unknown_outputs();
    string names;
    names = "";
    if ($isunknown(centre_tx)) names = {names, " link_tx_o"};
    if ($isunknown(centre_tx_clk)) names = {names, " link_tx_clk_o"};
    if ($isunknown(centre_tdo)) names = {names, " tdo_o"};
    if ($isunknown(centre_irq)) names = {names, " irq_o"};
    if ($isunknown(centre_sched_tx_ready)) names = {names, " sched_tx_ready_o"};
    if ($isunknown(centre_sched_rx_valid)) names = {names, " sched_rx_valid_o"};
    if ($isunknown({centre_apb_rsp.pready, centre_apb_rsp.pslverr}))
      names = {names, " apb_rsp_o.pready/pslverr"};
    if ($isunknown({centre_core_rsp.aw_ready, centre_core_rsp.w_ready, centre_core_rsp.b_valid,
                    centre_core_rsp.ar_ready, centre_core_rsp.r_valid}))
      names = {names, " core_rsp_o handshakes"};
    if ($isunknown({centre_mem_req.aw_valid, centre_mem_req.w_valid, centre_mem_req.b_ready,
                    centre_mem_req.ar_valid, centre_mem_req.r_ready}))
      names = {names, " mem_req_o handshakes"};
    if (centre_core_rsp.b_valid && $isunknown(centre_core_rsp.b)) names = {names, " core_rsp_o.b"};
    if (centre_core_rsp.r_valid && $isunknown(centre_core_rsp.r)) names = {names, " core_rsp_o.r"};
    if (centre_mem_req.aw_valid && $isunknown(centre_mem_req.aw)) names = {names, " mem_req_o.aw"};
    if (centre_mem_req.w_valid && $isunknown(centre_mem_req.w)) names = {names, " mem_req_o.w"};
    if (centre_mem_req.ar_valid && $isunknown(centre_mem_req.ar)) names = {names, " mem_req_o.ar"};
    if (centre_sched_rx_valid && $isunknown(centre_sched_rx)) names = {names, " sched_rx_o"};
    if (centre_apb_rsp.pready && $isunknown(centre_apb_rsp.prdata))
      names = {names, " apb_rsp_o.prdata"};
    return names;
  endfunction

  int idle_unknown_cycles;
  int idle_unknown_fields[string];

  always @(negedge clk) begin
    if (x_check) begin
      string names;
      names = unknown_outputs();
      if (names != "") begin
        errors++;
        if (errors <= 10) $error("cycle %0d: X on outputs of the netlist:%s", cycle, names);
      end
      if ($isunknown({centre_core_rsp, centre_mem_req, centre_sched_rx, centre_apb_rsp}))
        idle_unknown_cycles++;
      if ($isunknown(centre_core_rsp)) idle_unknown_fields["core_rsp_o"]++;
      if ($isunknown(centre_mem_req)) idle_unknown_fields["mem_req_o"]++;
      if ($isunknown(centre_sched_rx)) idle_unknown_fields["sched_rx_o"]++;
      if ($isunknown(centre_apb_rsp)) idle_unknown_fields["apb_rsp_o"]++;
    end
  end

  // APB access on the netlist, driven 100 ps after the rising edge
  task automatic apb_access(input bit write, input logic [RegAddrBits-1:0] word,
                            input reg_data_t wdata, output reg_data_t rdata, output bit slverr);
    apb_req_t request;
    request = '0;
    request.paddr = {word, 2'b00};
    request.psel = 1'b1;
    request.pwrite = write;
    request.pwdata = wdata;
    request.pstrb = '1;
    centre_apb_req <= #400 request;
    @(posedge clk);
    request.penable = 1'b1;
    centre_apb_req <= #400 request;
    do @(posedge clk); while (!centre_apb_rsp.pready);
    rdata = centre_apb_rsp.prdata;
    slverr = centre_apb_rsp.pslverr;
    centre_apb_req <= #400 '0;
  endtask

  task automatic check_register(input logic [RegAddrBits-1:0] word, input reg_data_t expected,
                                input string name);
    reg_data_t value;
    bit        slverr;
    apb_access(1'b0, word, '0, value, slverr);
    if (slverr || value !== expected) begin
      errors++;
      $error("%s reads %h (error %0d), expected %h", name, value, slverr, expected);
    end else begin
      $display("cycle %0d: %s reads %h", cycle, name, value);
    end
  endtask

  // Link status of each port of the netlist, polled until up
  task automatic wait_links();
    for (int port = 0; port < MeshPorts; port++) begin
      reg_data_t status;
      bit        slverr;
      forever begin
        apb_access(1'b0, RegAddrBits'(14'h0100 + 64 * port + 3), '0, status, slverr);
        if (!slverr && status[0] === 1'b1) break;
        if (cycle > LinkTimeout) begin
          errors++;
          $error("link %0d of the netlist not up after %0d cycles (status %h)", port, cycle,
                 status);
          return;
        end
        repeat (32) @(posedge clk);
      end
      $display("cycle %0d: link %0d of the netlist is up", cycle, port);
    end
  endtask

  // The NI takes no AR or AW until one TIMEOUT (65,536 cycles at reset)
  // after its time became valid. The neighbours' waits end shortly after
  // ours, and their cores hold their requests until then.
  task automatic wait_start();
    reg_data_t status;
    bit        slverr;
    forever begin
      apb_access(1'b0, 14'h0304, '0, status, slverr);
      if (!slverr && status[5] === 1'b0) break;
      if (cycle > StartTimeout) begin
        errors++;
        $error("NI of the netlist still in its start wait after %0d cycles (status %h)", cycle,
               status);
        return;
      end
      repeat (256) @(posedge clk);
    end
    $display("cycle %0d: the NI of the netlist takes requests", cycle);
  endtask

  function automatic axi_addr_t tile_address(tile_xy_t tile, int offset);
    axi_addr_t address;
    address = '0;
    address[OffsetBits+:CoordBits] = tile.x;
    address[OffsetBits+CoordBits+:CoordBits] = tile.y;
    address[OffsetBits-1:0] = OffsetBits'(offset);
    return address;
  endfunction

  function automatic data_t pattern(int source, int target, int beat);
    data_t word;
    for (int part = 0; part < DataBits / 32; part++)
      word[32*part+:32] = {8'(source), 8'(target), 8'(beat), 8'(part)} ^ 32'h5a5a_0000;
    return word;
  endfunction

  // Write a burst, read it back and compare
  task automatic write_and_read(int source, tile_xy_t target, int target_index, int beats);
    data_t     written[$];
    data_t     returned[$];
    axi_resp_e resp;
    axi_addr_t address;
    axi_id_t   id;
    address = tile_address(target, 256 * source);
    id = axi_id_t'(source);
    for (int beat = 0; beat < beats; beat++) written.push_back(pattern(source, target_index, beat));
    if (source == Neighbours) u_centre_core.write(address, written, id, resp);
    else case (source)
      0: g_side[0].u_core.write(address, written, id, resp);
      1: g_side[1].u_core.write(address, written, id, resp);
      2: g_side[2].u_core.write(address, written, id, resp);
      default: g_side[3].u_core.write(address, written, id, resp);
    endcase
    if (resp != RESP_OKAY) begin
      errors++;
      $error("write from %0d to tile %0d answered %s", source, target_index, resp.name());
    end
    if (source == Neighbours) u_centre_core.read(address, beats, id, returned, resp);
    else case (source)
      0: g_side[0].u_core.read(address, beats, id, returned, resp);
      1: g_side[1].u_core.read(address, beats, id, returned, resp);
      2: g_side[2].u_core.read(address, beats, id, returned, resp);
      default: g_side[3].u_core.read(address, beats, id, returned, resp);
    endcase
    if (resp != RESP_OKAY || returned.size() != beats) begin
      errors++;
      $error("read from %0d of tile %0d answered %s with %0d beats", source, target_index,
             resp.name(), returned.size());
    end else begin
      foreach (returned[beat])
        if (returned[beat] !== written[beat]) begin
          errors++;
          $error("read from %0d of tile %0d, beat %0d: %h, expected %h", source, target_index, beat,
                 returned[beat], written[beat]);
        end
    end
    $display("cycle %0d: %0d beats from %0d to tile %0d written and read back", cycle, beats,
             source, target_index);
  endtask

  initial begin
    reg_data_t answer_data;
    bit        answer_error;
    errors = 0;
    cycle = 0;
    x_check = 0;
    idle_unknown_cycles = 0;
    centre_apb_req = '0;
    rst_n = 1'b0;
    trst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= #400 1'b1;
    trst_n <= #400 1'b1;
    repeat (XCheckDelay) @(posedge clk);
    x_check = 1;

    // Registers and training
    check_register(14'h0000, IdcodeSmall, "IDCODE");
    check_register(14'h0001, {16'h0, 8'(CentreXy.y), 8'(CentreXy.x)}, "TILE_XY");
    wait_links();

    // The netlist is the time root. No NI takes a request before its time
    // is valid, so the flood must reach every neighbour first.
    apb_access(1'b1, 14'h0400, 32'h1, answer_data, answer_error);
    if (answer_error) begin
      errors++;
      $error("ROOT write to the netlist refused");
    end
    repeat (TimeFlood) @(posedge clk);
    if (errors == 0) wait_start();

    // The centre's core to every neighbour: out through each mesh port, in
    // through the local port, answers back the other way
    if (errors == 0) begin
      for (int side = 0; side < Neighbours; side++)
        write_and_read(Neighbours, side_xy(side), side, 2);

      // Every neighbour to the centre's SRAM, and west to east straight through
      fork
        write_and_read(0, CentreXy, Neighbours, 2);
        write_and_read(1, CentreXy, Neighbours, 2);
        write_and_read(2, CentreXy, Neighbours, 2);
        write_and_read(3, side_xy(int'(PORT_E)), int'(PORT_E), 3);
      join
      write_and_read(3, CentreXy, Neighbours, 1);
    end

    $display("gls: %0d cycles, %0d errors, %0d cycles with X on an idle data field", cycle,
             errors, idle_unknown_cycles);
    foreach (idle_unknown_fields[name])
      $display("gls: X while idle on %s in %0d cycles", name, idle_unknown_fields[name]);
    if (errors == 0) $display("gls: PASS");
    else $error("gls: FAIL");
    $finish;
  end

  initial begin
    #(longint'(RunTimeout) * Period);
    $error("gls: FAIL, watchdog after %0d cycles", RunTimeout);
    $finish;
  end

endmodule
