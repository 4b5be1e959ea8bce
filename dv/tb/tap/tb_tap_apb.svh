// APB manager of each tile, included in tb_tap

int apb_running = 0;
bit apb_hold[Taps] = '{default: 0};
bit apb_busy[Taps] = '{default: 0};

// One transfer. A core reset ends it at once.
task automatic apb_transfer(int tile, logic write, int addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error, output logic aborted);
  apb_req_t           request;
  int                 waited;
  aborted = 1'b0;
  error = 1'b0;
  rdata = '0;
  while (apb_busy[tile]) begin
    tile_edge(tile);
    #1;
  end
  apb_busy[tile] = 1'b1;
  request = '0;
  request.psel = 1'b1;
  request.paddr = ApbAddrBits'(addr * 4);
  request.pwrite = write;
  request.pwdata = write ? wdata : 32'($urandom());
  request.pstrb = write ? 4'hF : 4'h0;
  scoreboard.apb_start(tile, write, addr, wdata);
  apb_req[tile] = request;
  tile_edge(tile);
  #1;
  request.penable = 1'b1;
  apb_req[tile] = request;
  waited = 0;
  forever begin
    tile_edge(tile);
    if (!rst_n[tile]) begin
      aborted = 1'b1;
      break;
    end
    if (apb_rsp[tile].pready) begin
      rdata = apb_rsp[tile].prdata;
      error = apb_rsp[tile].pslverr;
      break;
    end
    waited++;
    if (waited > ApbWaitLimit) begin
      fail($sformatf("tile %0d: no PREADY for word %h", tile, addr));
      aborted = 1'b1;
      break;
    end
  end
  #1;
  apb_req[tile] = '0;
  scoreboard.apb_end(tile);
  apb_busy[tile] = 1'b0;
  apb_transfers++;
endtask

// Transfer with its answer checked against the model
task automatic apb_check(int tile, logic write, int addr, logic [31:0] wdata);
  logic [31:0] rdata;
  logic        error;
  logic        aborted;
  logic        expect_error;
  logic [31:0] expect_data;
  if (expected_target(addr) == TargetGlobal) begin
    expect_error = !(addr == AddrScratch || addr == AddrTapStatus ||
                     (!write && addr <= AddrMeshMax));
    case (addr)
      AddrIdcode:    expect_data = scoreboard.idcode[tile];
      AddrTileXy:    expect_data = 32'(scoreboard.tile_xy[tile]);
      AddrMeshMax:   expect_data = 32'(scoreboard.mesh_max[tile]);
      AddrTapStatus: expect_data = 32'(scoreboard.fault[tile]);
      default:       expect_data = scoreboard.scratch[tile];
    endcase
  end else begin
    expect_error = target_errors(addr) || expect_timeout(addr);
    expect_data  = scoreboard.stored(tile, addr);
  end

  apb_transfer(tile, write, addr, wdata, rdata, error, aborted);
  if (aborted) return;

  if (error !== expect_error) begin
    fail($sformatf("tile %0d APB %s word %h: PSLVERR %b, expected %b", tile,
                   write ? "write" : "read", addr, error, expect_error));
  end
  if (!write && !expect_error && rdata !== expect_data) begin
    fail($sformatf("tile %0d APB read word %h: %h, expected %h", tile, addr, rdata, expect_data));
  end
  if (write && !expect_error && addr == AddrScratch) scoreboard.scratch[tile] = wdata;
endtask

// Background traffic in the link block, which the TAP tests leave alone
task automatic apb_traffic(int tile);
  while (traffic_on) begin
    int addr;
    if (!rst_n[tile] || apb_hold[tile]) begin
      tile_edge(tile);
      #1;
      continue;
    end
    addr = 'h0100 + $urandom_range('hFF);
    if (expect_timeout(addr) && $urandom_range(7) != 0) addr ^= 1;
    apb_check(tile, 1'($urandom()), addr, $urandom());
    repeat ($urandom_range(6)) tile_edge(tile);
    #1;
  end
  apb_running--;
endtask

task automatic start_traffic();
  traffic_on = 1'b1;
  apb_running += Taps;
  for (int t = 0; t < Taps; t++) begin
    automatic int tile = t;
    fork
      apb_traffic(tile);
    join_none
  end
endtask

task automatic stop_traffic();
  traffic_on = 1'b0;
  wait (apb_running == 0);
endtask
