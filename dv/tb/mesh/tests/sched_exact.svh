// Scheduled-traffic target: every hop exactly 2 + L under full best-effort load

class sched_exact_test extends sched_base_test;
  int drain_cycles = 400;
  real offered_floor = 0.99;

  // Full injection rate: every core keeps four requests queued and presents
  // one in every cycle, so only the NI's ready limits best effort
  virtual function void configure();
    super.configure();
    core_stall_permille = 0;
    max_outstanding = 1 << 20;
    core_queue_limit = 4;
  endfunction

  // The rates are counted from the cycle after the cores' queues first
  // fill
  virtual task stimulus();
    wait_cycles(4);
    rate_window = 1;
    send_periods(0, (time_of(root) + 200) / longint'(schedule.length[0]), '1);
    wait_cycles(drain_cycles);
    rate_window = 0;
    stop_traffic = 1;
    done = 1;
  endtask

  // Best-effort requests presented and taken at each live core while the
  // scheduled flits ran, as mean and lowest over the tiles
  function void report_rates();
    real offered_sum = 0.0;
    real accepted_sum = 0.0;
    real offered_low = 2.0;
    real accepted_low = 2.0;
    int  offered_tile = -1;
    int  accepted_tile = -1;
    int  counted = 0;
    longint idle = 0;
    for (int t = 0; t < tiles; t++) begin
      real offered;
      real accepted;
      if (!map.tile_alive(t)) continue;
      if (!rate_cycles.exists(t) || rate_cycles[t] == 0) begin
        fail($sformatf("tile %0d: no core cycles counted for the best-effort rates", t));
        continue;
      end
      idle += rate_cycles[t] - rate_offered[t];
      offered = real'(rate_offered[t]) / real'(rate_cycles[t]);
      accepted = real'(rate_accepted[t]) / real'(rate_cycles[t]);
      offered_sum += offered;
      accepted_sum += accepted;
      if (offered < offered_low) begin
        offered_low = offered;
        offered_tile = t;
      end
      if (accepted < accepted_low) begin
        accepted_low = accepted;
        accepted_tile = t;
      end
      counted++;
    end
    if (counted == 0) return;
    $display("sched_exact: best effort over %0d core cycles a tile: a request presented in %0.2f %% of cycles (lowest %0.2f %%, tile %0d, %0d core cycles without one on all tiles), %0.4f requests taken a cycle (lowest %0.4f, tile %0d)",
             rate_cycles[first_live()], 100.0 * offered_sum / counted, 100.0 * offered_low,
             offered_tile, idle, accepted_sum / counted, accepted_low, accepted_tile);

    // The target holds only with best effort offered at the full rate
    if (offered_low < offered_floor)
      fail($sformatf("tile %0d presented a best-effort request in only %0.2f %% of core cycles",
                     offered_tile, 100.0 * offered_low));
  endfunction

  virtual function void results();
    int in_flight = 0;
    int never_injected = 0;
    foreach (flits[serial]) begin
      if (flits[serial].here >= 0) in_flight++;
      else never_injected++;
    end
    report();
    print_histograms();
    $display("sched_exact: %0d scheduled flits delivered over %0d hops at L = %0d, hop latency %0d to %0d cycles, %0d deviations",
             delivered, hops_measured, link_latency, min_hop(), max_hop(), deviations);
    report_rates();
    if (delivered < flit_target)
      fail($sformatf("only %0d of %0d scheduled flits delivered", delivered, flit_target));
    if (in_flight > 0) fail($sformatf("%0d scheduled flits never delivered", in_flight));
    if (never_injected > 0)
      fail($sformatf("%0d scheduled flits handed to the cores never injected", never_injected));
  endfunction
endclass
