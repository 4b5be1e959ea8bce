// Router and mesh stand-in between the NIs of the testbench

class ni_packet;
  static int next_serial = 0;

  int     serial;
  flit_t  flits[$];
  head_t  head;
  int     source;
  int     target;
  longint inject_cycle;
  longint ready_cycle;
  vc_t    eject_vc;
  int     sent;
  int     cut_after = -1;
  int     stall_after = -1;
  int     stall_cycles;
  longint resume_cycle;
  int     forced_vc = -1;
  longint head_cycle;
  longint tail_cycle;
  bit     crafted;
  bit     poisoned_at_source;

  // Same-pair order at the destination
  bit     from_ni;
  bit     arrived;
  int     overtaken_by = -1;

  function new();
    serial = next_serial++;
  endfunction

  // Requests the NI sent on the escape VC keep their order per source and
  // destination. A crafted packet is delivered as it stands.
  function bit ordered();
    if (crafted) return 1'b0;
    return message_class() == CLASS_REQ && head.ordered;
  endfunction

  function bit writes_memory();
    return head.base.kind == KIND_WRITE_REQ || head.base.kind == KIND_ATOMIC_REQ;
  endfunction

  function string pair_key();
    return $sformatf("%0d,%0d %0d %0d,%0d", head.base.src.x, head.base.src.y, head.id,
                     head.base.dst.x, head.base.dst.y);
  endfunction

  function msg_class_e message_class();
    return kind_class(head.base.kind);
  endfunction

  function string describe();
    return $sformatf("packet #%0d %s id %0d tag %0d gen %0d len %0d src %0d,%0d dst %0d,%0d epoch %0d flits %0d",
                     serial, head.base.kind.name(), head.id, head.tag, head.gen, head.len,
                     head.base.src.x, head.base.src.y, head.base.dst.x, head.base.dst.y,
                     head.base.epoch, flits.size());
  endfunction
endclass

// Faults applied to packets as they complete at the source
class ni_fault_plan;
  int drop_request_rate;
  int drop_response_rate;
  int guard_rate;
  int poison_request_rate;
  int poison_response_rate;
  int stall_response_rate;
  int stall_cycles = 2000;
  int late_response_rate;
  int late_cycles = 4000;
endclass

