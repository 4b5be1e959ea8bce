// Scheduled flits demoted on purpose, delivered late and counted

class sched_demote_test extends sched_exact_test;
  localparam reg_addr_t RegDemotions = RegCountBase + 14'h02E;
  localparam reg_addr_t RegSchedInjected = RegSlotCtrlBase + 14'h013;
  localparam reg_addr_t RegSchedLate = RegSlotCtrlBase + 14'h014;
  localparam reg_addr_t RegSchedDelivered = RegSlotCtrlBase + 14'h015;

  // One flow loses its slot at the first router after its source, and
  // another is handed to the NI one cycle before its launch time in every
  // other period
  int withheld_flow = -1;
  int withheld_tile;
  int withheld_output;
  int withheld_slot;
  int late_flow = -1;
  int planned_late [int];
  int withheld_seen;
  int withheld_demoted;
  int late_delivered;
  int credit_late [int];

  virtual function void configure();
    super.configure();
    flit_target = 200;
    void'($value$plusargs("sched_flits=%d", flit_target));
  endfunction

  virtual function void prepare();
    super.prepare();
    foreach (schedule.flows[0][i]) begin
      sched_hop_t hops[$];
      void'(schedule.path_of(route, schedule.flows[0][i], hops));
      if (withheld_flow < 0 && hops.size() >= 3) begin
        withheld_flow = i;
        withheld_tile = hops[1].tile;
        withheld_output = hops[1].output_port;
        withheld_slot = (schedule.flows[0][i].slot + hops[1].delay) % schedule.length[0];
      end
    end
    if (withheld_flow < 0) $fatal(1, "sched_demote: %s has no flow of two hops", schedule_path);
    for (int bank = 0; bank < 2; bank++) begin
      longint k = schedule.key(bank, withheld_tile, withheld_output, withheld_slot);
      schedule.owner.delete(k);
      schedule.owner_line.delete(k);
    end

    // The late flow is one whose source sends nothing in the next 12 slots,
    // so the late handover delays no other flit at the core. While the late
    // flit waits for its grant at the router, it can still hold back the
    // next flits of its tile.
    foreach (schedule.flows[0][i]) begin
      bit clear = 1;
      if (i == withheld_flow || late_flow >= 0) continue;
      foreach (schedule.flows[0][j]) begin
        int ahead = (schedule.flows[0][j].slot - schedule.flows[0][i].slot + schedule.length[0]) %
            schedule.length[0];
        if (j != i && schedule.flows[0][j].src == schedule.flows[0][i].src && ahead <= SchedLead)
          clear = 0;
      end
      if (clear) late_flow = i;
    end
    if (late_flow < 0) $fatal(1, "sched_demote: %s has no flow to hand over late", schedule_path);
    $display("sched_demote: flow of line %0d loses slot %0d of tile %0d output %s, flow of line %0d handed over late in odd periods",
             schedule.flows[0][withheld_flow].line, withheld_slot, withheld_tile,
             port_name(withheld_output), schedule.flows[0][late_flow].line);
  endfunction

  virtual function int handover_lead(int bank, sched_flow_t flow, longint unsigned launch);
    if (flow.index != late_flow || (launch / longint'(schedule.length[bank])) % 2 == 0) return 0;
    planned_late[flow.src] = planned_late.exists(flow.src) ? planned_late[flow.src] + 1 : 1;
    return 1;
  endfunction

  virtual function bit must_demote(int serial, int tile);
    return flits.exists(serial) && flits[serial].flow == withheld_flow && tile == withheld_tile;
  endfunction

  // A demotion explained by the withheld slot or by a waiting flit ahead
  // makes its flit late from there on. Any other is a deviation.
  virtual function void demotion(int serial, int tile, bit explained);
    if (!explained) return;
    flits[serial].marked = 1;
    if (must_demote(serial, tile)) withheld_demoted++;
  endfunction

  // The NI misses a flit's launch time for want of a scheduled credit only
  // while earlier flits of its tile hold the VC. Any other late injection
  // is a deviation.
  virtual function bit late_injection(int serial, int tile, bit explained);
    if (!explained) return 0;
    credit_late[tile] = credit_late.exists(tile) ? credit_late[tile] + 1 : 1;
    return 1;
  endfunction

  virtual function bit excused_flit(int serial);
    return flits.exists(serial) && (flits[serial].marked || flits[serial].handed_late);
  endfunction

  virtual function void delivered_flit(sched_flit_t flit);
    if (flit.flow == withheld_flow) withheld_seen++;
    if (flit.handed_late) begin
      late_delivered++;
      if (!flit.injected_late)
        fail($sformatf("a flit of tile %0d handed over late (launch %0d) was injected without the late mark",
                       flit.src, flit.launch));
    end
    if ((flit.marked || flit.handed_late) && !flit.delivered_late)
      fail($sformatf("a demoted flit of tile %0d (launch %0d) was delivered without the late mark",
                     flit.src, flit.launch));
    if (flit.flow == withheld_flow && !flit.marked && !flit.handed_late)
      fail($sformatf("a flit of the withheld flow (launch %0d) was not demoted at tile %0d",
                     flit.launch, withheld_tile));
  endfunction

  // Counter registers of every tile against the flits seen
  task check_counters();
    for (int t = 0; t < tiles; t++) begin
      reg_data_t value;
      int        expected;
      if (!map.tile_alive(t)) continue;
      read_register(t, RegDemotions, value);
      expected = demotions_at.exists(t) ? demotions_at[t] : 0;
      if (value != reg_data_t'(expected))
        fail($sformatf("tile %0d: DEMOTIONS is %0d, %0d flits were demoted there", t, value,
                       expected));
      read_register(t, RegSchedLate, value);
      expected = (planned_late.exists(t) ? planned_late[t] : 0) +
          (credit_late.exists(t) ? credit_late[t] : 0);
      if (value != reg_data_t'(expected) || (late_at.exists(t) ? late_at[t] : 0) != expected)
        fail($sformatf("tile %0d: SCHED_LATE is %0d and %0d flits were injected late, %0d were handed over late and %0d found no credit",
                       t, value, late_at.exists(t) ? late_at[t] : 0,
                       planned_late.exists(t) ? planned_late[t] : 0,
                       credit_late.exists(t) ? credit_late[t] : 0));
      read_register(t, RegSchedInjected, value);
      expected = injected_at.exists(t) ? injected_at[t] : 0;
      if (value != reg_data_t'(expected))
        fail($sformatf("tile %0d: SCHED_INJECTED is %0d, %0d flits were injected", t, value,
                       expected));
      read_register(t, RegSchedDelivered, value);
      expected = delivered_at.exists(t) ? delivered_at[t] : 0;
      if (value != reg_data_t'(expected))
        fail($sformatf("tile %0d: SCHED_DELIVERED is %0d, %0d flits were delivered", t, value,
                       expected));
    end
  endtask

  virtual task stimulus();
    int waited = 0;
    wait_cycles(4);
    rate_window = 1;
    send_periods(0, (time_of(root) + 200) / longint'(schedule.length[0]), '1);
    while (flits.num() > 0 && waited < 4000) begin
      wait_cycles(10);
      waited += 10;
    end
    wait_cycles(10);
    rate_window = 0;
    check_counters();
    stop_traffic = 1;
    done = 1;
  endtask

  virtual function void results();
    int total_late = 0;
    int total_short = 0;
    foreach (planned_late[t]) total_late += planned_late[t];
    foreach (credit_late[t]) total_short += credit_late[t];
    super.results();
    $display("sched_demote: %0d flits of the withheld flow delivered, %0d demoted at tile %0d, %0d more behind a waiting flit, %0d of %0d late handovers delivered, %0d injected late behind waiting flits",
             withheld_seen, withheld_demoted, withheld_tile, cascades, late_delivered, total_late,
             total_short);
    if (withheld_demoted == 0) fail("no flit was demoted at the withheld slot");
    if (total_late == 0 || late_delivered != total_late)
      fail($sformatf("%0d of %0d flits handed over late were delivered", late_delivered,
                     total_late));
  endfunction
endclass
