// AXI4 manager standing in for one tile's core

module tb_mesh_core
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;
(
    input  int       tile_i,
    input  logic     clk_i,
    input  logic     rst_ni,
    output axi_req_t req_o,
    input  axi_rsp_t rsp_i
);

  mesh_txn ar_queue[$];
  mesh_txn aw_queue[$];
  mesh_txn w_queue [$];
  int      w_beat;
  bit      was_in_reset;
  bit      probe_check;
  mesh_txn probe;

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic axi_ar_t ar_of(mesh_txn txn);
    axi_ar_t ar;
    ar.id = txn.id;
    ar.addr = txn.addr;
    ar.len = txn.len;
    ar.size = txn.size;
    ar.burst = txn.burst;
    return ar;
  endfunction

  function automatic axi_aw_t aw_of(mesh_txn txn);
    axi_aw_t aw;
    aw.id = txn.id;
    aw.addr = txn.addr;
    aw.len = txn.len;
    aw.size = txn.size;
    aw.burst = txn.burst;
    aw.user = txn.op;
    return aw;
  endfunction

  function automatic void queue_txn(mesh_txn txn);
    if (txn.write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      if (!was_in_reset && phase >= PhaseTraffic) scoreboard.forget_tile(tile_i);
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      w_beat = 0;
      was_in_reset = 1;
      probe_check = 0;

      // Present a read in the first cycle after reset
      if (probe_armed && probe_tile == tile_i && phase >= PhaseTraffic) begin
        probe = scoreboard.make(tile_i);
        if (probe != null && !probe.write) begin
          req_o.ar <= ar_of(probe);
          req_o.ar_valid <= 1'b1;
          ar_queue.push_back(probe);
          probe_check = 1;
        end else if (probe != null) begin
          queue_txn(probe);
        end
      end
    end else if (scoreboard == null) begin
      req_o <= '0;
    end else begin
      was_in_reset = 0;

      // Nothing is taken in the first cycle after reset
      if (probe_check) begin
        probe_check = 0;
        scoreboard.event_points.sample(4);
        if (rsp_i.ar_ready || rsp_i.aw_ready || rsp_i.w_ready)
          fail($sformatf("tile %0d: AXI ready high in the first cycle after reset", tile_i));
      end

      // Handshakes, AR before AW
      if (req_o.ar_valid && rsp_i.ar_ready) scoreboard.ar_taken(ar_queue.pop_front());
      if (req_o.aw_valid && rsp_i.aw_ready) scoreboard.aw_taken(aw_queue.pop_front());
      if (req_o.w_valid && rsp_i.w_ready) begin
        w_beat++;
        if (w_beat == w_queue[0].wdata.size()) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (rsp_i.r_valid && req_o.r_ready) scoreboard.r_beat(tile_i, rsp_i.r);
      if (rsp_i.b_valid && req_o.b_ready) scoreboard.b_taken(tile_i, rsp_i.b);

      // Directed requests of a test, then new random ones
      if (phase == PhaseTraffic && directed.exists(tile_i) && directed[tile_i].size() > 0)
        queue_txn(directed[tile_i].pop_front());
      else if (phase == PhaseTraffic && !stop_traffic && scoreboard.issued[tile_i] < txns_per_tile &&
          scoreboard.outstanding[tile_i] < max_outstanding && chance(load_permille)) begin
        mesh_txn txn;
        txn = scoreboard.make(tile_i);
        if (txn != null) queue_txn(txn);
      end

      // Channels hold their payload until taken
      if (!(req_o.ar_valid && !rsp_i.ar_ready)) begin
        req_o.ar_valid <= 1'b0;
        if (ar_queue.size() > 0 && !chance(core_stall_permille)) begin
          req_o.ar_valid <= 1'b1;
          req_o.ar <= ar_of(ar_queue[0]);
        end
      end
      if (!(req_o.aw_valid && !rsp_i.aw_ready)) begin
        req_o.aw_valid <= 1'b0;
        if (aw_queue.size() > 0 && !chance(core_stall_permille)) begin
          req_o.aw_valid <= 1'b1;
          req_o.aw <= aw_of(aw_queue[0]);
        end
      end
      if (!(req_o.w_valid && !rsp_i.w_ready)) begin
        req_o.w_valid <= 1'b0;
        if (w_queue.size() > 0 && !chance(core_stall_permille)) begin
          req_o.w_valid <= 1'b1;
          req_o.w.data <= w_queue[0].wdata[w_beat];
          req_o.w.strb <= w_queue[0].wstrb[w_beat];
          req_o.w.last <= (w_beat == w_queue[0].wdata.size() - 1);
        end
      end
      req_o.r_ready <= !chance(core_stall_permille);
      req_o.b_ready <= !chance(core_stall_permille);
    end
  end

  // Handshake trace, for debugging
  always @(posedge clk_i) begin
    if (trace_tile == tile_i && rst_ni) begin
      if (req_o.ar_valid && rsp_i.ar_ready)
        $display("cycle %0d tile %0d core AR id %0d addr %h len %0d", cycle, tile_i, req_o.ar.id,
                 req_o.ar.addr, req_o.ar.len);
      if (req_o.aw_valid && rsp_i.aw_ready)
        $display("cycle %0d tile %0d core AW id %0d addr %h len %0d user %0d", cycle, tile_i,
                 req_o.aw.id, req_o.aw.addr, req_o.aw.len, req_o.aw.user);
      if (rsp_i.r_valid && req_o.r_ready)
        $display("cycle %0d tile %0d core R id %0d resp %0d last %0d", cycle, tile_i,
                 rsp_i.r.id, rsp_i.r.resp, rsp_i.r.last);
      if (rsp_i.b_valid && req_o.b_ready)
        $display("cycle %0d tile %0d core B id %0d resp %0d", cycle, tile_i, rsp_i.b.id,
                 rsp_i.b.resp);
    end
  end

endmodule
