// Core reset of one tile in mid-schedule

class sched_reset_test extends sched_base_test;
  int settle = 3000;
  bit touches   [int];
  longint unsigned excuse_until;
  bit first_cycle_checked;

  virtual function void configure();
    super.configure();
    load_permille = 300;
    timeout_cycles = 6000;
    reset_by_test = 1;
  endfunction

  // A tile on as many scheduled paths as possible, other than the root
  virtual function void prepare();
    int best = -1;
    super.prepare();
    for (int t = 0; t < tiles; t++) begin
      int count = 0;
      if (!map.tile_alive(t) || t == root) continue;
      foreach (schedule.flows[0][i]) begin
        sched_hop_t hops[$];
        void'(schedule.path_of(route, schedule.flows[0][i], hops));
        foreach (hops[h]) if (hops[h].tile == t) count++;
      end
      if (count > best) begin
        best = count;
        reset_tile = t;
      end
    end
    foreach (schedule.flows[0][i]) begin
      sched_hop_t hops[$];
      void'(schedule.path_of(route, schedule.flows[0][i], hops));
      foreach (hops[h]) if (hops[h].tile == reset_tile) touches[i] = 1;
    end
    $display("sched_reset: tile %0d is on %0d of %0d flows", reset_tile, touches.num(),
             schedule.flows[0].size());
  endfunction

  // Flows through the reset tile may lose or delay flits until it is set up
  // again, and every other flow must stay exact
  virtual function bit excused_flit(int serial);
    return flits.exists(serial) && touches.exists(flits[serial].flow) &&
        flits[serial].launch < excuse_until;
  endfunction

  // Edges reach the test only while the tile is out of reset, and the
  // clock model arms the probe from just before the release to just after
  // the first edge, so the first armed edge is the first cycle after reset
  virtual function void tile_edge(int tile);
    if (tile == reset_tile && probe_armed && probe_tile == tile && !first_cycle_checked) begin
      first_cycle_checked = 1;
      if (tile_view[tile].sched_tx_ready)
        fail($sformatf("tile %0d: sched_tx_ready high in the first cycle after reset", tile));
    end
    super.tile_edge(tile);
  endfunction

  // The tile is back: its links, slot tables, lengths and reservation, and
  // the mask bits that its neighbours set when the links went down
  task restore();
    write_register(reset_tile, RegRouterBase + reg_addr_t'(VcSched), reg_data_t'(reservation));
    for (int port = 0; port < MeshPorts; port++) begin
      int next = map.neighbour(reset_tile, port);
      if (next < 0 || !map.link_alive(reset_tile, port)) continue;
      write_register(next, link_register(port ^ 2, 0), 32'h5);
    end
    for (int bank = 0; bank < 2; bank++)
      for (int output_port = 0; output_port < OutputCount; output_port++) begin
        for (int slot = 0; slot < SlotEntries; slot++) begin
          int owner = schedule.owner_of(bank, reset_tile, output_port, slot);
          if (owner != Unowned)
            write_register(reset_tile, slot_entry_register(bank, output_port, slot),
                           reg_data_t'(owner));
        end
        write_register(reset_tile, slot_length_register(bank, output_port),
                       reg_data_t'(schedule.length[bank]));
      end
  endtask

  // The reset starts once half the flits have arrived, and the tile is set
  // up again between two periods once it is back
  bit restored;

  virtual task between_periods();
    if (!reset_now && delivered >= flit_target / 2) begin
      $display("cycle %0d: tile %0d reset in mid-schedule", cycle, reset_tile);
      reset_now = 1;
    end
    if (reset_now && !restored && !tile_in_reset.exists(reset_tile) && first_cycle_checked) begin
      wait_cycles(settle);
      restore();
      excuse_until = time_of(root) + 200;
      restored = 1;
      $display("cycle %0d: tile %0d set up again, flows through it exact from time %0d", cycle,
               reset_tile, excuse_until);
    end
  endtask

  virtual task stimulus();
    excuse_until = '1;
    send_periods(0, (time_of(root) + 200) / longint'(schedule.length[0]), '1);
    wait_cycles(400);
    stop_traffic = 1;
    done = 1;
  endtask

  virtual function void results();
    int in_flight = 0;
    foreach (flits[serial]) if (flits[serial].here >= 0 && !excused_flit(serial)) in_flight++;
    report();
    $display("sched_reset: %0d flits of flows through tile %0d excused", excused, reset_tile);
    if (!first_cycle_checked) fail("the first cycle after the reset was not checked");
    if (in_flight > 0) fail($sformatf("%0d scheduled flits never delivered", in_flight));
  endfunction
endclass
