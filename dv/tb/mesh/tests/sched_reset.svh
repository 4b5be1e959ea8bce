// Core reset of one tile in mid-schedule

class sched_reset_test extends sched_base_test;
  bit touches   [int];
  bit shares    [int];
  bit held_inputs [int];
  longint unsigned excuse_until;
  bit first_cycle_checked;
  bit restored;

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

    // Flits that wait for the tile's links hold the scheduled VC of every
    // input on their way, the source's local input included, so flows that
    // share such an input wait behind them
    held_source[reset_tile] = 1;
    foreach (touches[i]) begin
      sched_hop_t hops[$];
      held_source[schedule.flows[0][i].src] = 1;
      void'(schedule.path_of(route, schedule.flows[0][i], hops));
      foreach (hops[h]) held_inputs[hops[h].tile*PortCount+hops[h].input_port] = 1;
    end
    foreach (schedule.flows[0][i]) begin
      sched_hop_t hops[$];
      if (touches.exists(i)) continue;
      void'(schedule.path_of(route, schedule.flows[0][i], hops));
      foreach (hops[h]) if (held_inputs.exists(hops[h].tile * PortCount + hops[h].input_port))
        shares[i] = 1;
    end
    $display("sched_reset: tile %0d is on %0d of %0d flows, %0d more share an input with them",
             reset_tile, touches.num(), schedule.flows[0].size(), shares.num());
  endfunction

  // Flits of flows through the tile delivered after it was set up again
  int after_restore;

  virtual function void delivered_flit(sched_flit_t flit);
    if (restored && touches.exists(flit.flow) && flit.launch >= excuse_until) after_restore++;
  endfunction

  // Until the tile is set up again, flows through it may lose or delay
  // flits, and flows that share an input with them may deliver late but
  // lose nothing. Every other flow must stay exact.
  function bit may_be_lost(int serial);
    return flits.exists(serial) && touches.exists(flits[serial].flow) &&
        flits[serial].launch < excuse_until;
  endfunction

  virtual function bit excused_flit(int serial);
    return may_be_lost(serial) || (flits.exists(serial) && shares.exists(flits[serial].flow) &&
                                   flits[serial].launch < excuse_until);
  endfunction

  // The release edge is the only edge of the reset tile while the probe is
  // armed, and the tile's view taken 1 ps after it shows the first cycle
  // after reset. The tile's own call sees it only when the release comes
  // first in that picosecond, so we also read the view from the call of any
  // tile whose edge falls within half a cycle after the release edge.
  function bit shows_first_cycle(int tile);
    longint since;
    if (tile == reset_tile) return 1;
    since = (longint'($time) - 1 - longint'(time_model.clock_edge[reset_tile])) % Period;
    if (since < 0) since += Period;
    return since >= 1 && since <= HalfPeriod - 2;
  endfunction

  virtual function void tile_edge(int tile);
    if (probe_armed && probe_tile == reset_tile && !first_cycle_checked &&
        shows_first_cycle(tile)) begin
      first_cycle_checked = 1;
      if (tile_view[reset_tile].sched_tx_ready)
        fail($sformatf("tile %0d: sched_tx_ready high in the first cycle after reset", reset_tile));
      $display("cycle %0d: sched_tx_ready of tile %0d low in the first cycle after reset, seen at tile %0d",
               cycle, reset_tile, tile);
    end
    super.tile_edge(tile);
  endfunction

  // The tile is back once its neighbours' masks are cleared: its slot
  // tables, lengths and reservation
  task restore();
    write_register(reset_tile, RegRouterBase + reg_addr_t'(VcSched), reg_data_t'(reservation));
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

  // A core that is reset loses the flits it had not handed to the NI. The
  // software of every tile that sends through the reset tile stops its
  // scheduled sends until the tile is set up again, because the testbench's
  // core expects the NI to take each flit in time, and those NIs hold
  // flits behind the ones waiting for the tile's links.
  int forgotten;
  bit held_source [int];

  function void forget_queued();
    foreach (held_source[source]) begin
      if (!sched_sends.exists(source)) continue;
      foreach (sched_sends[source][i]) begin
        flits.delete(sched_sends[source][i].serial);
        forgotten++;
      end
      sched_sends[source].delete();
    end
  endfunction

  virtual function bit keep_flit(int bank, sched_flow_t flow, longint unsigned launch);
    return !(reset_now && !restored && held_source.exists(flow.src));
  endfunction

  // The reset starts once half the flits have arrived, and the tile is set
  // up again between two periods once the fence interval has passed. The
  // run lasts until then, and on until a quarter of the target more has
  // been delivered, so that flows through the tile are checked after it is
  // back.
  int target;

  virtual task between_periods();
    if (!reset_now && delivered >= flit_target / 2) begin
      $display("cycle %0d: tile %0d reset in mid-schedule", cycle, reset_tile);
      reset_now = 1;
      target = flit_target;
      flit_target = 1 << 30;
    end
    if (reset_now && !restored) forget_queued();
    if (reset_now && !restored && !tile_in_reset.exists(reset_tile) && first_cycle_checked) begin
      while (!masks_cleared) wait_cycles(1);
      restore();
      flit_target = (target > delivered + target / 4) ? target : delivered + target / 4;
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
    foreach (flits[serial]) if (!may_be_lost(serial)) in_flight++;
    report();
    $display("sched_reset: %0d flits of flows through tile %0d or sharing an input with them excused, %0d withdrawn from held sources",
             excused, reset_tile, forgotten);
    $display("sched_reset: %0d flits through tile %0d delivered after it was set up again",
             after_restore, reset_tile);
    if (!first_cycle_checked) fail("the first cycle after the reset was not checked");
    if (after_restore == 0) fail("no flit crossed the reset tile after it was set up again");
    if (in_flight > 0)
      fail($sformatf("%0d scheduled flits that may not be lost were never delivered", in_flight));
  endfunction
endclass
