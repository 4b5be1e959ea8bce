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
    for (int port = 0; port < MeshPorts; port++) begin
      int next = map.neighbour(reset_tile, port);
      if (next >= 0 && map.tile_alive(next) && map.link_alive(reset_tile, port))
        watched.push_back(next);
    end
  endfunction

  // Scheduled flits dropped by the neighbours' guards
  //
  // A neighbour drops a scheduled flit toward the reset tile once its port
  // there is dead and the flit is at the front of the scheduled VC. The
  // model sees only what software sees, so a flit that never leaves its
  // input is taken as dropped when a later flit of that input leaves, and
  // each such flit must be matched by an EVENT_DEAD_OUTPUT in that tile's
  // error log: on its input and the scheduled VC, from its own source to its
  // own destination, stamped after its arrival and by the later departure.
  // Equal events that follow at once are kept as repeats of one entry with
  // neither head nor stamp, so a repeat matches any such flit between that
  // entry's stamp and the read that saw the next entry.
  //
  // The APB reads cannot keep up with a link's error events while the reset
  // tile trains, so a log can lose entries then. Flits that no entry
  // matches are then held against the tile's DROPS counter instead: they
  // must not outnumber the drops that it counted over the watch and the log
  // did not show. That confirms the number of drops, not which flits.
  localparam int LogSlots = 16;
  localparam int LogWords = 4;
  localparam reg_addr_t RegLogStatus = RegGlobalBase + 14'h008;
  localparam reg_addr_t RegLogSlots = RegGlobalBase + 14'h040;
  localparam reg_addr_t RegDrops = RegCountBase + 14'h02C;

  typedef struct {
    int              number;
    int              reason;
    int              port;
    int              vc;
    int              repeats;
    int              repeats_used;
    bit              first_used;
    bit              has_head;
    longint unsigned stamp;
    longint unsigned settled;
    head_base_t      head;
  } log_entry_t;

  typedef struct {
    int              tile;
    int              input_port;
    int              serial;
    int              src;
    int              dst;
    longint unsigned arrival;
    longint unsigned deadline;
  } presumed_drop_t;

  int              watched        [$];
  presumed_drop_t  presumed       [$];
  log_entry_t      logged         [int][$];
  int              watch_step     [int];
  register_op      status_read    [int];
  register_op      drops_read     [int];
  longint          drops_first    [int];
  longint          drops_last     [int];
  bit              watching;
  register_op      info_reads     [int][$];
  register_op      detail_reads   [int][$];
  int              detail_entries [int][$];
  int              newest_slot    [int];
  int              newest_number  [int];
  longint unsigned gap_start      [int][$];
  longint unsigned gap_end        [int][$];
  longint unsigned read_time      [int];
  bit              watch_started  [int];

  virtual function bit dropped_ahead(int serial, int tile, sched_flit_t flit, int ahead[$]);
    foreach (ahead[i]) begin
      presumed_drop_t drop;
      int             index = tile * PortCount + flit.input_port;
      drop.tile = tile;
      drop.input_port = flit.input_port;
      drop.serial = ahead[i];
      drop.src = flits.exists(ahead[i]) ? flits[ahead[i]].src : -1;
      drop.dst = flits.exists(ahead[i]) ? flits[ahead[i]].dst : -1;
      drop.arrival = 0;
      foreach (input_queue[index][j])
        if (input_queue[index][j].serial == ahead[i]) drop.arrival = input_queue[index][j].arrival;
      drop.deadline = time_of(tile) + 1;
      presumed.push_back(drop);
      take_as_dropped(tile, flit.input_port, ahead[i], time_of(tile));
    end
    return 1;
  endfunction

  function register_op post_read(int tile, reg_addr_t addr);
    register_op operation = new();
    operation.write = 1'b0;
    operation.addr = addr;
    operation.data = '0;
    register_ops[tile].push_back(operation);
    return operation;
  endfunction

  function bit all_done(register_op operations[$]);
    foreach (operations[i]) if (!operations[i].done) return 0;
    return 1;
  endfunction

  // Low 32 bits of a tile's time as logged, placed at or before the time
  // of the read
  function longint unsigned unwrap_stamp(longint unsigned now, reg_data_t stamp);
    return now - longint'(32'(now[31:0] - stamp));
  endfunction

  // One step of the log reader of a watched tile: LOG_STATUS, then the
  // info words from the newest entry seen last time to the newest now, then
  // the stamp and head of new DEAD_OUTPUT and LINK_DOWN entries
  function void watch_log(int tile);
    longint unsigned now = time_of(tile);
    if (!watch_step.exists(tile)) begin
      watch_step[tile] = 0;
      newest_slot[tile] = -1;
      newest_number[tile] = -1;
      read_time[tile] = now;
      logged[tile] = {};
    end
    case (watch_step[tile])
      0: begin
        status_read[tile] = post_read(tile, RegLogStatus);
        drops_read[tile] = post_read(tile, RegDrops);
        watch_step[tile] = 1;
      end
      1: if (status_read[tile].done && drops_read[tile].done) begin
        int next_slot = int'(status_read[tile].data[11:8]);
        int first = (newest_slot[tile] < 0) ? (next_slot + LogSlots - 1) % LogSlots :
            newest_slot[tile];
        int count = (next_slot + LogSlots - 1 - first) % LogSlots + 1;
        if (!drops_first.exists(tile)) drops_first[tile] = longint'(drops_read[tile].data);
        drops_last[tile] = longint'(drops_read[tile].data);
        info_reads[tile].delete();
        for (int i = 0; i < count; i++)
          info_reads[tile].push_back(post_read(tile, RegLogSlots + reg_addr_t'(
              LogWords * ((first + i) % LogSlots) + 1)));
        newest_slot[tile] = first;
        watch_step[tile] = 2;
      end
      2: if (all_done(info_reads[tile])) begin
        detail_reads[tile].delete();
        detail_entries[tile].delete();
        foreach (info_reads[tile][i]) begin
          reg_data_t  info = info_reads[tile][i].data;
          int         slot = (newest_slot[tile] + i) % LogSlots;
          int         number = int'(info[23:16]);
          log_entry_t entry;
          if (!info[31]) continue;

          // The first read takes the newest entry from before the watch as
          // the start, and later reads begin with the newest seen before,
          // whose repeats may have grown
          if (!watch_started.exists(tile)) begin
            newest_number[tile] = number;
            continue;
          end
          if (i == 0 && number == newest_number[tile]) begin
            if (logged[tile].size() > 0 && logged[tile][$].number == number) begin
              logged[tile][$].repeats = int'(info[30:24]);
              logged[tile][$].settled = now;
            end
            continue;
          end

          // Slots read while the ring overtakes the reads can show an entry
          // again, which must not count twice
          if (seen_recently(tile, number)) continue;
          if (newest_number[tile] >= 0 && number != (newest_number[tile] + 1) % 256) begin
            gap_start[tile].push_back(read_time[tile]);
            gap_end[tile].push_back(now);
            $display("cycle %0d: tile %0d error log lost entries between times %0d and %0d", cycle,
                     tile, read_time[tile], now);
          end
          entry.number = number;
          entry.reason = int'(info[3:0]);
          entry.port = int'(info[6:4]);
          entry.vc = int'(info[10:8]);
          entry.repeats = int'(info[30:24]);
          entry.repeats_used = 0;
          entry.first_used = 0;
          entry.has_head = 0;
          entry.stamp = now;
          entry.settled = now;
          entry.head = '0;
          logged[tile].push_back(entry);
          newest_number[tile] = number;
          if (entry.reason == int'(EVENT_DEAD_OUTPUT) || entry.reason == int'(EVENT_LINK_DOWN)) begin
            detail_entries[tile].push_back(logged[tile].size() - 1);
            for (int word = 0; word < LogWords; word++)
              if (word != 1)
                detail_reads[tile].push_back(post_read(tile, RegLogSlots + reg_addr_t'(
                    LogWords * slot + word)));
          end
        end
        newest_slot[tile] = (newest_slot[tile] + info_reads[tile].size() - 1) % LogSlots;
        read_time[tile] = now;
        watch_started[tile] = 1;
        watch_step[tile] = 3;
      end
      3: if (all_done(detail_reads[tile])) begin
        foreach (detail_entries[tile][i]) begin
          int        index = detail_entries[tile][i];
          reg_data_t stamp = detail_reads[tile][3*i].data;
          logic [63:0] head = {detail_reads[tile][3*i+2].data, detail_reads[tile][3*i+1].data};
          logged[tile][index].stamp = unwrap_stamp(now, stamp);
          logged[tile][index].head = head_base_t'(head[HeadBaseBits-1:0]);
          logged[tile][index].has_head = 1;
        end
        watch_step[tile] = 0;
      end
      default: watch_step[tile] = 0;
    endcase
  endfunction

  function bit seen_recently(int tile, int number);
    for (int e = logged[tile].size() - 1; e >= 0 && e >= logged[tile].size() - LogSlots; e--)
      if (logged[tile][e].number == number) return 1;
    return 0;
  endfunction

  function bit is_watched(int tile);
    foreach (watched[i]) if (watched[i] == tile) return 1;
    return 0;
  endfunction

  function int tile_of(tile_xy_t xy);
    return int'(xy.y) * cols + int'(xy.x);
  endfunction

  // Entries lost from a tile's log between a flit's arrival and its deadline
  function bit gap_within(int tile, longint unsigned arrival, longint unsigned deadline);
    if (gap_start.exists(tile))
      foreach (gap_start[tile][i])
        if (gap_start[tile][i] <= deadline && gap_end[tile][i] > arrival) return 1;
    return 0;
  endfunction

  function bit is_guard_drop(int reason);
    return reason inside {int'(EVENT_TURN_DENIED), int'(EVENT_DEAD_OUTPUT), int'(EVENT_EMPTY_SET),
                          int'(EVENT_RELEASED_BANK)};
  endfunction

  // Matches every presumed drop with a logged one, exact entries first, and
  // holds the rest against the DROPS counts
  function void confirm_drops();
    int confirmed = 0;
    int counted = 0;
    int unlogged [int];
    foreach (presumed[i]) begin
      presumed_drop_t drop = presumed[i];
      int             found = -1;
      bit             exact = 0;
      string          text;
      if (logged.exists(drop.tile)) begin
        foreach (logged[drop.tile][e]) begin
          log_entry_t entry = logged[drop.tile][e];
          if (found >= 0 || entry.reason != int'(EVENT_DEAD_OUTPUT) ||
              entry.port != drop.input_port || !entry.has_head || entry.first_used ||
              entry.vc != int'(VcSched) || tile_of(entry.head.src) != drop.src ||
              tile_of(entry.head.dst) != drop.dst || entry.stamp <= drop.arrival ||
              entry.stamp > drop.deadline)
            continue;
          found = e;
          exact = 1;
        end
        if (found < 0)
          foreach (logged[drop.tile][e]) begin
            log_entry_t entry = logged[drop.tile][e];
            if (found >= 0 || entry.reason != int'(EVENT_DEAD_OUTPUT) ||
                entry.port != drop.input_port || !entry.has_head ||
                entry.repeats_used >= entry.repeats || entry.stamp > drop.deadline ||
                entry.settled <= drop.arrival)
              continue;
            found = e;
          end
      end
      if (found < 0) begin
        text = $sformatf("tile %0d input %s: flit %0d (tile %0d to %0d, arrived at %0d) never left, and no EVENT_DEAD_OUTPUT by %0d in the error log accounts for it",
                         drop.tile, port_name(drop.input_port), drop.serial, drop.src, drop.dst,
                         drop.arrival, drop.deadline);
        if (!is_watched(drop.tile)) begin
          fail({text, " (not a neighbour of the reset tile)"});
        end else if (!gap_within(drop.tile, drop.arrival, drop.deadline)) begin
          fail(text);
        end else begin
          $display("sched_reset: %s, while entries were lost from that log", text);
          unlogged[drop.tile] = unlogged.exists(drop.tile) ? unlogged[drop.tile] + 1 : 1;
        end
        continue;
      end
      if (exact) logged[drop.tile][found].first_used = 1;
      else logged[drop.tile][found].repeats_used++;
      confirmed++;
      $display("sched_reset: tile %0d input %s dropped flit %0d (tile %0d to %0d) arrived at %0d, %s at %0d, %0d cycles after arrival",
               drop.tile, port_name(drop.input_port), drop.serial, drop.src, drop.dst, drop.arrival,
               exact ? "logged" : "counted as a repeat of the entry logged",
               logged[drop.tile][found].stamp, logged[drop.tile][found].stamp - drop.arrival);
    end
    foreach (unlogged[tile]) begin
      longint shown = 0;
      longint hidden;
      foreach (logged[tile][e])
        if (is_guard_drop(logged[tile][e].reason)) shown += 1 + logged[tile][e].repeats;
      hidden = drops_last[tile] - drops_first[tile] - shown;
      $display("sched_reset: tile %0d counted %0d drops in the watch, its log showed %0d, %0d flits unmatched",
               tile, drops_last[tile] - drops_first[tile], shown, unlogged[tile]);
      if (hidden < longint'(unlogged[tile]))
        fail($sformatf("tile %0d: %0d flits taken as dropped are neither logged nor counted by DROPS",
                       tile, longint'(unlogged[tile]) - ((hidden > 0) ? hidden : 0)));
      else counted += unlogged[tile];
    end
    foreach (watched[i])
      if (logged.exists(watched[i]))
        foreach (logged[watched[i]][e])
          if (logged[watched[i]][e].reason == int'(EVENT_LINK_DOWN))
            $display("sched_reset: tile %0d logged LINK_DOWN on port %s at %0d", watched[i],
                     port_name(logged[watched[i]][e].port), logged[watched[i]][e].stamp);
    $display("sched_reset: %0d flits taken as dropped, %0d matched in the error logs of tiles%s, %0d more held against DROPS",
             presumed.size(), confirmed, watched_list(), counted);
  endfunction

  function string watched_list();
    string text = "";
    foreach (watched[i]) text = {text, $sformatf(" %0d", watched[i])};
    return text;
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
    if (watching && is_watched(tile)) watch_log(tile);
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

  // Slot tables, lengths and reservation of the reset tile. They are
  // written before its neighbours' masks are cleared, while no traffic
  // crosses the tile, because a reservation may only change with no
  // traffic in flight.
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

  // The reset starts once half the flits have arrived. The tile is set up
  // again once it has been brought up, and flows through it count again
  // between two periods once the fence interval has passed. The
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
      restore();
      while (!masks_cleared) wait_cycles(1);
      flit_target = (target > delivered + target / 4) ? target : delivered + target / 4;
      excuse_until = time_of(root) + 200;
      restored = 1;
      $display("cycle %0d: tile %0d set up again, flows through it exact from time %0d", cycle,
               reset_tile, excuse_until);
    end
  endtask

  virtual task stimulus();
    excuse_until = '1;
    watching = 1;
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
    confirm_drops();
  endfunction
endclass
