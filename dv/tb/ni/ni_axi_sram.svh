// Tile SRAM behind the manager port of one NI

class ni_sram_write;
  axi_aw_t aw;
  axi_w_t  beats[$];
  longint  ready_cycle;
  bit      data_done;
endclass

class ni_sram_read;
  axi_ar_t ar;
  data_t   beats[$];
  int      error_beat = -1;
  int      sent;
  longint  ready_cycle;
endclass

class ni_axi_sram;
  string               name;
  virtual ni_axi_if #(.DutIsManager(1'b1)) vif;
  tile_xy_t            tile;
  byte unsigned        memory[logic [OffsetBits-1:0]];

  ni_sram_write        writes[$];
  axi_w_t              early_beats[$];
  ni_sram_read         reads[$];
  ni_sram_read         current_read;

  // Percent of cycles a channel accepts or offers a transfer
  int                  aw_ready_rate = 100;
  int                  w_ready_rate = 100;
  int                  ar_ready_rate = 100;
  int                  r_rate = 100;
  int                  b_rate = 100;
  int                  read_latency_min = 1;
  int                  read_latency_max = 1;
  int                  write_latency_min = 1;
  int                  write_latency_max = 1;
  int                  error_next_b;
  int                  error_next_r;
  int                  errors_sent;
  int                  max_reads = 64;
  int                  max_writes = 64;

  longint              cycle;
  axi_rsp_t            drive_value;
  int                  errors;
  int                  reads_done;
  int                  writes_done;
  int                  peak_reads;
  int                  peak_writes;

  function new(string name_value, virtual ni_axi_if #(.DutIsManager(1'b1)) vif_value,
               tile_xy_t tile_value);
    name = name_value;
    vif  = vif_value;
    tile = tile_value;
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= 20) $error("%s: %s", name, message);
  endfunction

  function bit roll(int rate);
    return rate >= 100 || $urandom_range(0, 99) < rate;
  endfunction

  function int latency(int low, int high);
    return (high > low) ? $urandom_range(low, high) : low;
  endfunction

  function byte unsigned peek(logic [OffsetBits-1:0] offset);
    if (memory.exists(offset)) return memory[offset];
    return ni_ref_model::initial_byte(tile, offset);
  endfunction

  function void poke(logic [OffsetBits-1:0] offset, byte unsigned value);
    memory[offset] = value;
  endfunction

  function logic [OffsetBits-1:0] offset_of(axi_addr_t address);
    return address[OffsetBits-1:0];
  endfunction

  // Requests the NI may issue on this port
  function void check_request(axi_addr_t address, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst, string channel);
    if (burst != BurstIncr) fail($sformatf("%s burst %0d is not INCR", channel, burst));
    if (size != SizeFull) fail($sformatf("%s size %0d is not the full beat", channel, size));
    if (len >= MaxBurst) fail($sformatf("%s len %0d past the largest burst", channel, len));
    if (address % StrbBits != 0 && channel != "AW atomic")
      fail($sformatf("%s address %h not aligned to the beat", channel, address));
    if ((address % 4096) + (int'(len) + 1) * StrbBits > 4096)
      fail($sformatf("%s at %h len %0d crosses 4 KB", channel, address, len));
  endfunction

  function void flush();
    writes.delete();
    early_beats.delete();
    reads.delete();
    current_read = null;
  endfunction

  task run();
    fork
      drive();
    join_none
  endtask

  // Sample on the rising edge and drive on the falling one
  task drive();
    vif.rsp = '0;
    drive_value = '0;
    forever begin
      @(posedge vif.clk_i);
      cycle = ni_tb_status_pkg::now;
      if (!vif.rst_ni) begin
        drive_value = '0;
        flush();
      end else begin
        sample();
        update();
      end
      @(negedge vif.clk_i);
      vif.rsp = drive_value;
    end
  endtask

  function void attach_beats();
    foreach (writes[i]) begin
      while (!writes[i].data_done && early_beats.size() > 0) begin
        axi_w_t beat = early_beats.pop_front();
        writes[i].beats.push_back(beat);
        if (beat.last != (writes[i].beats.size() == int'(writes[i].aw.len) + 1))
          fail($sformatf("WLAST %0d on beat %0d of a %0d-beat write at %h", beat.last,
                         writes[i].beats.size() - 1, writes[i].aw.len + 1, writes[i].aw.addr));
        if (writes[i].beats.size() == int'(writes[i].aw.len) + 1) begin
          writes[i].data_done   = 1'b1;
          writes[i].ready_cycle = cycle + latency(write_latency_min, write_latency_max);
        end
      end
    end
  endfunction

  function void sample();
    if (vif.req.aw_valid && vif.rsp.aw_ready) begin
      ni_sram_write write = new();
      write.aw = vif.req.aw;
      check_request(write.aw.addr, write.aw.len, write.aw.size, write.aw.burst, "AW");
      writes.push_back(write);
      if (writes.size() > peak_writes) peak_writes = writes.size();
    end
    if (vif.req.w_valid && vif.rsp.w_ready) early_beats.push_back(vif.req.w);
    attach_beats();

    // Reads see memory as it stands when the AR is taken
    if (vif.req.ar_valid && vif.rsp.ar_ready) begin
      ni_sram_read read = new();
      read.ar = vif.req.ar;
      check_request(read.ar.addr, read.ar.len, read.ar.size, read.ar.burst, "AR");
      for (int beat = 0; beat <= int'(read.ar.len); beat++) begin
        data_t word;
        for (int lane = 0; lane < StrbBits; lane++)
          word[8*lane+:8] = peek(offset_of(read.ar.addr) + OffsetBits'(beat * StrbBits + lane));
        read.beats.push_back(word);
      end
      read.ready_cycle = cycle + latency(read_latency_min, read_latency_max);
      if (error_next_r > 0) begin
        error_next_r--;
        errors_sent++;
        read.error_beat = $urandom_range(0, int'(read.ar.len));
      end
      reads.push_back(read);
      if (reads.size() > peak_reads) peak_reads = reads.size();
    end

    if (vif.rsp.r_valid && vif.req.r_ready) begin
      current_read.sent++;
      if (current_read.sent == current_read.beats.size()) begin
        foreach (reads[i])
        if (reads[i] == current_read) begin
          reads.delete(i);
          break;
        end
        current_read = null;
        reads_done++;
      end
    end

    if (vif.rsp.b_valid && vif.req.b_ready) begin
      foreach (writes[i])
      if (writes[i].data_done && writes[i].aw.id == vif.rsp.b.id) begin
        writes.delete(i);
        break;
      end
      writes_done++;
    end
  endfunction

  // Oldest entry of its ID whose latency has passed
  function ni_sram_read pick_read();
    ni_sram_read candidates[$];
    bit          seen[int];
    foreach (reads[i]) begin
      if (!seen.exists(int'(reads[i].ar.id)) && reads[i].ready_cycle <= cycle)
        candidates.push_back(reads[i]);
      seen[int'(reads[i].ar.id)] = 1'b1;
    end
    if (candidates.size() == 0) return null;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  function int pick_write();
    int candidates[$];
    bit seen[int];
    foreach (writes[i]) begin
      if (!seen.exists(int'(writes[i].aw.id)) && writes[i].data_done &&
          writes[i].ready_cycle <= cycle)
        candidates.push_back(i);
      seen[int'(writes[i].aw.id)] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  // A write lands when its B is first offered
  function void perform_write(ni_sram_write write);
    for (int beat = 0; beat < write.beats.size(); beat++)
    for (int lane = 0; lane < StrbBits; lane++)
    if (write.beats[beat].strb[lane])
      poke(offset_of(write.aw.addr) + OffsetBits'(beat * StrbBits + lane),
           write.beats[beat].data[8*lane+:8]);
  endfunction

  function void update();
    axi_rsp_t next;
    next = vif.rsp;

    next.aw_ready = roll(aw_ready_rate) && writes.size() < max_writes;
    next.w_ready  = roll(w_ready_rate);
    next.ar_ready = roll(ar_ready_rate) && reads.size() < max_reads;

    // R
    if (!(vif.rsp.r_valid && !vif.req.r_ready)) begin
      next.r_valid = 1'b0;
      if (current_read == null) current_read = pick_read();
      if (current_read != null && roll(r_rate)) begin
        next.r_valid = 1'b1;
        next.r.id    = current_read.ar.id;
        next.r.data  = current_read.beats[current_read.sent];
        next.r.resp  = (current_read.sent == current_read.error_beat) ? RESP_SLVERR : RESP_OKAY;
        next.r.last  = current_read.sent == current_read.beats.size() - 1;
      end
    end

    // B
    if (!(vif.rsp.b_valid && !vif.req.b_ready)) begin
      int index;
      next.b_valid = 1'b0;
      index = pick_write();
      if (index >= 0 && roll(b_rate)) begin
        ni_sram_write write = writes[index];
        // Move it to the front of its ID so that the handshake retires it
        writes.delete(index);
        writes.push_front(write);
        next.b_valid = 1'b1;
        next.b.id    = write.aw.id;
        next.b.resp  = RESP_OKAY;
        if (error_next_b > 0) begin
          error_next_b--;
          errors_sent++;
          next.b.resp = RESP_SLVERR;
        end else perform_write(write);
      end
    end

    drive_value = next;
  endfunction
endclass
