// APB4 driver of one tile and the bring-up that software runs on it

module tb_mesh_apb
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;
(
    input  int       tile_i,
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  localparam int ApbLimit = 64;
  localparam int TrainLimit = 40000;

  localparam reg_addr_t RegDeadMask = RegRouterBase + 14'h00A;
  localparam reg_addr_t RegTurnReq = RegRouterBase + 14'h008;
  localparam reg_addr_t RegTurnRsp = RegRouterBase + 14'h009;
  localparam reg_addr_t RegPortStatus = RegRouterBase + 14'h00C;
  localparam reg_addr_t RegReserve0 = RegRouterBase + 14'h000;
  localparam reg_addr_t RegTimeout = RegNiBase + 14'h000;

  function automatic reg_addr_t table_register(int bank, int table_index, int entry, int word);
    return RegTableBase + reg_addr_t'(((bank * 5 + table_index) * RectCount + entry) * 2 + word);
  endfunction

  int done_count;

  initial req_o = '0;

  task automatic access(input bit write, input reg_addr_t addr, input reg_data_t wdata,
                        output reg_data_t rdata, output bit error);
    int waited = 0;
    req_o.psel <= 1'b1;
    req_o.penable <= 1'b0;
    req_o.pwrite <= write;
    req_o.paddr <= {addr, 2'b00};
    req_o.pwdata <= wdata;
    req_o.pstrb <= 4'hF;
    req_o.pprot <= 3'd0;
    @(posedge clk_i);
    req_o.penable <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!rsp_i.pready && waited < ApbLimit && rst_ni);
    rdata = rsp_i.prdata;
    error = rsp_i.pslverr || !rsp_i.pready;
    if (!rsp_i.pready && rst_ni)
      fail($sformatf("tile %0d APB: no PREADY within %0d cycles at %h", tile_i, ApbLimit, addr));
    req_o.psel <= 1'b0;
    req_o.penable <= 1'b0;
  endtask

  task automatic write_register(input reg_addr_t addr, input reg_data_t data);
    reg_data_t rdata;
    bit        error;
    @(posedge clk_i);
    access(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("tile %0d APB: write of %h to %h answered with an error", tile_i,
                              data, addr));
  endtask

  task automatic read_register(input reg_addr_t addr, output reg_data_t data);
    bit error;
    @(posedge clk_i);
    access(1'b0, addr, '0, data, error);
    if (error) fail($sformatf("tile %0d APB: read of %h answered with an error", tile_i, addr));
  endtask

  // Every live link up and out of training
  task automatic wait_links(string why);
    for (int port = 0; port < 4; port++) begin
      reg_data_t status;
      int        polls = 0;
      if (!map.link_alive(tile_i, port)) continue;
      do begin
        repeat (16) @(posedge clk_i);
        read_register(link_register(port, 3), status);
        polls += 17;
      end while (!(status[0] && !status[1]) && polls < TrainLimit);
      if (!(status[0] && !status[1]))
        fail($sformatf("tile %0d port %s: link not up %s, STATUS %h", tile_i, port_name(port), why,
                       status));
    end
  endtask

  task automatic bring_up(string why);
    reg_data_t status;

    wait_links(why);

    // Latency other than the reset value needs a retrain
    if (link_latency != 8) begin
      for (int port = 0; port < 4; port++) begin
        if (!map.link_alive(tile_i, port)) continue;
        write_register(link_register(port, 1), reg_data_t'(link_latency));
        write_register(link_register(port, 0), 32'h3);
      end
      repeat (64) @(posedge clk_i);
      wait_links("after the latency change");
    end

    // Switch
    write_register(RegDeadMask, reg_data_t'(map.dead_mask(tile_i)));
    write_register(RegTurnReq, reg_data_t'(route.turn_mask[tile_i]));
    write_register(RegTurnRsp, reg_data_t'(route.turn_mask[tile_i]));

    // Tables: the own table, then the neighbours' tables on their sides
    for (int table_index = 0; table_index < 5; table_index++) begin
      int owner = (table_index == 4) ? tile_i : map.neighbour(tile_i, table_index);
      if (owner < 0 || !map.tile_alive(owner)) continue;
      // A later round also clears the entries that an earlier map used
      for (int entry = 0; entry < ((bring_up_round > 1) ? RectCount : route.rect_count[owner]);
           entry++) begin
        for (int word = 0; word < 2; word++) begin
          reg_data_t rdata;
          bit        error;
          bit        used = entry < route.rect_count[owner];
          if (!used && word == 0) continue;
          @(posedge clk_i);
          access(1'b1, table_register(table_bank, table_index, entry, word),
                 used ? route.entry_word(owner, entry, word) : '0, rdata, error);
          if (error)
            fail($sformatf("tile %0d: table bank %0d refused entry %0d of table %0d", tile_i,
                           table_bank, entry, table_index));
        end
      end
    end

    // Network interface
    write_register(RegTimeout, reg_data_t'(timeout_cycles));

    // The effective dead mask must match the map once every live link is up
    read_register(RegPortStatus, status);
    if (status[3:0] != map.dead_mask(tile_i))
      fail($sformatf("tile %0d: PORT_STATUS dead mask %b, expected %b", tile_i, status[3:0],
                     map.dead_mask(tile_i)));
    if (status[5:4] != 2'b00)
      fail($sformatf("tile %0d: PORT_STATUS bank_live %b before any commit, expected 00", tile_i,
                     status[5:4]));
  endtask

  // A read in the first cycle after reset
  task automatic probe_after_reset();
    reg_data_t rdata;
    bit        error;
    access(1'b0, RegTimeout, '0, rdata, error);
    scoreboard.event_points.sample(5);
    if (error || rdata != 32'h0001_0000)
      fail($sformatf("tile %0d: TIMEOUT read in the first cycle after reset gave %h error %0d",
                     tile_i, rdata, error));
  endtask

  // Bring-up after reset, and again whenever a test starts a new round
  initial begin
    int round;
    round = 0;
    forever begin
      wait (phase == PhaseTrain && bring_up_round > round);
      round = bring_up_round;
      if (map.tile_alive(tile_i)) begin
        bring_up("after reset");
        configured++;
      end
    end
  end

  // Tile reset under traffic
  initial begin
    wait (phase == PhaseTrain);
    if (reset_tile == tile_i) begin
      forever begin
        @(posedge clk_i);
        if (probe_armed && probe_tile == tile_i && !rst_ni) begin
          probe_after_reset();
          bring_up("after the tile reset");
          tile_in_reset.delete(tile_i);
          break;
        end
      end
    end
  end

  // Register accesses that tests ask for
  initial begin
    wait (phase >= PhaseTraffic);
    forever begin
      repeat (8) @(posedge clk_i);
      while (rst_ni && register_ops.exists(tile_i) && register_ops[tile_i].size() > 0) begin
        register_op operation;
        reg_data_t  rdata;
        operation = register_ops[tile_i].pop_front();
        @(posedge clk_i);
        access(operation.write, operation.addr, operation.data, rdata, operation.error);
        if (!operation.write) operation.data = rdata;
        operation.done = 1;
      end
    end
  end

endmodule
