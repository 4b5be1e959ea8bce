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

  // New-schedule flits start one longest path after the commit, so they
  // never meet an old one on an output
  function int guard();
    int longest = 0;
    foreach (schedule.flows[0][i])
      if (route.hops(schedule.flows[0][i].src, schedule.flows[0][i].dst) > longest)
        longest = route.hops(schedule.flows[0][i].src, schedule.flows[0][i].dst);
    return (longest + 1) * schedule.hop_cycles();
  endfunction

  // Old-schedule flits up to T, new-schedule flits from one longest path
  // after T
  virtual task stimulus();
    longint unsigned at;
    longint unsigned length = longint'(schedule.length[0]);
    int              target;
    write_bank(1, route);
    at = time_of(root) + longint'(commit_lead);
    start_watch(at, 1'b1);
    arm_commit(at, timeout_cycles + 200);
    // The flit count ends the run only after the commit
    target = flit_target;
    flit_target = 1 << 30;
    send_periods(0, (time_of(root) + 200) / length, at / length + 1, at);
    flit_target = target;
    wait_time(root, at);
    foreach (flits[serial]) if (flits[serial].here >= 0) crossed++;
    $display("cycle %0d: commit at %0d with %0d scheduled flits in flight", cycle, at, crossed);
    wait_time(root, at + 64);
    check_flips();
    send_periods(1, (at + longint'(guard())) / length + 1, '1);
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
    if (crossed == 0) fail("no scheduled flit was in flight at the commit");
    if (in_flight > 0) fail($sformatf("%0d scheduled flits never delivered", in_flight));
    if (delivered < flit_target)
      fail($sformatf("only %0d of %0d scheduled flits delivered", delivered, flit_target));
  endfunction
endclass