class ni_endpoint;
  string            name;
  int               index;
  virtual ni_net_if vif;
  tile_xy_t         tile;

  // Local input buffer as the NI sees it through its credits. The
  // reservations stand for the router's RESERVE registers, and a test may
  // hold back the credits of some VCs as a stalled network would.
  int               reserve[VcCount];
  int               occupancy[VcCount];
  bit               credit_hold[VcCount];
  int               request_peak;
  longint           credit_due[$];
  vc_t              credit_vc[$];
  ni_packet         assembling[VcCount];

  // Ejection, with credits not yet usable held back
  int               eject_credits[VcCount];
  longint           eject_credit_due[$];
  vc_t              eject_credit_vc[$];
  ni_packet         lanes[VcCount];
  ni_packet         waiting[$];

  // Guard error requests to this NI
  head_t            guard_queue[$];

  int               flits_in;
  int               flits_out;
  longint           last_inject_cycle;
  logic             next_eject_valid;
  flit_t            next_eject_flit;
  credit_t          next_inject_credit;
  logic             next_guard_valid;
  head_t            next_guard_head;
  logic             epoch_history[$];
  bit               inject_seen;

  function new(string name_value, int index_value, virtual ni_net_if vif_value,
               tile_xy_t tile_value);
    name  = name_value;
    index = index_value;
    vif   = vif_value;
    tile  = tile_value;
    reset_state();
  endfunction

  function void reset_state();
    foreach (reserve[vc]) reserve[vc] = CFG.reserved_flits;
    foreach (occupancy[vc]) occupancy[vc] = 0;
    foreach (credit_hold[vc]) credit_hold[vc] = 1'b0;
    foreach (eject_credits[vc]) eject_credits[vc] = NiEjectDepth;
    eject_credit_due.delete();
    eject_credit_vc.delete();
    foreach (assembling[vc]) assembling[vc] = null;
    foreach (lanes[vc]) lanes[vc] = null;
    credit_due.delete();
    credit_vc.delete();
    waiting.delete();
    guard_queue.delete();
  endfunction

  // Shared pool of the local input, as doc/router.rst gives it
  function int shared_size();
    int size = BufferFlits;
    foreach (reserve[vc]) size -= reserve[vc];
    return size;
  endfunction

  function int shared_used();
    int used = 0;
    foreach (occupancy[vc]) if (occupancy[vc] > reserve[vc]) used += occupancy[vc] - reserve[vc];
    return used;
  endfunction

  function int held(bit requests_only);
    int count = 0;
    foreach (occupancy[vc]) if (!requests_only || vc < int'(VcRspBase)) count += occupancy[vc];
    return count;
  endfunction
endclass

class ni_net_model;
  ni_endpoint    endpoints[$];
  ni_fault_plan  faults;
  longint        cycle;
  int            errors;

  // One-way delay from each endpoint to each endpoint, and its spread
  int            delay[int][int];
  int            jitter = 0;
  int            credit_delay_min = 1;
  int            credit_delay_max = 1;
  int            eject_rate = 100;

  // Cycles an ejection credit waits before a flit may use it. With no wait
  // the model sends the next flit of a VC in the cycle after the credit,
  // and the switch sends it three cycles after, which a wait of 2 gives.
  int            eject_credit_wait = 0;

  // Records for the tests
  ni_packet      injected[$];
  ni_packet      completed_requests[$];
  int            dropped;
  int            poisoned;
  int            stalled;
  int            guarded;
  int            late;
  int            source_poisoned;
  bit            hold_responses;
  bit            keep_log;
  longint        ordered_ready[int][int];

  // Packets of a class a test takes over at the source
  bit            intercept_requests;
  bit            intercept_responses;
  ni_packet      intercepted[$];
  ni_packet      delivered[$];
  bit            keep_delivered;

  // Escape route of each epoch: extra delay, and a test may hold it busy
  int            escape_extra = 0;
  bit            escape_held[2];

  // Same-pair order at the destination. A packet that arrives behind a
  // later one of its pair must be old enough for the target's age check
  // (TIMEOUT - 64), with a margin for the target's ejection buffer.
  int            timeout;
  int            order_margin = 100;
  ni_packet      pair_sent[string][$];
  int            overtakes;
  int            late_predecessors;
  int            ordered_writes;
  int            adaptive_writes;
  int            request_epoch_errors;

  // Tiles outside the testbench, which perform writes and answer them
  tile_xy_t      remote_tiles[$];
  ni_axi_sram    remote_memory[$];
  ni_packet      remote_waiting[$];
  int            remote_delay = 20;
  int            remote_writes;
  int            remote_stale;

  // Core ports, by endpoint, whose handshakes the request stamps must match
  ni_axi_manager managers[$];

  bit            trace;

  function new();
    faults = new();
    trace = $test$plusargs("trace");
  endfunction

  // Only the first failures are printed, the rest are counted
  function void fail(string message);
    errors++;
    if (errors <= 20) $error("network: %s", message);
  endfunction

  function void add(ni_endpoint endpoint);
    endpoints.push_back(endpoint);
  endfunction

  function void set_delay(int one_way);
    foreach (endpoints[i]) foreach (endpoints[j]) delay[i][j] = one_way;
  endfunction

  function int target_of(tile_xy_t tile);
    foreach (endpoints[i]) if (endpoints[i].tile == tile) return i;
    return -1;
  endfunction

  function int remote_of(tile_xy_t tile);
    foreach (remote_tiles[i]) if (remote_tiles[i] == tile) return i;
    return -1;
  endfunction

  function void add_remote(tile_xy_t tile, string name);
    ni_axi_sram memory = new(name, null, tile);
    remote_tiles.push_back(tile);
    remote_memory.push_back(memory);
  endfunction

  function bit roll(int rate);
    return rate > 0 && (rate >= 100 || $urandom_range(0, 99) < rate);
  endfunction

  function void flush();
    foreach (endpoints[i]) endpoints[i].reset_state();
    intercepted.delete();
    ordered_ready.delete();
    remote_waiting.delete();
    pair_sent.delete();
  endfunction

  task run();
    fork
      drive();
    join_none
  endtask

  // Sample on the rising edge and drive on the falling one
  task drive();
    foreach (endpoints[i]) begin
      endpoints[i].vif.eject_valid       = 1'b0;
      endpoints[i].vif.eject_flit        = '0;
      endpoints[i].vif.inject_credit     = '0;
      endpoints[i].vif.guard_error_valid = 1'b0;
      endpoints[i].vif.guard_error_head  = '0;
      drive_reservations(endpoints[i]);
    end
    forever begin
      @(posedge endpoints[0].vif.clk_i);
      cycle = ni_tb_status_pkg::now;
      foreach (endpoints[i]) begin
        ni_endpoint endpoint = endpoints[i];
        endpoint.next_eject_valid = 1'b0;
        endpoint.next_inject_credit = '0;
        if (!endpoint.vif.rst_ni) begin
          endpoint.reset_state();
          endpoint.next_guard_valid = 1'b0;
          continue;
        end
        sample(endpoint);
        update(endpoint);
      end
      serve_remote();
      @(negedge endpoints[0].vif.clk_i);
      foreach (endpoints[i]) begin
        endpoints[i].vif.eject_valid       = endpoints[i].next_eject_valid;
        endpoints[i].vif.eject_flit        = endpoints[i].next_eject_flit;
        endpoints[i].vif.inject_credit     = endpoints[i].next_inject_credit;
        endpoints[i].vif.guard_error_valid = endpoints[i].next_guard_valid;
        endpoints[i].vif.guard_error_head  = endpoints[i].next_guard_head;
        drive_reservations(endpoints[i]);
      end
    end
  endtask

  function void drive_reservations(ni_endpoint endpoint);
    foreach (endpoint.reserve[vc]) endpoint.vif.reservation[vc] = occupancy_t'(endpoint.reserve[vc]);
  endfunction

  function void sample(ni_endpoint endpoint);
    virtual ni_net_if vif = endpoint.vif;
    logic             epoch_now = vif.epoch;

    // Injected flit into the local input buffer
    if (vif.inject_valid) begin
      flit_t flit = vif.inject_flit;
      vc_t   vc = flit.vc;
      endpoint.flits_in++;
      if (trace) $display("%0d %s inject vc %0d head %0d tail %0d", cycle, endpoint.name, vc, flit.head, flit.tail);
      endpoint.last_inject_cycle = cycle;
      endpoint.inject_seen = 1'b1;
      endpoint.occupancy[vc]++;
      if (endpoint.shared_used() > endpoint.shared_size() || endpoint.held(1'b0) > BufferFlits)
        fail($sformatf("%s overran the local input buffer on VC %0d (occupancy %0d, reserved %0d, shared %0d of %0d, %0d of %0d flits held)",
                       endpoint.name, vc, endpoint.occupancy[vc], endpoint.reserve[vc],
                       endpoint.shared_used(), endpoint.shared_size(), endpoint.held(1'b0),
                       BufferFlits));
      if (endpoint.held(1'b1) > endpoint.request_peak) endpoint.request_peak = endpoint.held(1'b1);
      endpoint.credit_due.push_back(cycle + ((credit_delay_max > credit_delay_min) ?
                                    $urandom_range(credit_delay_min, credit_delay_max) :
                                    credit_delay_min));
      endpoint.credit_vc.push_back(vc);
      assemble(endpoint, flit);
    end

    // Ejection credits back from the NI
    if (vif.eject_credit.valid) begin
      vc_t vc = vif.eject_credit.vc;
      int held = 0;
      if (trace) $display("%0d %s eject credit vc %0d", cycle, endpoint.name, vc);
      foreach (endpoint.eject_credit_vc[i]) if (endpoint.eject_credit_vc[i] == vc) held++;
      if (endpoint.eject_credits[vc] + held >= NiEjectDepth) begin
        fail($sformatf("%s returned more eject credits than flits on VC %0d", endpoint.name, vc));
      end else if (eject_credit_wait > 0) begin
        endpoint.eject_credit_due.push_back(cycle + eject_credit_wait);
        endpoint.eject_credit_vc.push_back(vc);
      end else begin
        endpoint.eject_credits[vc]++;
      end
    end

    if (vif.guard_error_valid && vif.guard_error_ready) void'(endpoint.guard_queue.pop_front());
    endpoint.epoch_history.push_front(epoch_now);
    if (endpoint.epoch_history.size() > 4) void'(endpoint.epoch_history.pop_back());
  endfunction

  // Packets are built per VC, since the NI may interleave VCs flit by flit
  function void assemble(ni_endpoint endpoint, flit_t flit);
    ni_packet packet = endpoint.assembling[flit.vc];
    if (flit.head && flit.tail && packet != null) begin
      packet.poisoned_at_source = 1'b1;
      source_poisoned++;
    end else if (flit.head) begin
      if (packet != null) fail($sformatf("%s: head on VC %0d inside an open packet", endpoint.name, flit.vc));
      packet = new();
      packet.head = unpack_head(flit.data);
      packet.source = endpoint.index;
      packet.from_ni = 1'b1;
      packet.inject_cycle = cycle;
      // A request carries the time and the epoch registered in the cycle of
      // its AXI handshake
      if (packet.message_class() == CLASS_REQ && endpoint.index < managers.size()) begin
        txn_kind_e kind = packet.head.base.kind == KIND_READ_REQ ? TXN_READ :
                          packet.head.base.kind == KIND_WRITE_REQ ? TXN_WRITE : TXN_ATOMIC;
        logic      handshake_epoch;
        if (!managers[endpoint.index].take_handshake(kind, axi_id_t'(packet.head.id),
                                                     axi_addr_t'(packet.head.addr), packet.head.stamp,
                                                     handshake_epoch))
          fail($sformatf("%s: %s stamped %0d, which is no handshake's time at the core port",
                         endpoint.name, packet.describe(), packet.head.stamp));
        else if (packet.head.base.epoch !== handshake_epoch) begin
          request_epoch_errors++;
          fail($sformatf("%s: %s carries epoch %0d, the epoch registered at its handshake was %0d",
                         endpoint.name, packet.describe(), packet.head.base.epoch, handshake_epoch));
        end
      end
      // A response carries epoch_i of two cycles before its head shows on
      // the port, or in a quiet drain its request's epoch
      if (packet.message_class() == CLASS_RSP && endpoint.epoch_history.size() >= 2 &&
          packet.head.base.epoch != endpoint.epoch_history[1] && !endpoint.vif.responses_keep_epoch)
        fail($sformatf("%s: %s stamped with epoch %0d, epoch_i two cycles before was %0d", endpoint.name,
                       packet.describe(), packet.head.base.epoch, endpoint.epoch_history[1]));
      if (DataBits > HeadBits && flit.data[DataBits-1:HeadBits] != '0)
        fail($sformatf("%s: %s has nonzero bits above the header", endpoint.name,
                       packet.describe()));
      if (vc_class(flit.vc) != packet.message_class() || vc_is_sched(flit.vc))
        fail($sformatf("%s: %s injected on VC %0d of the wrong class", endpoint.name,
                       packet.describe(), flit.vc));
      else if (packet.ordered() ? flit.vc != VcReqEscape : vc_is_escape(flit.vc))
        fail($sformatf("%s: %s injected on VC %0d", endpoint.name, packet.describe(), flit.vc));
    end else if (packet == null) begin
      fail($sformatf("%s: body flit on VC %0d without a head", endpoint.name, flit.vc));
      return;
    end
    packet.flits.push_back(flit);
    endpoint.assembling[flit.vc] = packet;
    if (flit.tail) begin
      endpoint.assembling[flit.vc] = null;
      check_packet(endpoint, packet);
      if (trace) $display("%0d %s sent %s stamp %0d ordered %0d", cycle, endpoint.name, packet.describe(),
                          packet.head.stamp, packet.head.ordered);
      if (keep_log) injected.push_back(packet);
      if (packet.message_class() == CLASS_REQ && packet.writes_memory()) begin
        pair_sent[packet.pair_key()].push_back(packet);
        if (packet.head.ordered) ordered_writes++;
        else adaptive_writes++;
      end
      if (packet.message_class() == CLASS_REQ ? intercept_requests : intercept_responses)
        intercepted.push_back(packet);
      else route(packet);
    end
  endfunction

  // Layout of every packet an NI sends
  function void check_packet(ni_endpoint endpoint, ni_packet packet);
    head_t head = packet.head;
    int    expected_flits;
    string problem = "";
    if (head.base.src != endpoint.tile) problem = "source is not the tile";
    else if (head.base.route != '0) problem = "route is not zero";
    else if (head.poison) problem = "poison set";
    case (head.base.kind)
      KIND_READ_REQ, KIND_WRITE_REQ, KIND_ATOMIC_REQ: begin
        if (head.base.kind == KIND_READ_REQ && head.ordered) problem = "read sent ordered";
        if (head.resp != RESP_OKAY) problem = "resp not OKAY";
        if (head.base.kind == KIND_READ_REQ) expected_flits = 1;
        else if (head.base.kind == KIND_ATOMIC_REQ) begin
          expected_flits = 2;
          if (head.len != 0 || head.atomic_op == ATOMIC_NONE) problem = "atomic len or opcode";
        end else begin
          expected_flits = 1 + int'(head.len) + 1;
          if (head.strobed) expected_flits += int'(head.len) / BeatsPerStrbFlit + 1;
          if (head.atomic_op != ATOMIC_NONE) problem = "write with an atomic opcode";
        end
      end
      KIND_READ_RSP: begin
        expected_flits = int'(head.len) + 2;
        if (head.addr != '0 || head.ordered || head.strobed) problem = "addr, ordered or strobed set";
        if (head.atomic_op != ATOMIC_NONE && (head.len != 0 ||
            (packet.flits.size() > 1 && packet.flits[1].data[DataBits-1:64] != '0)))
          problem = "atomic response layout";
      end
      KIND_WRITE_RSP: begin
        expected_flits = 1;
        if (head.addr != '0 || head.ordered || head.strobed) problem = "addr, ordered or strobed set";
      end
      KIND_ERROR_RSP: begin
        expected_flits = 1;
        if (head.addr != '0 || head.resp != RESP_SLVERR || head.len != 0) problem = "addr, resp or len";
      end
      default: problem = "kind not sent by an NI";
    endcase
    if (problem == "" && !packet.poisoned_at_source && packet.flits.size() != expected_flits)
      problem = $sformatf("%0d flits, expected %0d", packet.flits.size(), expected_flits);
    if (problem != "") fail($sformatf("%s: %s: %s", endpoint.name, packet.describe(), problem));
  endfunction

  // Send a complete packet on its way, applying the fault plan
  function void route(ni_packet packet);
    int target = target_of(packet.head.base.dst);
    int remote = remote_of(packet.head.base.dst);
    int slot;
    int one_way;
    packet.target = target;
    if (target < 0 && (remote < 0 || packet.message_class() != CLASS_REQ)) begin
      fail($sformatf("%s addressed to a tile outside the testbench", packet.describe()));
      return;
    end
    slot = target >= 0 ? target : endpoints.size() + remote;
    if (packet.message_class() == CLASS_REQ) begin
      if (target >= 0 && roll(faults.guard_rate)) begin
        int answer = $urandom_range(0, 1) ? packet.source : target;
        endpoints[answer].guard_queue.push_back(packet.head);
        guarded++;
        packet.arrived = 1'b1;
        return;
      end
      if (roll(faults.drop_request_rate)) begin
        dropped++;
        packet.arrived = 1'b1;
        return;
      end
      if (packet.flits.size() > 1 && roll(faults.poison_request_rate)) begin
        packet.cut_after = $urandom_range(1, packet.flits.size() - 1);
        poisoned++;
      end
    end else begin
      if (roll(faults.drop_response_rate)) begin
        dropped++;
        return;
      end
      if (packet.flits.size() > 1 && roll(faults.poison_response_rate)) begin
        packet.cut_after = $urandom_range(1, packet.flits.size() - 1);
        poisoned++;
      end
      if (packet.flits.size() > 1 && roll(faults.stall_response_rate)) begin
        packet.stall_after  = $urandom_range(1, packet.flits.size() - 1);
        packet.stall_cycles = faults.stall_cycles;
        stalled++;
      end
    end
    one_way = target >= 0 ? delay[packet.source][target] : remote_delay;
    if (jitter > 0 && !packet.ordered()) one_way += $urandom_range(0, jitter);
    if (packet.ordered()) one_way += escape_extra;
    if (packet.message_class() == CLASS_RSP && roll(faults.late_response_rate)) begin
      one_way += faults.late_cycles;
      late++;
    end
    packet.ready_cycle = cycle + one_way;

    // The escape route of each epoch is a FIFO per source and destination
    if (packet.ordered()) begin
      int lane = 2 * slot + int'(packet.head.base.epoch);
      if (ordered_ready.exists(packet.source) && ordered_ready[packet.source].exists(lane) &&
          ordered_ready[packet.source][lane] > packet.ready_cycle)
        packet.ready_cycle = ordered_ready[packet.source][lane];
      ordered_ready[packet.source][lane] = packet.ready_cycle;
    end
    if (target >= 0) endpoints[target].waiting.push_back(packet);
    else remote_waiting.push_back(packet);
  endfunction

  // A request packet complete at its destination. Performed is clear when
  // the destination drops it unperformed.
  function void arrive(ni_packet packet, issue_t now_time, bit performed);
    string key;
    if (!packet.from_ni || packet.message_class() != CLASS_REQ || !packet.writes_memory()) return;
    key = packet.pair_key();
    packet.arrived = 1'b1;
    if (!performed) return;
    if (packet.overtaken_by >= 0) begin
      int age = int'(signed'(now_time - packet.head.stamp));
      if (timeout == 0 || age < timeout - 64 - order_margin)
        fail($sformatf("%s arrived after packet #%0d of its source, ID and tile, at age %0d",
                       packet.describe(), packet.overtaken_by, age));
      else late_predecessors++;
    end
    foreach (pair_sent[key][i]) begin
      ni_packet earlier = pair_sent[key][i];
      if (earlier == packet) break;
      if (!earlier.arrived && earlier.overtaken_by < 0) begin
        earlier.overtaken_by = packet.serial;
        overtakes++;
        if (trace) $display("%0d %s overtaken by packet #%0d", cycle, earlier.describe(), packet.serial);
      end
    end
    while (pair_sent[key].size() > 0 && pair_sent[key][0].arrived) void'(pair_sent[key].pop_front());
  endfunction

  // Writes to tiles outside the testbench, performed in arrival order
  function bit escape_free(ni_packet packet);
    return !packet.ordered() || !escape_held[packet.head.base.epoch];
  endfunction

  function void serve_remote();
    for (int position = 0; position < remote_waiting.size(); position++) begin
      ni_packet packet = remote_waiting[position];
      bit       blocked = 1'b0;
      if (packet.ready_cycle > cycle || !escape_free(packet)) continue;
      if (packet.ordered())
      for (int i = 0; i < position; i++)
      if (remote_waiting[i].ordered() && remote_waiting[i].source == packet.source &&
          remote_waiting[i].head.base.dst == packet.head.base.dst &&
          remote_waiting[i].head.base.epoch == packet.head.base.epoch)
        blocked = 1'b1;
      if (blocked) continue;
      remote_waiting.delete(position);
      position--;
      perform_remote(packet);
    end
  endfunction

  function void perform_remote(ni_packet packet);
    ni_axi_sram memory = remote_memory[remote_of(packet.head.base.dst)];
    head_t      head = packet.head;
    issue_t     now_time = issue_t'(endpoints[0].vif.time_value);
    int         age = int'(signed'(now_time - head.stamp));
    int         strobe_flits;
    ni_packet   answer;
    head_t      reply;
    flit_t      flit;
    if (head.base.kind != KIND_WRITE_REQ || packet.cut_after >= 0) begin
      fail($sformatf("%s to a remote tile, which takes whole writes only", packet.describe()));
      return;
    end
    if (timeout != 0 && age >= timeout - 64) begin
      remote_stale++;
      arrive(packet, now_time, 1'b0);
      return;
    end
    arrive(packet, now_time, 1'b1);
    remote_writes++;
    strobe_flits = head.strobed ? int'(head.len) / BeatsPerStrbFlit + 1 : 0;
    for (int beat = 0; beat <= int'(head.len); beat++) begin
      data_t data = packet.flits[1+strobe_flits+beat].data;
      strb_t strobes = '1;
      if (head.strobed)
        strobes = packet.flits[1+beat/BeatsPerStrbFlit].data[(beat%BeatsPerStrbFlit)*StrbBits+:StrbBits];
      for (int lane = 0; lane < StrbBits; lane++)
      if (strobes[lane])
        memory.poke(head.addr + OffsetBits'(beat * StrbBits + lane), data[8*lane+:8]);
    end
    reply = '0;
    reply.base.kind = KIND_WRITE_RSP;
    reply.base.epoch = head.base.epoch;
    reply.base.src = head.base.dst;
    reply.base.dst = head.base.src;
    reply.id = head.id;
    reply.tag = head.tag;
    reply.gen = head.gen;
    reply.stamp = head.stamp;
    reply.resp = RESP_OKAY;
    flit = '0;
    flit.head = 1'b1;
    flit.tail = 1'b1;
    flit.data = pack_head(reply);
    answer = new();
    answer.head = reply;
    answer.flits.push_back(flit);
    answer.source = -1;
    answer.target = packet.source;
    answer.ready_cycle = cycle + remote_delay;
    endpoints[packet.source].waiting.push_back(answer);
  endfunction

  // A crafted packet from a test, delivered as it stands
  function void deliver(int target, ni_packet packet, int after_cycles);
    packet.crafted     = 1'b1;
    packet.target      = target;
    packet.ready_cycle = cycle + after_cycles;
    endpoints[target].waiting.push_back(packet);
  endfunction

  function void deliver_on(int target, ni_packet packet, vc_t vc);
    packet.forced_vc = int'(vc);
    deliver(target, packet, 0);
  endfunction

  function bit vc_fits(ni_packet packet, vc_t vc);
    if (packet.forced_vc >= 0) return int'(vc) == packet.forced_vc;
    if (vc_is_sched(vc)) return 1'b0;
    if (vc_class(vc) != packet.message_class()) return 1'b0;
    if (packet.ordered()) return vc == VcReqEscape;
    return 1'b1;
  endfunction

  // Ordered packets leave in the order they were injected, per source
  function bit may_open(ni_endpoint endpoint, int position);
    ni_packet packet = endpoint.waiting[position];
    if (packet.ready_cycle > cycle || !escape_free(packet)) return 1'b0;
    if (hold_responses && packet.message_class() == CLASS_RSP && !packet.crafted) return 1'b0;
    if (packet.ordered())
    for (int i = 0; i < position; i++)
    if (endpoint.waiting[i].ordered() && endpoint.waiting[i].source == packet.source &&
        endpoint.waiting[i].head.base.epoch == packet.head.base.epoch)
      return 1'b0;
    return 1'b1;
  endfunction

  function void open_lanes(ni_endpoint endpoint);
    for (int position = 0; position < endpoint.waiting.size(); position++) begin
      vc_t choices[$];
      ni_packet packet;
      if (!may_open(endpoint, position)) continue;
      packet = endpoint.waiting[position];
      for (int vc = 0; vc < VcCount; vc++)
      if (endpoint.lanes[vc] == null && vc_fits(packet, vc_t'(vc))) choices.push_back(vc_t'(vc));
      if (choices.size() == 0) continue;
      packet.eject_vc = choices[$urandom_range(0, choices.size() - 1)];
      packet.sent = 0;
      endpoint.lanes[packet.eject_vc] = packet;
      endpoint.waiting.delete(position);
      position--;
    end
  endfunction

  function void update(ni_endpoint endpoint);
    virtual ni_net_if vif = endpoint.vif;
    int candidates[$];

    // Credits for the local input buffer, at most one per cycle, in order
    // of injection among the VCs not held
    for (int i = 0; i < endpoint.credit_due.size(); i++) begin
      credit_t credit;
      if (endpoint.credit_hold[endpoint.credit_vc[i]]) continue;
      if (endpoint.credit_due[i] > cycle) break;
      credit.valid = 1'b1;
      credit.vc = endpoint.credit_vc[i];
      endpoint.credit_due.delete(i);
      endpoint.credit_vc.delete(i);
      endpoint.occupancy[credit.vc]--;
      endpoint.next_inject_credit = credit;
      if (trace) $display("%0d %s credit vc %0d", cycle, endpoint.name, credit.vc);
      break;
    end

    // Guard error requests
    endpoint.next_guard_valid = endpoint.guard_queue.size() > 0;
    if (endpoint.guard_queue.size() > 0) endpoint.next_guard_head = endpoint.guard_queue[0];

    // One flit per cycle out of the lanes that hold credit
    while (endpoint.eject_credit_due.size() > 0 && endpoint.eject_credit_due[0] <= cycle) begin
      vc_t vc = endpoint.eject_credit_vc.pop_front();
      endpoint.eject_credits[vc]++;
      void'(endpoint.eject_credit_due.pop_front());
    end
    open_lanes(endpoint);
    for (int vc = 0; vc < VcCount; vc++) begin
      ni_packet packet = endpoint.lanes[vc];
      if (packet == null || endpoint.eject_credits[vc] == 0) continue;
      if (packet.stall_after >= 0 && packet.sent == packet.stall_after) begin
        if (packet.resume_cycle == 0) packet.resume_cycle = cycle + packet.stall_cycles;
        if (cycle < packet.resume_cycle) continue;
      end
      candidates.push_back(vc);
    end
    if (candidates.size() > 0 && roll(eject_rate)) begin
      int       vc = candidates[$urandom_range(0, candidates.size() - 1)];
      ni_packet packet = endpoint.lanes[vc];
      flit_t    flit;
      if (packet.cut_after >= 0 && packet.sent == packet.cut_after) begin
        flit      = '0;
        flit.head = 1'b1;
        flit.tail = 1'b1;
        endpoint.lanes[vc] = null;
        packet.tail_cycle = cycle;
        arrive(packet, issue_t'(vif.time_value), 1'b0);
      end else begin
        flit = packet.flits[packet.sent];
        if (packet.sent == 0) packet.head_cycle = cycle;
        packet.sent++;
        if (packet.sent == packet.flits.size()) begin
          endpoint.lanes[vc] = null;
          packet.tail_cycle = cycle;
          if (trace) $display("%0d %s received packet #%0d", cycle, endpoint.name, packet.serial);
          arrive(packet, issue_t'(vif.time_value), !packet.head.poison);
        end
      end
      if (endpoint.lanes[vc] == null && keep_delivered) delivered.push_back(packet);
      flit.vc = vc_t'(vc);
      endpoint.eject_credits[vc]--;
      endpoint.flits_out++;
      endpoint.next_eject_valid = 1'b1;
      endpoint.next_eject_flit  = flit;
      if (trace) $display("%0d %s eject vc %0d head %0d tail %0d", cycle, endpoint.name, vc, flit.head, flit.tail);
    end
  endfunction

  // Packets of one epoch not yet delivered whole, for the bank release
  function int in_flight_epoch(logic epoch_value);
    int count = 0;
    foreach (remote_waiting[i]) if (remote_waiting[i].head.base.epoch == epoch_value) count++;
    foreach (endpoints[i]) begin
      foreach (endpoints[i].waiting[j]) if (endpoints[i].waiting[j].head.base.epoch == epoch_value) count++;
      foreach (endpoints[i].lanes[vc])
      if (endpoints[i].lanes[vc] != null && endpoints[i].lanes[vc].head.base.epoch == epoch_value) count++;
      foreach (endpoints[i].assembling[vc])
      if (endpoints[i].assembling[vc] != null && endpoints[i].assembling[vc].head.base.epoch == epoch_value)
        count++;
    end
    return count;
  endfunction

  function int in_flight();
    int count = remote_waiting.size();
    foreach (endpoints[i]) begin
      count += endpoints[i].waiting.size();
      foreach (endpoints[i].lanes[vc]) if (endpoints[i].lanes[vc] != null) count++;
    end
    return count;
  endfunction
endclass
