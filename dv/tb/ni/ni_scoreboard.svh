// Per-ID order and contents of R and B at one core port

// Completed transactions: kind, burst type and length, atomic opcode and response
covergroup ni_txn_cover with function sample (txn_kind_e kind, logic [1:0] burst, atomic_e op,
                                              int len, axi_resp_e resp);
  kind_point: coverpoint kind {bins read = {TXN_READ}; bins write = {TXN_WRITE}; bins atomic = {TXN_ATOMIC};}
  burst_point: coverpoint burst {bins fixed = {2'b00}; bins incr = {2'b01}; bins wrap = {2'b10};
                                 bins reserved = {2'b11};}
  atomic_point: coverpoint op iff (kind == TXN_ATOMIC) {bins fetch_add = {ATOMIC_FETCH_ADD};
                                                        bins cas = {ATOMIC_CAS};}
  len_point: coverpoint len {bins single = {0}; bins short_burst = {[1 : 7]};
                             bins long_burst = {[8 : 14]}; bins full = {15}; bins over = {[16 : 255]};}
  resp_point: coverpoint resp {bins okay = {RESP_OKAY}; bins slverr = {RESP_SLVERR};
                               bins decerr = {RESP_DECERR};}
  kind_burst: cross kind_point, burst_point;
  kind_resp: cross kind_point, resp_point;
endgroup

class ni_scoreboard;
  ni_txn_cover points;
  string       name;
  ni_ref_model model;
  ni_txn       r_expect[int][$];
  ni_txn       b_expect[int][$];
  int          errors;
  int          reads_done;
  int          writes_done;
  int          atomics_done;
  int          error_responses;
  int          beats_checked;
  longint      latency_sum;
  int          latency_count;
  int          open_r_id = -1;

  function new(string name_value, ni_ref_model model_value);
    name  = name_value;
    model = model_value;
    points = new();
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= 20) $error("%s: %s", name, message);
  endfunction

  // Called at the request handshake, ARs of a cycle before its AW
  function void expect_txn(ni_txn txn);
    if (txn.has_r()) r_expect[int'(txn.id)].push_back(txn);
    if (txn.is_write_channel()) b_expect[int'(txn.id)].push_back(txn);
  endfunction

  function int outstanding();
    int count = 0;
    foreach (r_expect[id]) count += r_expect[id].size();
    foreach (b_expect[id]) count += b_expect[id].size();
    return count;
  endfunction

  function bit resp_allowed(ni_txn txn, axi_resp_e resp);
    if (resp == txn.expect_resp && (resp != RESP_OKAY || txn.allow_okay)) return 1'b1;
    if (resp == RESP_SLVERR && txn.allow_slverr) return 1'b1;
    return 1'b0;
  endfunction

  function void finish_txn(ni_txn txn, longint cycle);
    if (txn.kind == TXN_ATOMIC && !(txn.data_done && txn.b_done)) return;
    txn.complete = 1'b1;
    txn.done_cycle = cycle;
    latency_sum += cycle - txn.push_cycle;
    latency_count++;
    points.sample(txn.kind, txn.burst, txn.op, txn.len,
                  txn.kind == TXN_READ ? txn.got_resp : txn.got_b_resp);
    case (txn.kind)
      TXN_READ:  reads_done++;
      TXN_WRITE: writes_done++;
      default:   atomics_done++;
    endcase
  endfunction

  function void got_r(axi_r_t beat, longint cycle);
    ni_txn txn;
    int    index;
    if (!r_expect.exists(int'(beat.id)) || r_expect[int'(beat.id)].size() == 0) begin
      fail($sformatf("R beat with id %0d and nothing outstanding", beat.id));
      return;
    end
    if (open_r_id >= 0 && open_r_id != int'(beat.id))
      fail($sformatf("R beat of id %0d inside the open burst of id %0d", beat.id, open_r_id));
    open_r_id = beat.last ? -1 : int'(beat.id);
    txn   = r_expect[int'(beat.id)][0];
    index = txn.beats_seen;
    if (index == 0) txn.got_resp = beat.resp;
    if (!resp_allowed(txn, beat.resp))
      fail($sformatf("%s: R beat %0d resp %s, expected %s%s", txn.describe(), index,
                     beat.resp.name(), txn.expect_resp.name(), txn.allow_slverr ? " or SLVERR" : ""));
    else if (beat.resp != RESP_OKAY && beat.data != '0)
      fail($sformatf("%s: R beat %0d with %s carries data %h", txn.describe(), index,
                     beat.resp.name(), beat.data));
    else if (beat.resp == RESP_OKAY && index < txn.expect_data.size()) begin
      data_t difference = (beat.data ^ txn.expect_data[index]) & txn.expect_mask[index];
      beats_checked++;
      if (difference != '0)
        fail($sformatf("%s: R beat %0d data\n  got      %h\n  expected %h\n  mask     %h",
                       txn.describe(), index, beat.data, txn.expect_data[index],
                       txn.expect_mask[index]));
    end
    if (beat.resp != RESP_OKAY) txn.got_resp = beat.resp;
    txn.beats_seen++;
    if (beat.last != (txn.beats_seen == txn.expect_data.size()))
      fail($sformatf("%s: RLAST %0d on beat %0d of %0d", txn.describe(), beat.last, index,
                     txn.expect_data.size()));
    if (beat.last || txn.beats_seen >= txn.expect_data.size()) begin
      void'(r_expect[int'(beat.id)].pop_front());
      txn.data_done = 1'b1;
      if (txn.kind == TXN_ATOMIC && txn.b_done && txn.got_resp != txn.got_b_resp)
        fail($sformatf("%s: B resp %s but R resp %s", txn.describe(), txn.got_b_resp.name(),
                       txn.got_resp.name()));
      if (txn.got_resp != RESP_OKAY) begin
        error_responses++;
        if (txn.kind == TXN_ATOMIC && txn.got_resp == RESP_SLVERR) model.forget(txn);
      end
      finish_txn(txn, cycle);
    end
  endfunction

  function void got_b(axi_b_t response, longint cycle);
    ni_txn txn;
    if (!b_expect.exists(int'(response.id)) || b_expect[int'(response.id)].size() == 0) begin
      fail($sformatf("B with id %0d and nothing outstanding", response.id));
      return;
    end
    txn = b_expect[int'(response.id)].pop_front();
    if (!resp_allowed(txn, response.resp))
      fail($sformatf("%s: B resp %s, expected %s%s", txn.describe(), response.resp.name(),
                     txn.expect_resp.name(), txn.allow_slverr ? " or SLVERR" : ""));
    if (response.resp != RESP_OKAY) begin
      if (txn.kind == TXN_WRITE) error_responses++;
      if (response.resp == RESP_SLVERR) model.forget(txn);
    end
    txn.got_b_resp = response.resp;
    if (txn.kind == TXN_ATOMIC && txn.data_done && txn.got_resp != response.resp)
      fail($sformatf("%s: R resp %s but B resp %s", txn.describe(), txn.got_resp.name(),
                     response.resp.name()));
    txn.b_done = 1'b1;
    finish_txn(txn, cycle);
  endfunction

  function void report();
    $display("%s: %0d reads, %0d writes, %0d atomics, %0d error responses, %0d beats checked, %0d outstanding, mean latency %0d",
             name, reads_done, writes_done, atomics_done, error_responses, beats_checked,
             outstanding(), latency_count ? latency_sum / latency_count : 0);
  endfunction
endclass
