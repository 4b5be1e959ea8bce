// Per-tile behaviour of the mesh testbench drivers and monitors

// The simulator emits the code of a process once per instance, so the
// driver modules, which exist once per tile or link, keep only their event
// controls and call these classes, whose code is built once.
package tb_mesh_agent_pkg;
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // AXI4 manager standing in for one tile's core
  class core_agent;
    int      tile;
    mesh_txn ar_queue[$];
    mesh_txn aw_queue[$];
    mesh_txn w_queue [$];
    int      w_beat;
    bit      was_in_reset;
    bit      probe_check;

    function new(int tile);
      this.tile = tile;
    endfunction

    function axi_ar_t ar_of(mesh_txn txn);
      axi_ar_t ar;
      ar.id = txn.id;
      ar.addr = txn.addr;
      ar.len = txn.len;
      ar.size = txn.size;
      ar.burst = txn.burst;
      return ar;
    endfunction

    function axi_aw_t aw_of(mesh_txn txn);
      axi_aw_t aw;
      aw.id = txn.id;
      aw.addr = txn.addr;
      aw.len = txn.len;
      aw.size = txn.size;
      aw.burst = txn.burst;
      aw.user = txn.op;
      return aw;
    endfunction

    function void queue_txn(mesh_txn txn);
      if (txn.write) begin
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
      end else begin
        ar_queue.push_back(txn);
      end
    endfunction

    // Request for the next cycle, from the request and response of this one
    function axi_req_t step(bit rst_n, axi_req_t req, axi_rsp_t rsp);
      axi_req_t next = req;

      if (!rst_n) begin
        mesh_txn probe;
        next = '0;
        if (!was_in_reset && phase >= PhaseTraffic) scoreboard.forget_tile(tile);
        ar_queue.delete();
        aw_queue.delete();
        w_queue.delete();
        w_beat = 0;
        was_in_reset = 1;
        probe_check = 0;

        // Present a read in the first cycle after reset
        if (probe_armed && probe_tile == tile && phase >= PhaseTraffic) begin
          probe = scoreboard.make(tile);
          if (probe != null && !probe.write) begin
            next.ar = ar_of(probe);
            next.ar_valid = 1'b1;
            ar_queue.push_back(probe);
            probe_check = 1;
          end else if (probe != null) begin
            queue_txn(probe);
          end
        end
        return next;
      end

      if (scoreboard == null) return '0;
      was_in_reset = 0;

      // Nothing is taken in the first cycle after reset
      if (probe_check) begin
        probe_check = 0;
        scoreboard.event_points.sample(4);
        if (rsp.ar_ready || rsp.aw_ready || rsp.w_ready)
          fail($sformatf("tile %0d: AXI ready high in the first cycle after reset", tile));
      end

      // Handshakes, AR before AW
      if (req.ar_valid && rsp.ar_ready) scoreboard.ar_taken(ar_queue.pop_front());
      if (req.aw_valid && rsp.aw_ready) scoreboard.aw_taken(aw_queue.pop_front());
      if (req.w_valid && rsp.w_ready) begin
        w_beat++;
        if (w_beat == w_queue[0].wdata.size()) begin
          w_queue[0].w_cycle = cycle;
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (rsp.r_valid && req.r_ready) scoreboard.r_beat(tile, rsp.r);
      if (rsp.b_valid && req.b_ready) scoreboard.b_taken(tile, rsp.b);

      // Injection figures
      if (rate_window) begin
        rate_cycles[tile] = rate_cycles.exists(tile) ? rate_cycles[tile] + 1 : 1;
        if (!rate_offered.exists(tile)) rate_offered[tile] = 0;
        if (!rate_accepted.exists(tile)) rate_accepted[tile] = 0;
        if (req.ar_valid || req.aw_valid) rate_offered[tile]++;
        rate_accepted[tile] += longint'(req.ar_valid && rsp.ar_ready) +
            longint'(req.aw_valid && rsp.aw_ready);
      end

      // Directed requests of a test, then new random ones
      if (phase == PhaseTraffic && directed.exists(tile) && directed[tile].size() > 0)
        queue_txn(directed[tile].pop_front());
      else if (phase == PhaseTraffic && !stop_traffic && scoreboard.issued[tile] < txns_per_tile &&
          scoreboard.outstanding[tile] < max_outstanding &&
          (core_queue_limit == 0 || ar_queue.size() + aw_queue.size() < core_queue_limit) &&
          chance(load_permille)) begin
        mesh_txn txn;
        txn = scoreboard.make(tile);
        if (txn != null) queue_txn(txn);
      end

      // Channels hold their payload until taken
      if (!(req.ar_valid && !rsp.ar_ready)) begin
        next.ar_valid = 1'b0;
        if (ar_queue.size() > 0 && !chance(core_stall_permille)) begin
          next.ar_valid = 1'b1;
          next.ar = ar_of(ar_queue[0]);
        end
      end
      if (!(req.aw_valid && !rsp.aw_ready)) begin
        next.aw_valid = 1'b0;
        if (aw_queue.size() > 0 && !chance(core_stall_permille)) begin
          next.aw_valid = 1'b1;
          next.aw = aw_of(aw_queue[0]);
        end
      end
      if (!(req.w_valid && !rsp.w_ready)) begin
        next.w_valid = 1'b0;
        if (w_queue.size() > 0 && !chance(core_stall_permille)) begin
          next.w_valid = 1'b1;
          next.w.data = w_queue[0].wdata[w_beat];
          next.w.strb = w_queue[0].wstrb[w_beat];
          next.w.last = (w_beat == w_queue[0].wdata.size() - 1);
        end
      end
      next.r_ready = !chance(core_stall_permille);
      next.b_ready = !chance(core_stall_permille);
      return next;
    endfunction

    // Handshake trace, for debugging
    function void trace(bit rst_n, axi_req_t req, axi_rsp_t rsp);
      if (trace_tile != tile || !rst_n) return;
      if (req.ar_valid && rsp.ar_ready)
        $display("cycle %0d tile %0d core AR id %0d addr %h len %0d", cycle, tile, req.ar.id,
                 req.ar.addr, req.ar.len);
      if (req.aw_valid && rsp.aw_ready)
        $display("cycle %0d tile %0d core AW id %0d addr %h len %0d user %0d", cycle, tile,
                 req.aw.id, req.aw.addr, req.aw.len, req.aw.user);
      if (rsp.r_valid && req.r_ready)
        $display("cycle %0d tile %0d core R id %0d resp %0d last %0d", cycle, tile, rsp.r.id,
                 rsp.r.resp, rsp.r.last);
      if (rsp.b_valid && req.b_ready)
        $display("cycle %0d tile %0d core B id %0d resp %0d", cycle, tile, rsp.b.id, rsp.b.resp);
    endfunction
  endclass

  // Tile SRAM behind the NI's AXI4 manager port, with random latency and stalls
  class sram_agent;
    typedef struct {
      axi_aw_t aw;
      int      beat;
    } write_burst_t;

    typedef struct {
      axi_ar_t ar;
      longint  due;
    } read_burst_t;

    typedef struct {
      axi_id_t id;
      longint  due;
    } write_done_t;

    int           tile;
    write_burst_t write_bursts[$];
    axi_w_t       write_beats [$];
    read_burst_t  read_bursts [$];
    write_done_t  write_dones [$];
    int           read_beat;
    longint       local_cycle;
    longint       last_read_due;
    longint       last_write_due;

    function new(int tile);
      this.tile = tile;
    endfunction

    function longint due_after(longint last_due);
      longint due = local_cycle + 1 + longint'($urandom % (sram_latency + 1));
      return (due > last_due) ? due : last_due;
    endfunction

    function void check_request(axi_addr_t addr, logic [2:0] size, logic [1:0] burst, axi_id_t id,
                                string channel);
      if (size != SizeFull || burst != BurstIncr || id != '0)
        fail($sformatf("tile %0d SRAM: %s with size %0d burst %0d id %0d", tile, channel, size,
                       burst, id));
      if ((addr >> OffsetBits) != 0)
        fail($sformatf("tile %0d SRAM: %s address %h beyond the tile offset", tile, channel,
                       addr));
    endfunction

    // Perform whole write beats as soon as their burst is known
    function void drain_writes();
      while (write_bursts.size() > 0 && write_beats.size() > 0) begin
        axi_w_t w = write_beats.pop_front();
        longint beat = beat_of(write_bursts[0].aw.addr) + write_bursts[0].beat;
        sram.write(tile, beat, w.data, w.strb);
        scoreboard.beat_performed(tile, beat, w.data, w.strb);
        write_bursts[0].beat++;
        if (w.last != (write_bursts[0].beat == int'(write_bursts[0].aw.len) + 1))
          fail($sformatf("tile %0d SRAM: WLAST at beat %0d of a %0d-beat burst", tile,
                         write_bursts[0].beat, int'(write_bursts[0].aw.len) + 1));
        if (w.last || write_bursts[0].beat > int'(write_bursts[0].aw.len)) begin
          write_done_t done;
          done.id = write_bursts[0].aw.id;
          done.due = due_after(last_write_due);
          last_write_due = done.due;
          write_dones.push_back(done);
          void'(write_bursts.pop_front());
        end
      end
    endfunction

    // Response for the next cycle, from the request and response of this one
    function axi_rsp_t step(bit rst_n, axi_req_t req, axi_rsp_t rsp);
      axi_rsp_t next = rsp;

      if (!rst_n) begin
        write_bursts.delete();
        write_beats.delete();
        read_bursts.delete();
        write_dones.delete();
        read_beat = 0;
        last_read_due = 0;
        last_write_due = 0;
        return '0;
      end
      if (sram == null) return '0;
      local_cycle++;

      // Handshakes
      if (req.aw_valid && rsp.aw_ready) begin
        write_burst_t burst;
        check_request(req.aw.addr, req.aw.size, req.aw.burst, req.aw.id, "AW");
        burst.aw = req.aw;
        burst.beat = 0;
        write_bursts.push_back(burst);
      end
      if (req.w_valid && rsp.w_ready) write_beats.push_back(req.w);
      drain_writes();
      if (req.ar_valid && rsp.ar_ready) begin
        read_burst_t burst;
        check_request(req.ar.addr, req.ar.size, req.ar.burst, req.ar.id, "AR");
        burst.ar = req.ar;
        burst.due = due_after(last_read_due);
        last_read_due = burst.due;
        read_bursts.push_back(burst);
      end
      if (rsp.b_valid && req.b_ready) void'(write_dones.pop_front());
      if (rsp.r_valid && req.r_ready) begin
        read_beat++;
        if (read_beat > int'(read_bursts[0].ar.len)) begin
          void'(read_bursts.pop_front());
          read_beat = 0;
        end
      end

      // Ready with random stalls
      next.aw_ready = !chance(sram_stall_permille) && !sram_hold.exists(tile);
      next.w_ready = !chance(sram_stall_permille) && !sram_hold.exists(tile);
      next.ar_ready = !chance(sram_stall_permille) && !sram_hold.exists(tile);

      // Responses in order, held until taken
      if (!(rsp.b_valid && !req.b_ready)) begin
        next.b_valid = 1'b0;
        if (write_dones.size() > 0 && write_dones[0].due <= local_cycle &&
            !chance(sram_stall_permille)) begin
          next.b_valid = 1'b1;
          next.b.id = write_dones[0].id;
          next.b.resp = RESP_OKAY;
        end
      end
      if (!(rsp.r_valid && !req.r_ready)) begin
        next.r_valid = 1'b0;
        if (read_bursts.size() > 0 && read_bursts[0].due <= local_cycle &&
            !chance(sram_stall_permille)) begin
          next.r_valid = 1'b1;
          next.r.id = read_bursts[0].ar.id;
          next.r.data = sram.read(tile, beat_of(read_bursts[0].ar.addr) + read_beat);
          next.r.resp = RESP_OKAY;
          next.r.last = (read_beat == int'(read_bursts[0].ar.len));
        end
      end
      return next;
    endfunction

    // Handshake trace, for debugging
    function void trace(bit rst_n, axi_req_t req, axi_rsp_t rsp);
      if (trace_tile != tile || !rst_n) return;
      if (req.ar_valid && rsp.ar_ready)
        $display("cycle %0d tile %0d mem AR addr %h len %0d", cycle, tile, req.ar.addr,
                 req.ar.len);
      if (req.aw_valid && rsp.aw_ready)
        $display("cycle %0d tile %0d mem AW addr %h len %0d", cycle, tile, req.aw.addr,
                 req.aw.len);
      if (rsp.r_valid && req.r_ready)
        $display("cycle %0d tile %0d mem R last %0d", cycle, tile, rsp.r.last);
      if (rsp.b_valid && req.b_ready) $display("cycle %0d tile %0d mem B", cycle, tile);
    endfunction
  endclass

  // One APB access, or a wait, of a register sequence
  typedef enum int {
    ApbWrite,
    ApbTable,
    ApbPoll,
    ApbIdle,
    ApbStatus,
    ApbProbe,
    ApbTest
  } apb_step_e;

  class apb_step;
    apb_step_e kind;
    bit        write;
    reg_addr_t addr;
    reg_data_t data;
    int        cycles;
    int        port;
    int        table_index;
    int        entry;
    bit        at_once;
    string     why;
    register_op operation;
  endclass

  // Register sequences that software runs on one tile, and their checks
  class apb_agent;
    localparam reg_addr_t RegDeadMask = RegRouterBase + 14'h00A;
    localparam reg_addr_t RegTurnReq = RegRouterBase + 14'h008;
    localparam reg_addr_t RegTurnRsp = RegRouterBase + 14'h009;
    localparam reg_addr_t RegPortStatus = RegRouterBase + 14'h00C;
    localparam reg_addr_t RegTimeout = RegNiBase + 14'h000;
    localparam reg_addr_t RegDrain = RegTimeBase + 14'h00D;

    int      tile;
    apb_step steps[$];
    bit      brought_up;
    bit      after_reset;
    int      edges_taken;

    function new(int tile);
      this.tile = tile;
    endfunction

    function reg_addr_t table_register(int bank, int table_index, int entry, int word);
      return RegTableBase + reg_addr_t'(((bank * 5 + table_index) * RectCount + entry) * 2 + word);
    endfunction

    function apb_step add(apb_step_e kind, bit write, reg_addr_t addr, reg_data_t data);
      apb_step step = new();
      step.kind = kind;
      step.write = write;
      step.addr = addr;
      step.data = data;
      steps.push_back(step);
      return step;
    endfunction

    // Every live link up and out of training
    function void wait_links(string why);
      for (int port = 0; port < 4; port++) begin
        apb_step step;
        if (!map.link_alive(tile, port)) continue;
        step = add(ApbPoll, 1'b0, link_register(port, 3), '0);
        step.port = port;
        step.why = why;
      end
    endfunction

    function void bring_up(string why);
      apb_step step;

      brought_up = 1;
      wait_links(why);

      // Latency other than the reset value needs a retrain
      if (link_latency != 8) begin
        for (int port = 0; port < 4; port++) begin
          if (!map.link_alive(tile, port)) continue;
          void'(add(ApbWrite, 1'b1, link_register(port, 1), reg_data_t'(link_latency)));
          void'(add(ApbWrite, 1'b1, link_register(port, 0), 32'h3));
        end
        step = add(ApbIdle, 1'b0, '0, '0);
        step.cycles = 64;
        wait_links("after the latency change");
      end

      // Switch
      void'(add(ApbWrite, 1'b1, RegDeadMask, reg_data_t'(map.dead_mask(tile))));
      void'(add(ApbWrite, 1'b1, RegTurnReq, reg_data_t'(route.turn_mask[tile])));
      void'(add(ApbWrite, 1'b1, RegTurnRsp, reg_data_t'(route.turn_mask[tile])));

      // Tables: the own table, then the neighbours' tables on their sides
      for (int table_index = 0; table_index < 5; table_index++) begin
        int owner = (table_index == 4) ? tile : map.neighbour(tile, table_index);
        if (owner < 0 || !map.tile_alive(owner)) continue;
        // A later round also clears the entries that an earlier map used
        for (int entry = 0; entry < ((bring_up_round > 1) ? RectCount : route.rect_count[owner]);
             entry++) begin
          for (int word = 0; word < 2; word++) begin
            bit used = entry < route.rect_count[owner];
            if (!used && word == 0) continue;
            step = add(ApbTable, 1'b1, table_register(table_bank, table_index, entry, word),
                       used ? route.entry_word(owner, entry, word) : '0);
            step.table_index = table_index;
            step.entry = entry;
          end
        end
      end

      // Network interface, then the drain interval, which DRAIN refuses below TIMEOUT
      void'(add(ApbWrite, 1'b1, RegTimeout, reg_data_t'(timeout_cycles)));
      void'(add(ApbWrite, 1'b1, RegDrain, reg_data_t'(drain_interval())));

      // The effective dead mask must match the map once every live link is up
      void'(add(ApbStatus, 1'b0, RegPortStatus, '0));

      // The root floods the time base, because an NI takes no request before
      // its time is valid. The sync reaches each tile as its links come up. A
      // tile brought up after its own reset takes its time from its neighbours.
      if (!after_reset && tile == time_root()) void'(add(ApbWrite, 1'b1, RegTimeBase, 32'h1));
    endfunction

    // The centre tile, or the first live one if that one is dead
    function int time_root();
      int root = (rows / 2) * cols + cols / 2;
      if (map.tile_alive(root)) return root;
      for (int t = 0; t < rows * cols; t++) if (map.tile_alive(t)) return t;
      return root;
    endfunction

    // A register access that a test asks for
    function void test_access(register_op operation, bit at_once);
      apb_step step = add(ApbTest, operation.write, operation.addr, operation.data);
      step.operation = operation;
      step.at_once = at_once;
    endfunction

    // A read in the first cycle after reset
    function void probe_after_reset();
      apb_step step = add(ApbProbe, 1'b0, RegTimeout, '0);
      after_reset = 1;
      step.at_once = 1;
    endfunction

    function bit link_up(reg_data_t status);
      return status[0] && !status[1];
    endfunction

    // Checks of a finished access
    function void finish(apb_step step, reg_data_t rdata, bit error);
      case (step.kind)
        ApbTest: begin
          step.operation.error = error;
          if (!step.write) step.operation.data = rdata;
          step.operation.done = 1;
        end
        ApbWrite:
        if (error)
          fail($sformatf("tile %0d APB: write of %h to %h answered with an error", tile,
                         step.data, step.addr));
        ApbTable:
        if (error)
          fail($sformatf("tile %0d: table bank %0d refused entry %0d of table %0d", tile,
                         table_bank, step.entry, step.table_index));
        ApbProbe: begin
          scoreboard.event_points.sample(5);
          if (error || rdata != 32'h0001_0000)
            fail($sformatf("tile %0d: TIMEOUT read in the first cycle after reset gave %h error %0d",
                           tile, rdata, error));
        end
        default: begin
          if (error)
            fail($sformatf("tile %0d APB: read of %h answered with an error", tile, step.addr));
          if (step.kind == ApbStatus) begin
            if (rdata[3:0] != map.dead_mask(tile))
              fail($sformatf("tile %0d: PORT_STATUS dead mask %b, expected %b", tile, rdata[3:0],
                             map.dead_mask(tile)));
            if (rdata[5:4] != 2'b00)
              fail($sformatf("tile %0d: PORT_STATUS bank_live %b before any commit, expected 00",
                             tile, rdata[5:4]));
          end
        end
      endcase
    endfunction

    function void link_result(apb_step step, reg_data_t status);
      if (!link_up(status))
        fail($sformatf("tile %0d port %s: link not up %s, STATUS %h", tile, port_name(step.port),
                       step.why, status));
    endfunction
  endclass

  // Fault state of one direction of a link: dead links and stuck wires from
  // the start, then, at each rising edge of the transmitter, a link killed
  // under traffic, one wire stuck from the middle of a run, single-word bit
  // flips and every flit or credit word corrupted while a test asks for it
  class wire_agent;
    int          tile;
    int          port;
    int          neighbour;
    bit          dead;
    bit          stuck_applied;
    link_wires_t stuck_clear;
    link_wires_t stuck_set;
    int          flip_wait;
    int          flip_state;
    bit          flip_now;
    bit          corrupt_now;
    longint      last_rise = -1;

    localparam int PeriodSlack = 16;

    function new(int tile, int port);
      this.tile = tile;
      this.port = port;
      stuck_clear = '0;
      stuck_set = '0;
      neighbour = map.neighbour(tile, port);
      if (map.tile_alive(tile) && map.tile_alive(neighbour) && !map.link_alive(tile, port)) begin
        dead = 1'b1;
      end else if (map.link_alive(tile, port) && ($urandom % 1000) < stuck_permille) begin
        int position;
        position = StuckPosition[$urandom%StuckWires];
        if ($urandom % 2) stuck_set[position] = 1'b1;
        else stuck_clear[position] = 1'b1;
        stuck_wires++;
        scoreboard.event_points.sample(1);
      end
    endfunction

    // Returns 1 when a flip or a corruption waits for the sampling window
    function bit at_edge();
      if (kill_now && !dead && ((kill_tile == tile && kill_port == port) ||
                                (kill_neighbour == tile && kill_port == (port ^ 2))))
        dead = 1'b1;

      if (!stuck_applied && stuck_link.exists(4 * tile + port)) begin
        stuck_set[StuckPosition[0]] = 1'b1;
        stuck_applied = 1'b1;
      end

      // Flips run while the first traffic phase lasts, 1 to 2 * flip_interval
      // edges apart
      flip_now = 0;
      if (flip_state == 0 && phase == PhaseTraffic)
        flip_state = (flip_interval > 0 && map.link_alive(tile, port)) ? 1 : 2;
      if (flip_state == 1 && phase != PhaseTraffic) flip_state = 2;
      if (flip_state == 1) begin
        if (flip_wait == 0) begin
          flip_wait = 1 + $urandom % (2 * flip_interval);
        end else if (--flip_wait == 0) begin
          flip_now = !tile_in_reset.exists(tile) && !tile_in_reset.exists(neighbour);
        end
      end

      corrupt_now = corrupt_link.exists(4 * tile + port);
      return flip_now || corrupt_now;
    endfunction

    // Wires to invert in the window. Idle words pass corruption, so the link
    // sees no long run of CRC errors and stays up, replaying.
    function link_wires_t flip_mask(logic ctrl);
      link_wires_t mask = '0;
      if (flip_now) mask[$urandom%WireCount] = 1'b1;
      if (corrupt_now && !ctrl) mask[0] = 1'b1;
      return mask;
    endfunction

    function void flip_done();
      if (!flip_now) return;
      flips++;
      scoreboard.event_points.sample(0);
    endfunction

    // Forwarded clock period, which only drift may stretch or shrink. The
    // period is measured from the first edge after the mesh reset, because
    // with no flight the line's initial value can rise at time zero.
    function void clock_rise(longint now);
      longint period_ps = now - last_rise;
      if (phase == PhaseReset) return;
      if (last_rise >= 0 && (period_ps > Period + PeriodSlack || period_ps < Period - PeriodSlack))
        fail($sformatf("tile %0d port %s: forwarded clock period %0d ps", tile, port_name(port),
                       period_ps));
      last_rise = now;
    endfunction
  endclass

  // The core hands each scheduled flit to the NI SchedLead cycles before its
  // launch time, in launch order
  typedef struct packed {
    logic      valid;
    sched_tx_t tx;
  } sched_drive_t;

  class sched_sender;
    int          tile;
    bit          busy;
    sched_send_t send;

    function new(int tile);
      this.tile = tile;
    endfunction

    function sched_drive_t step(bit ready, logic [TimeBits-1:0] now, sched_drive_t drive);
      sched_drive_t next = drive;
      if (busy) begin
        if (ready) begin
          next.valid = 1'b0;
          busy = 0;
          if (send.lead == 0 && now + 4 > send.launch)
            fail($sformatf("tile %0d: scheduled flit %0d taken %0d cycles before its launch time",
                           tile, send.serial, longint'(send.launch - now)));
        end
        return next;
      end
      if (!sched_sends.exists(tile) || sched_sends[tile].size() == 0) return next;
      if (now + ((sched_sends[tile][0].lead != 0) ? sched_sends[tile][0].lead : SchedLead) <
          sched_sends[tile][0].launch)
        return next;
      send = sched_sends[tile].pop_front();
      next.valid = 1'b1;
      next.tx.launch_time = send.launch;
      next.tx.dst = '{y: coord_t'(send.dst / cols), x: coord_t'(send.dst % cols)};
      next.tx.payload = SchedPayloadBits'(send.serial);
      busy = 1;
      return next;
    endfunction
  endclass

  // Monitors of the tiles and links. They are static class methods so that
  // their code is not inlined into every instance.
  class tile_watch;

    // The tile as the time-base and scheduled tests see it, taken 1 ps after
    // each rising edge, then the test's call for that edge
    static function void take_view(int tile, logic rst_n, logic [TimeBits-1:0] time_value,
                                   logic time_valid, logic epoch, logic [MeshPorts-1:0] rx_valid,
                                   flit_t [MeshPorts-1:0] rx_flit,
                                   logic [MeshPorts-1:0] tx_valid,
                                   flit_t [MeshPorts-1:0] tx_flit, logic inject_valid,
                                   flit_t inject_flit, logic eject_valid, flit_t eject_flit,
                                   logic sched_tx_ready, logic sched_rx_valid,
                                   sched_rx_t sched_rx, logic sched_rx_ready);
      tile_view[tile].rst_n = rst_n;
      tile_view[tile].time_value = time_value;
      tile_view[tile].time_valid = time_valid;
      tile_view[tile].epoch = epoch;
      tile_view[tile].rx_valid = rx_valid;
      tile_view[tile].tx_valid = tx_valid;
      for (int p = 0; p < MeshPorts; p++) begin
        tile_view[tile].rx_flit[p] = rx_flit[p];
        tile_view[tile].tx_flit[p] = tx_flit[p];
      end
      tile_view[tile].inject_valid = inject_valid;
      tile_view[tile].inject_flit = inject_flit;
      tile_view[tile].eject_valid = eject_valid;
      tile_view[tile].eject_flit = eject_flit;
      tile_view[tile].sched_tx_ready = sched_tx_ready;
      tile_view[tile].sched_rx_valid = sched_rx_valid;
      tile_view[tile].sched_rx = sched_rx;
      tile_view[tile].sched_rx_ready = sched_rx_ready;
      if (trace_tile >= 0 && rst_n) trace_heads(tile);
      if (test != null && test.tile_views && rst_n && map.tile_alive(tile)) test.tile_edge(tile);
    endfunction

    // Heads of the traced tile's packets at every router boundary, for debugging
    static function void trace_head(int tile, string where, flit_t flit);
      head_t head;
      int    src;
      int    dst;
      if (!flit.head || vc_is_sched(flit.vc)) return;
      head = unpack_head(flit.data);
      if (head == '0) return;
      src = map.tile_index(int'(head.base.src.x), int'(head.base.src.y));
      dst = map.tile_index(int'(head.base.dst.x), int'(head.base.dst.y));
      if (src != trace_tile && dst != trace_tile) return;
      $display("cycle %0d time %0d tile %0d %s vc %0d: kind %0d %0d->%0d epoch %0d id %0d tag %0d gen %0d op %0d resp %0d route %b/%s tail %0d",
               cycle, tile_view[tile].time_value, tile, where, flit.vc, head.base.kind, src, dst,
               head.base.epoch, head.id, head.tag, head.gen, head.atomic_op, head.resp,
               head.base.route.port_set, port_name(int'(head.base.route.primary)), flit.tail);
    endfunction

    static function void trace_heads(int tile);
      for (int p = 0; p < MeshPorts; p++) begin
        if (tile_view[tile].rx_valid[p])
          trace_head(tile, $sformatf("in %s", port_name(p)), tile_view[tile].rx_flit[p]);
        if (tile_view[tile].tx_valid[p])
          trace_head(tile, $sformatf("out %s", port_name(p)), tile_view[tile].tx_flit[p]);
      end
      if (tile_view[tile].inject_valid) trace_head(tile, "inject", tile_view[tile].inject_flit);
      if (tile_view[tile].eject_valid) trace_head(tile, "eject", tile_view[tile].eject_flit);
    endfunction

    // CRC-16/CCITT over sideband bits 15:0 and the data, MSB first
    static function logic [15:0] word_crc(logic [15:0] fields, data_t payload);
      logic [15:0] crc = 16'hFFFF;
      logic [DataBits+15:0] vector = {fields, payload};
      for (int i = DataBits + 15; i >= 0; i--) begin
        logic feedback = crc[15] ^ vector[i];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h1021;
      end
      return crc;
    endfunction

    // Head flits on one outbound link, decoded from the wires. The wires are
    // read without un-remapping, so runs with stuck wires switch the check off.
    static function void watch_hop(int tile, int port, link_wires_t wires);
      localparam int Groups = DataBits / 64;
      localparam int SidebandBase = 66 * Groups;
      data_t       data;
      logic [31:0] sideband;
      if (!hop_check || phase < PhaseTraffic) return;
      sideband = wires[SidebandBase+:32];
      if (sideband[0] || !sideband[6] || sideband[9:7] >= 3'(VcCount)) return;
      for (int g = 0; g < Groups; g++) data[64*g+:64] = wires[66*g+:64];
      // A poisoned tail carries head and tail with an all-zero header and
      // keeps its route, so it is no hop of a new packet
      if (sideband[5] && unpack_head(data) == '0) return;
      if (word_crc(sideband[15:0], data) == sideband[31:16])
        hops.head_out(tile, port, int'(sideband[9:7]), unpack_head(data));
    endfunction

  endclass

endpackage
