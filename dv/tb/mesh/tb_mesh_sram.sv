// Tile SRAM behind the NI's AXI4 manager port, with random latency and stalls

module tb_mesh_sram
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;
(
    input  int       tile_i,
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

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

  write_burst_t write_bursts[$];
  axi_w_t       write_beats [$];
  read_burst_t  read_bursts [$];
  write_done_t  write_dones [$];
  int           read_beat;
  longint       local_cycle;
  longint       last_read_due;
  longint       last_write_due;

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic longint due_after(longint last_due);
    longint due = local_cycle + 1 + longint'($urandom % (sram_latency + 1));
    return (due > last_due) ? due : last_due;
  endfunction

  function automatic void check_request(axi_addr_t addr, logic [2:0] size, logic [1:0] burst,
                                        axi_id_t id, string channel);
    if (size != SizeFull || burst != BurstIncr || id != '0)
      fail($sformatf("tile %0d SRAM: %s with size %0d burst %0d id %0d", tile_i, channel, size,
                     burst, id));
    if ((addr >> OffsetBits) != 0)
      fail($sformatf("tile %0d SRAM: %s address %h beyond the tile offset", tile_i, channel, addr));
  endfunction

  // Perform whole write beats as soon as their burst is known
  function automatic void drain_writes();
    while (write_bursts.size() > 0 && write_beats.size() > 0) begin
      axi_w_t w = write_beats.pop_front();
      longint beat = beat_of(write_bursts[0].aw.addr) + write_bursts[0].beat;
      sram.write(tile_i, beat, w.data, w.strb);
      write_bursts[0].beat++;
      if (w.last != (write_bursts[0].beat == int'(write_bursts[0].aw.len) + 1))
        fail($sformatf("tile %0d SRAM: WLAST at beat %0d of a %0d-beat burst", tile_i,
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

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      write_bursts.delete();
      write_beats.delete();
      read_bursts.delete();
      write_dones.delete();
      read_beat = 0;
      last_read_due = 0;
      last_write_due = 0;
    end else if (sram == null) begin
      rsp_o <= '0;
    end else begin
      local_cycle++;

      // Handshakes
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        write_burst_t burst;
        check_request(req_i.aw.addr, req_i.aw.size, req_i.aw.burst, req_i.aw.id, "AW");
        burst.aw = req_i.aw;
        burst.beat = 0;
        write_bursts.push_back(burst);
      end
      if (req_i.w_valid && rsp_o.w_ready) write_beats.push_back(req_i.w);
      drain_writes();
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        read_burst_t burst;
        check_request(req_i.ar.addr, req_i.ar.size, req_i.ar.burst, req_i.ar.id, "AR");
        burst.ar = req_i.ar;
        burst.due = due_after(last_read_due);
        last_read_due = burst.due;
        read_bursts.push_back(burst);
      end
      if (rsp_o.b_valid && req_i.b_ready) void'(write_dones.pop_front());
      if (rsp_o.r_valid && req_i.r_ready) begin
        read_beat++;
        if (read_beat > int'(read_bursts[0].ar.len)) begin
          void'(read_bursts.pop_front());
          read_beat = 0;
        end
      end

      // Ready with random stalls
      rsp_o.aw_ready <= !chance(sram_stall_permille) && !sram_hold.exists(tile_i);
      rsp_o.w_ready <= !chance(sram_stall_permille) && !sram_hold.exists(tile_i);
      rsp_o.ar_ready <= !chance(sram_stall_permille) && !sram_hold.exists(tile_i);

      // Responses in order, held until taken
      if (!(rsp_o.b_valid && !req_i.b_ready)) begin
        rsp_o.b_valid <= 1'b0;
        if (write_dones.size() > 0 && write_dones[0].due <= local_cycle &&
            !chance(sram_stall_permille)) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id <= write_dones[0].id;
          rsp_o.b.resp <= RESP_OKAY;
        end
      end
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        rsp_o.r_valid <= 1'b0;
        if (read_bursts.size() > 0 && read_bursts[0].due <= local_cycle &&
            !chance(sram_stall_permille)) begin
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id <= read_bursts[0].ar.id;
          rsp_o.r.data <= sram.read(tile_i, beat_of(read_bursts[0].ar.addr) + read_beat);
          rsp_o.r.resp <= RESP_OKAY;
          rsp_o.r.last <= (read_beat == int'(read_bursts[0].ar.len));
        end
      end
    end
  end

  // Handshake trace, for debugging
  always @(posedge clk_i) begin
    if (trace_tile == tile_i && rst_ni) begin
      if (req_i.ar_valid && rsp_o.ar_ready)
        $display("cycle %0d tile %0d mem AR addr %h len %0d", cycle, tile_i, req_i.ar.addr,
                 req_i.ar.len);
      if (req_i.aw_valid && rsp_o.aw_ready)
        $display("cycle %0d tile %0d mem AW addr %h len %0d", cycle, tile_i, req_i.aw.addr,
                 req_i.aw.len);
      if (rsp_o.r_valid && req_i.r_ready)
        $display("cycle %0d tile %0d mem R last %0d", cycle, tile_i, rsp_o.r.last);
      if (rsp_o.b_valid && req_i.b_ready) $display("cycle %0d tile %0d mem B", cycle, tile_i);
    end
  end

endmodule
