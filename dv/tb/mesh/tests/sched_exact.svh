// Scheduled-traffic target: every hop exactly 2 + L under full best-effort load

class sched_exact_test extends sched_base_test;
  int drain_cycles = 400;

  virtual task stimulus();
    send_periods(0, (time_of(root) + 200) / longint'(schedule.length[0]), '1);
    wait_cycles(drain_cycles);
    stop_traffic = 1;
    done = 1;
  endtask

  virtual function void results();
    int in_flight = 0;
    foreach (flits[serial]) if (flits[serial].here >= 0) in_flight++;
    report();
    print_histograms();
    $display("sched_exact: %0d scheduled flits delivered over %0d hops at L = %0d, hop latency %0d to %0d cycles, %0d deviations",
             delivered, hops_measured, link_latency, min_hop(), max_hop(), deviations);
    if (delivered < flit_target)
      fail($sformatf("only %0d of %0d scheduled flits delivered", delivered, flit_target));
    if (in_flight > 0) fail($sformatf("%0d scheduled flits never delivered", in_flight));
  endfunction
endclass
