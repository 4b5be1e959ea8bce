// Scheduled flits in flight across a commit keep their own epoch's bank

class sched_commit_test extends sched_base_test;
  int commit_lead = 3000;
  int shift;
  int crossed;

  // Bank 1 moves every flow by half a table, so a flit looked up in the
  // wrong bank finds no slot and is demoted
  virtual function void prepare();
    super.prepare();
    shift = schedule.length[1] / 2;
    foreach (schedule.flows[1][i])
      schedule.flows[1][i].slot = (schedule.flows[1][i].slot + shift) % schedule.length[1];
    foreach (schedule.owner[k]) if (k >= schedule.key(1, 0, 0, 0)) begin
      schedule.owner.delete(k);
      schedule.owner_line.delete(k);
    end
    if (!schedule.derive(route, 1)) $fatal(1, "bank 1: %s", schedule.error_text);
  endfunction

  // One longest path: old-schedule flits launched before T are in flight
  // at most this long after it
  function int guard();
    int longest = 0;
    foreach (schedule.flows[0][i])
      if (route.hops(schedule.flows[0][i].src, schedule.flows[0][i].dst) > longest)
        longest = route.hops(schedule.flows[0][i].src, schedule.flows[0][i].dst);
    return (longest + 1) * schedule.hop_cycles();
  endfunction

  // Outputs that old-schedule flits launched shortly before T hold, by
  // router, output and arrival cycle
  longint unsigned commit_at;
  bit              old_claims[longint];
  longint unsigned first_new = '1;
  int              early_new;
  int              left_out;

  function longint claim_key(int tile, int output_port, longint unsigned arrival);
    return (longint'(arrival) * 65536 + longint'(tile)) * OutputCount + longint'(output_port);
  endfunction

  function void claim_old(longint unsigned from);
    longint unsigned length = longint'(schedule.length[0]);
    for (longint unsigned period = from / length; period * length < commit_at; period++)
      foreach (schedule.flows[0][i]) begin
        longint unsigned launch = period * length + longint'(schedule.flows[0][i].slot);
        sched_hop_t      hops[$];
        if (launch < from || launch >= commit_at) continue;
        void'(schedule.path_of(route, schedule.flows[0][i], hops));
        foreach (hops[h])
          old_claims[claim_key(hops[h].tile, hops[h].output_port, launch + hops[h].delay)] = 1;
      end
  endfunction

  // The NI picks a flit two cycles before its launch time and stamps the
  // epoch it registered a cycle earlier, so new-schedule flits start at
  // T + 3. A flit that would meet an old one on an output is left out, as
  // the compiler would.
  virtual function bit keep_flit(int bank, sched_flow_t flow, longint unsigned launch);
    sched_hop_t hops[$];
    if (bank == 0) return 1;
    if (launch < commit_at + 3) return 0;
    void'(schedule.path_of(route, flow, hops));
    foreach (hops[h])
      if (old_claims.exists(claim_key(hops[h].tile, hops[h].output_port, launch + hops[h].delay))) begin
        left_out++;
        return 0;
      end
    if (launch < first_new) first_new = launch;
    if (launch < commit_at + longint'(guard())) early_new++;
    return 1;
  endfunction

  // Old-schedule flits that reached their last router at T or later were
  // in flight across the commit
  virtual function void delivered_flit(sched_flit_t flit);
    if (flit.bank == 0 && flit.launch < commit_at && flit.arrival >= commit_at) crossed++;
  endfunction

  // Old-schedule flits up to T, new-schedule flits from the first slot
  // after T whose flit carries the new epoch
  virtual task stimulus();
    longint unsigned length = longint'(schedule.length[0]);
    int              target;
    write_bank(1, route);
    commit_at = time_of(root) + longint'(commit_lead);
    start_watch(commit_at, 1'b1);
    arm_commit(commit_at, timeout_cycles + 200);
    claim_old((commit_at > longint'(guard())) ? commit_at - longint'(guard()) : 0);

    // The flit count applies to new-schedule flits only
    target = flit_target;
    flit_target = 1 << 30;
    send_periods(0, (time_of(root) + 200) / length, commit_at / length + 1, commit_at);
    flit_target = delivered + target;
    send_periods(1, commit_at / length, '1);
    wait_time(root, commit_at + 64);
    check_flips();
    wait_cycles(400);
    stop_traffic = 1;
    done = 1;
  endtask

  virtual function void results();
    int in_flight = 0;
    foreach (flits[serial]) if (flits[serial].here >= 0) in_flight++;
    report();
    $display("sched_commit: %0d flits crossed the commit, %0d delivered, %0d deviations", crossed,
             delivered, deviations);
    $display("sched_commit: first new-schedule launch at T + %0d, %0d new flits inside the guard window, %0d left out for meeting an old flit",
             longint'(first_new - commit_at), early_new, left_out);
    if (crossed == 0) fail("no scheduled flit was in flight at the commit");
    if (early_new == 0) fail("no new-schedule flit was launched before one longest path after T");
    if (in_flight > 0) fail($sformatf("%0d scheduled flits never delivered", in_flight));
    if (delivered < flit_target)
      fail($sformatf("only %0d of %0d scheduled flits delivered", delivered, flit_target));
  endfunction
endclass
