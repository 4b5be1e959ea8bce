// Core-side AXI manager driving the subordinate port of one NI

class ni_axi_manager;
  string               name;
  int                  core;
  virtual ni_axi_if    vif;
  ni_scoreboard        scoreboard;
  ni_ref_model         model;

  ni_txn               aw_queue[$];
  ni_txn               w_queue[$];
  ni_txn               ar_queue[$];
  ni_txn               in_flight[$];

  // Percent of cycles a channel offers or accepts a transfer
  int                  aw_rate = 100;
  int                  w_rate = 100;
  int                  ar_rate = 100;
  int                  r_ready_rate = 100;
  int                  b_ready_rate = 100;
  bit                  w_may_lead = 1'b1;

  longint              cycle;
  axi_req_t            drive_value;
  longint              present_at = -1;
  int                  ar_count;
  int                  aw_count;
  int                  w_beat;
  longint              r_beats;
  longint              last_r_cycle;
  bit                  trace;
  bit                  apart_atomics;
  longint              last_ar_cycle = -100;

  // Time base and epoch of the tile, read at each request handshake, and
  // the times and epochs of handshakes whose request packets have not yet
  // been seen. The NI registers both, so a handshake takes the values of
  // the cycle before it.
  virtual ni_net_if    time_vif;
  issue_t              handshake_times[string][$];
  logic                handshake_epochs[string][$];
  logic                previous_epoch;

  // Set by a test while the NI must take no AR or AW
  bit                  forbid_requests;
  int                  forbidden_handshakes;

  function new(string name_value, int core_value, virtual ni_axi_if vif_value,
               ni_scoreboard scoreboard_value, ni_ref_model model_value);
    name       = name_value;
    core       = core_value;
    vif        = vif_value;
    scoreboard = scoreboard_value;
    model      = model_value;
    trace      = $test$plusargs("trace");
    apart_atomics = $test$plusargs("apart_atomics");
  endfunction

  // Queue a transaction. The model evaluates it now, in issue order.
  function void push(ni_txn txn);
    txn.core       = core;
    txn.push_cycle = cycle;
    model.apply(txn);
    in_flight.push_back(txn);
    if (txn.kind == TXN_READ) ar_queue.push_back(txn);
    else begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end
  endfunction

  function int pending();
    return scoreboard.outstanding();
  endfunction

  function int open_count();
    int count = 0;
    foreach (in_flight[i]) if (!in_flight[i].complete) count++;
    return count;
  endfunction

  static function string request_key(txn_kind_e kind, axi_id_t id, axi_addr_t address);
    return $sformatf("%0d %0d %h", kind, id, address[OffsetBits-1:0]);
  endfunction

  // Takes the handshake a request packet was stamped in, one cycle behind
  // the time read at the handshake, and gives the epoch registered then
  function bit take_handshake(txn_kind_e kind, axi_id_t id, axi_addr_t address, issue_t stamp,
                              output logic epoch);
    string key = request_key(kind, id, address);
    epoch = 1'bx;
    if (!handshake_times.exists(key)) return 1'b0;
    foreach (handshake_times[key][i])
    if (handshake_times[key][i] == stamp + 1'b1) begin
      epoch = handshake_epochs[key][i];
      handshake_times[key].delete(i);
      handshake_epochs[key].delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void note_handshake(ni_txn txn);
    string key = request_key(txn.kind, txn.id, txn.addr);
    txn.request_done  = 1'b1;
    txn.request_cycle = cycle;
    if (forbid_requests) begin
      forbidden_handshakes++;
      scoreboard.fail($sformatf("%s taken while the NI must take no request", txn.describe()));
    end
    if (time_vif == null) return;
    txn.request_time  = issue_t'(time_vif.time_value);
    txn.request_epoch = previous_epoch;
    if (model.local_error(txn) != RESP_OKAY) return;
    handshake_times[key].push_back(txn.request_time);
    handshake_epochs[key].push_back(txn.request_epoch);
  endfunction

  // Requests of an epoch taken and not yet seen in the network
  function int unsent_of_epoch(logic epoch);
    int count = 0;
    foreach (handshake_epochs[key]) foreach (handshake_epochs[key][i]) if (handshake_epochs[key][i] == epoch) count++;
    return count;
  endfunction

  function bit roll(int rate);
    return rate >= 100 || $urandom_range(0, 99) < rate;
  endfunction

  // Drop everything in flight across a reset
  function void flush();
    foreach (in_flight[i])
    if (!in_flight[i].complete) begin
      model.forget(in_flight[i]);
      model.retire(in_flight[i]);
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    in_flight.delete();
    handshake_times.delete();
    handshake_epochs.delete();
    scoreboard.r_expect.delete();
    scoreboard.b_expect.delete();
    scoreboard.open_r_id = -1;
    w_beat = 0;
  endfunction

  task run();
    fork
      drive();
    join_none
  endtask

  // Sample on the rising edge and drive on the falling one
  task drive();
    vif.req = '0;
    drive_value = '0;
    forever begin
      @(posedge vif.clk_i);
      cycle = ni_tb_status_pkg::now;
      // A test may present requests in the first cycle after reset
      if (!vif.rst_ni) begin
        if (cycle == present_at) update();
        else drive_value = '0;
      end else begin
        sample();
        update();
      end
      if (time_vif != null) previous_epoch = time_vif.epoch;
      @(negedge vif.clk_i);
      vif.req = drive_value;
    end
  endtask

  // Transfers completed on this edge. An AR taken in the same cycle as an
  // atomic's AW comes first in the read order of its ID.
  function void sample();
    if (vif.req.ar_valid && vif.rsp.ar_ready) begin
      ni_txn txn = ar_queue.pop_front();
      note_handshake(txn);
      scoreboard.expect_txn(txn);
      ar_count++;
      last_ar_cycle = cycle;
      if (trace) $display("%0d %s AR %s", cycle, name, txn.describe());
    end
    if (vif.req.aw_valid && vif.rsp.aw_ready) begin
      ni_txn txn = aw_queue.pop_front();
      note_handshake(txn);
      scoreboard.expect_txn(txn);
      aw_count++;
      if (trace) $display("%0d %s AW %s", cycle, name, txn.describe());
    end
    if (vif.req.w_valid && vif.rsp.w_ready) begin
      if (!w_queue[0].request_done)
        scoreboard.fail($sformatf("%s: W beat taken before its AW", w_queue[0].describe()));
      w_beat++;
      if (w_beat == w_queue[0].beats()) begin
        ni_txn txn = w_queue.pop_front();
        txn.data_cycle = cycle;
        w_beat = 0;
      end
    end
    if (vif.rsp.r_valid && vif.req.r_ready) begin
      if (trace) $display("%0d %s R id %0d resp %0d last %0d", cycle, name, vif.rsp.r.id, vif.rsp.r.resp,
                          vif.rsp.r.last);
      r_beats++;
      last_r_cycle = cycle;
      scoreboard.got_r(vif.rsp.r, cycle);
    end
    if (vif.rsp.b_valid && vif.req.b_ready) begin
      if (trace) $display("%0d %s B id %0d resp %0d", cycle, name, vif.rsp.b.id, vif.rsp.b.resp);
      scoreboard.got_b(vif.rsp.b, cycle);
    end
    while (in_flight.size() > 0 && in_flight[0].complete) void'(in_flight.pop_front());
  endfunction

  function void update();
    axi_req_t next;
    next = vif.req;

    // AW
    if (!(vif.req.aw_valid && !vif.rsp.aw_ready)) begin
      next.aw_valid = 1'b0;
      if (aw_queue.size() > 0 && roll(aw_rate)) begin
        ni_txn txn = aw_queue[0];
        next.aw_valid = 1'b1;
        next.aw.id    = txn.id;
        next.aw.addr  = txn.addr;
        next.aw.len   = 8'(txn.len);
        next.aw.size  = txn.size;
        next.aw.burst = txn.burst;
        next.aw.user  = atomic_e'(txn.user);
      end
    end

    // W, which may run ahead of its AW when allowed
    if (!(vif.req.w_valid && !vif.rsp.w_ready)) begin
      next.w_valid = 1'b0;
      if (w_queue.size() > 0 && roll(w_rate) &&
          (w_may_lead || w_queue[0].request_done || (next.aw_valid && aw_queue[0] == w_queue[0]))) begin
        ni_txn txn = w_queue[0];
        next.w_valid = 1'b1;
        next.w.data  = txn.data[w_beat];
        next.w.strb  = txn.strb[w_beat];
        next.w.last  = w_beat == txn.len;
      end
    end

    // AR
    if (!(vif.req.ar_valid && !vif.rsp.ar_ready)) begin
      next.ar_valid = 1'b0;
      if (ar_queue.size() > 0 && roll(ar_rate)) begin
        ni_txn txn = ar_queue[0];
        next.ar_valid = 1'b1;
        next.ar.id    = txn.id;
        next.ar.addr  = txn.addr;
        next.ar.len   = 8'(txn.len);
        next.ar.size  = txn.size;
        next.ar.burst = txn.burst;
      end
    end

    // Debug knob that keeps an atomic's AW a few cycles away from any AR
    if (apart_atomics && next.aw_valid && aw_queue[0].kind == TXN_ATOMIC) begin
      if (vif.req.aw_valid && !vif.rsp.aw_ready) next.ar_valid = 1'b0;
      else if (next.ar_valid || cycle - last_ar_cycle < 4) next.aw_valid = 1'b0;
    end

    next.r_ready = roll(r_ready_rate);
    next.b_ready = roll(b_ready_rate);
    drive_value = next;
  endfunction

  // Wait until nothing is outstanding or the limit passes
  task drain(int limit_cycles, output bit drained);
    longint stop = cycle + limit_cycles;
    drained = 1'b0;
    while (cycle < stop) begin
      if (pending() == 0 && aw_queue.size() == 0 && ar_queue.size() == 0 && w_queue.size() == 0) begin
        drained = 1'b1;
        return;
      end
      @(posedge vif.clk_i);
    end
  endtask
endclass
