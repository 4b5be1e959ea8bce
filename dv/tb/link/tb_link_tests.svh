  // Tests, included in tb_link

  task automatic set_traffic(int rate, int drain);
    for (int s = 0; s < 2; s++) begin
      source[s].rate_percent = rate;
      source[s].running      = 1'b1;
      sink[s].drain_percent  = drain;
    end
  endtask

  // Move a clock to a new phase while both sides are held in reset
  task automatic move_clock(int s, real target);
    real amount;
    amount = target - clock.phase[s];
    amount = amount - Period * $floor(amount / Period + 0.5);
    clock.start_drift(s, int'(amount), 250);
    while (clock.drifting()) @(negedge clk[0]);
  endtask

  // New phases and flights, applied under reset, then a fresh training
  task automatic place_clocks(real offset_cycles, int flight_ab, int flight_ba);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    clock.flight[1] = flight_ab;
    clock.flight[0] = flight_ba;
    move_clock(1, clock.phase[0] + offset_cycles * Period);
  endtask

  task automatic bring_up(string what);
    reset_both(6);
    wait_both_up(8000, what);
    if (latency != LatencyReset) program_latency(0);
    cycles(4);
  endtask

  // LATENCY takes effect at the next training, so software writes it and asks for a retrain
  task automatic program_latency(int requester);
    int retrains_seen[2];
    for (int s = 0; s < 2; s++) begin
      reg_write(s, RegLatency, 32'(latency));
      direction[1-s].next_latency = latency;
      retrains_seen[s] = event_count[s][EVENT_RETRAIN];
    end
    reg_write(requester, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
    for (int i = 0; i < 200 && (event_count[0][EVENT_RETRAIN] == retrains_seen[0] || event_count[1][EVENT_RETRAIN] == retrains_seen[1]); i++) begin
      cycles(1);
    end
    wait_settled(4000, "retrain for the new latency");
    for (int s = 0; s < 2; s++) begin
      if (event_count[s][EVENT_RETRAIN] == retrains_seen[s]) board.fail($sformatf("side %0d: no RETRAIN after CONTROL.retrain", s));
    end
  endtask

  // Both sides up with tx_ready_o high for a while
  task automatic wait_settled(int limit, string what);
    int waited;
    int steady;
    waited = 0;
    steady = 0;
    while (steady < 16 && waited < limit) begin
      cycles(1);
      waited++;
      if (port_a.link_up && port_b.link_up && port_a.tx_ready && port_b.tx_ready) steady++;
      else steady = 0;
    end
    if (steady < 16) board.fail($sformatf("link not settled within %0d cycles (%s)", limit, what));
  endtask

  task automatic random_clocks(real flight_max);
    int flight;
    flight = $urandom_range(int'(flight_max * Period), 20);
    place_clocks($urandom_range(999) / 1000.0, flight, flight + $urandom_range(60) - 30);
    $display("tb_link: %s", clock.describe());
  endtask

  // Mixed traffic with bit errors, syncs, stalls and bursts
  task automatic test_random();
    random_clocks(latency >= 8 ? 1.2 : 0.36);
    bring_up("after reset");
    check_training_results("after reset");
    set_traffic(70, 75);
    for (int round = 0; round < 8; round++) begin
      cycles(300 + $urandom_range(300));
      case ($urandom_range(5))
        0: begin
          wire_into[$urandom_range(1)].flip_per_million = 30000;
          cycles(150);
          wire_into[0].flip_per_million = 0;
          wire_into[1].flip_per_million = 0;
        end
        1: sink[$urandom_range(1)].stall_until = sink[0].cycle + 200;
        2: begin
          sync_request[0] = 1'b1;
          sync_request[1] = 1'b1;
        end
        3: begin
          source[0].rate_percent = 100;
          source[1].rate_percent = 100;
          cycles(300);
          source[0].rate_percent = 70;
          source[1].rate_percent = 70;
        end
        4: begin
          sink[0].drain_percent = 15;
          sink[1].drain_percent = 15;
          cycles(300);
          sink[0].drain_percent = 75;
          sink[1].drain_percent = 75;
        end
        default: begin
          wire_into[1].flip_per_million = 200000;
          wire_into[0].flip_per_million = 200000;
          cycles(60);
          wire_into[0].flip_per_million = 0;
          wire_into[1].flip_per_million = 0;
        end
      endcase
    end
    drain_and_check(20000);
    board.need("credit reload");
    board.need("link up");
  endtask

  // Exact latency at 1/64 phase steps of B against A, a fresh training at each
  task automatic test_sweep();
    int steps;
    int first;
    int flight;
    if (!$value$plusargs("steps=%d", steps)) steps = 64;
    first = $urandom_range(63);
    for (int step = 0; step < steps; step++) begin
      int k;
      k = (first + step * (64 / (steps > 64 ? 64 : steps))) % 64;
      flight = $urandom_range(int'(0.37 * Period), 30);
      place_clocks((k + 0.25 + 0.5 * ($urandom_range(1000) / 1000.0)) / 64.0, flight, flight + $urandom_range(40) - 20);
      bring_up($sformatf("phase step %0d", k));
      check_training_results($sformatf("phase step %0d", k));
      if (verbose) begin
        $display("tb_link: step %0d: %s, offsets A %0d B %0d (model %0.1f %0.1f), round trip %0d %0d (model %0.2f), pads %0d %0d",
                 k, clock.describe(), clock_offset[0], clock_offset[1], 256.0 * clock.offset_cycles(0),
                 256.0 * clock.offset_cycles(1), round_trip[0], round_trip[1], clock.expected_round_trip(),
                 clock.expected_pad(0, latency, 0.0), clock.expected_pad(1, latency, 0.0));
      end
      check_pad_position($sformatf("phase step %0d", k));
      set_traffic(80, 90);
      cycles(150);
      drain_and_check(3000);
    end
    board.need("offset checked");
  endtask

  // Flights above half a cycle and above one cycle, where the codes alone are ambiguous
  task automatic test_offset();
    real offsets[$] = '{0.6, 0.1, -0.3, 0.45, -0.2, 0.25, 0.9, -0.45};
    real flights[$] = '{0.8, 0.3, 0.7, 1.3, 2.2, 0.6, 1.05, 0.55};
    real skews[$]   = '{0.0, 0.0, 0.0, 0.0, 0.0, 0.06, 0.0, 0.03};
    for (int i = 0; i < offsets.size(); i++) begin
      int flight_ab;
      int flight_ba;
      flight_ab = int'(flights[i] * Period);
      flight_ba = int'((flights[i] + skews[i]) * Period);
      place_clocks(offsets[i], flight_ab, flight_ba);
      if (clock.expected_pad(1, latency, 0.05) < 1 || clock.expected_pad(0, latency, 0.05) < 1) begin
        $display("tb_link: offset case %0d skipped, L = %0d leaves no pad (%s)", i, latency, clock.describe());
        continue;
      end
      bring_up($sformatf("offset case %0d", i));
      check_training_results($sformatf("offset case %0d", i));
      check_pad_position($sformatf("offset case %0d", i));
      set_traffic(70, 80);
      cycles(200);
      drain_and_check(3000);
    end
    board.need("offset checked");
  endtask

  // Drift past half a cycle under load: keep retrains, nothing lost, no reload.
  // The edge mode trains each end in turn at the shortest read distance
  // (code 24, D = 72) and drifts the clocks so that this distance shrinks
  // until the retrain.
  task automatic test_drift();
    string mode;
    int    reloads_before;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (mode == "edge") begin
      for (int s = 0; s < 2; s++) begin
        place_at_shortest_read(s);
        bring_up($sformatf("side %0d at the shortest read distance", s));
        set_traffic(75, 60);
        reloads_before = board.seen("credit reload");
        drift_to_retrain(s == 0 ? Period : -Period);
        cycles(600);
        if (up_fell_once[0] || up_fell_once[1]) board.fail("link_up_o fell during a drift retrain");
        if (board.seen("credit reload") != reloads_before) board.fail("credits reloaded after a drift retrain");
        drain_and_check(20000);
      end
    end else begin
      random_clocks(0.3);
      bring_up("after reset");
      set_traffic(75, 60);
      reloads_before = board.seen("credit reload");
      for (int round = 0; round < 4; round++) begin
        drift_to_retrain(round % 2 == 0 ? Period : -Period);
        cycles(600);
      end
      if (up_fell_once[0] || up_fell_once[1]) board.fail("link_up_o fell during a drift retrain");
      if (board.seen("credit reload") != reloads_before) board.fail("credits reloaded after a drift retrain");
      drain_and_check(20000);
    end
    board.need("RETRAIN event");
  endtask

  // Forward delay of 24.5 code steps into side s, with equal flights of 400 ps
  task automatic place_at_shortest_read(int s);
    real offset;
    offset = 24.5 / 64.0 - 400.0 / Period;
    place_clocks(s == 0 ? offset : -offset, 400, 400);
    if (clock.code(s) != 24) board.fail($sformatf("testbench: side %0d code %0d, 24 wanted", s, clock.code(s)));
    $display("tb_link: %s", clock.describe());
  endtask

  // B moves by amount ps until both ends have started a retrain. A later B
  // shortens the read distance at A, an earlier one at B.
  task automatic drift_to_retrain(int amount);
    int retrains_before[2];
    cycles(300);
    retrains_before[0] = event_count[0][EVENT_RETRAIN];
    retrains_before[1] = event_count[1][EVENT_RETRAIN];
    $display("tb_link: B drifts %s at %0t", amount > 0 ? "later" : "earlier", $time);
    clock.start_drift(1, amount, 3);
    while (clock.drifting() && (event_count[0][EVENT_RETRAIN] == retrains_before[0] ||
                                event_count[1][EVENT_RETRAIN] == retrains_before[1])) begin
      cycles(1);
    end
    clock.drift_left[1] = 0;
    $display("tb_link: drift stopped at %0t, B phase %0.1f ps", $time, clock.phase[1]);
    for (int s = 0; s < 2; s++) begin
      if (event_count[s][EVENT_RETRAIN] == retrains_before[s]) begin
        board.fail($sformatf("side %0d: no retrain after B drifted a whole cycle", s));
      end
    end
  endtask

  // A link killed under load with credits in replay comes back through a reload.
  // The retry mode corrupts most B->A words instead, so A's TX runs out of
  // rewinds before its RX sees 64 bad words in a row. The keep mode kills
  // B->A during a keep retrain, which can then never finish, and the step
  // time-out must take both sides down.
  task automatic test_link_down();
    logic [31:0] status;
    int          waited;
    string       mode;
    int          rewinds_at_start;
    if (!$value$plusargs("mode=%s", mode)) mode = "kill";
    random_clocks(0.3);
    bring_up("after reset");
    set_traffic(90, 35);
    cycles(600 + $urandom_range(200));

    rewinds_at_start = event_count[0][EVENT_REWIND];
    if (mode == "retry") begin
      reg_write(0, RegRetryLimit, 32'd2);
      $display("tb_link: RETRY_LIMIT 2, B->A words corrupted at %0t", $time);
      wire_into[0].flip_per_million = 900_000;
    end else if (mode == "keep") begin
      reg_write(0, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
      cycles(10);
      $display("tb_link: B->A wires killed during a keep retrain at %0t", $time);
      wire_into[0].kill();
    end else if (mode == "limit") begin
      // The dead direction reaches the CRC limit at once, and the keep
      // retrain it starts must give up like any stalled one
      reg_write(0, RegCrcLimit, 32'd4);
      reg_write(1, RegCrcLimit, 32'd4);
      $display("tb_link: CRC_LIMIT 4, B->A wires killed at %0t", $time);
      wire_into[0].kill();
    end else begin
      $display("tb_link: B->A wires killed at %0t", $time);
      wire_into[0].kill();
    end
    waited = 0;
    while ((port_a.link_up || port_b.link_up) && waited < 3000) begin
      cycles(1);
      waited++;
    end
    if (port_a.link_up || port_b.link_up) board.fail("link still up 3000 cycles after its wires failed");
    if (mode == "keep" || mode == "limit") begin
      $display("tb_link: down %0d cycles after the kill", waited);
      if (waited < StepTimeout - 64 || waited > StepTimeout + 64) begin
        board.fail($sformatf("keep retrain gave up %0d cycles after the kill, the step time-out is %0d", waited, StepTimeout));
      end
      board.saw("keep retrain timed out");
    end
    if (mode == "retry" && event_count[0][EVENT_REWIND] - rewinds_at_start < 3) begin
      board.fail($sformatf("side 0 went down after %0d rewinds with RETRY_LIMIT 2",
                           event_count[0][EVENT_REWIND] - rewinds_at_start));
    end
    if (mode == "retry") wire_into[0].kill();
    cycles(20);
    for (int s = 0; s < 2; s++) begin
      if (event_count[s][EVENT_LINK_DOWN] == 0) board.fail($sformatf("side %0d: no LINK_DOWN event", s));
      reg_read(s, RegStatus, status);
      if (!status[StatusMask]) board.fail($sformatf("side %0d: STATUS mask bit clear after a link-down", s));
      if (!port_of(s).masked) board.fail($sformatf("side %0d: masked_o low after a link-down", s));
    end

    // Dead wires keep the link down while the router drains into it, and
    // packets started now are discarded to their tails even after it returns
    source[0].start_while_down = 1'b1;
    source[1].start_while_down = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      cycles(1);
      if (port_a.link_up || port_b.link_up) begin
        board.fail("link came up over dead wires");
        break;
      end
    end

    wire_into[0].clear();
    wait_both_up(6000, "after the wires came back");
    source[0].start_while_down = 1'b0;
    source[1].start_while_down = 1'b0;
    for (int s = 0; s < 2; s++) begin
      reg_read(s, RegStatus, status);
      if (!status[StatusMask]) board.fail($sformatf("side %0d: mask bit cleared without software", s));
      if (!port_of(s).masked) board.fail($sformatf("side %0d: masked_o low after the retrain", s));
      reg_write(s, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlClearMask));
      reg_read(s, RegStatus, status);
      if (status[StatusMask]) board.fail($sformatf("side %0d: mask bit not cleared by software", s));
      if (port_of(s).masked) board.fail($sformatf("side %0d: masked_o high after the clearing write", s));
    end
    cycles(1500);
    drain_and_check(20000);
    board.need("LINK_DOWN event");
    board.need("credit reload");
  endtask

  // STATUS.mask and masked_o agree and hold what software expects
  task automatic expect_mask(int s, bit expected, string what);
    logic [31:0] status;
    reg_read(s, RegStatus, status);
    if (status[StatusMask] != expected || port_of(s).masked !== expected) begin
      board.fail($sformatf("side %0d %s: STATUS.mask %b and masked_o %b, expected %b", s, what,
                           status[StatusMask], port_of(s).masked, expected));
    end
  endtask

  // Side A is disabled under traffic and both sides go down. A clears its
  // mask while still down, B keeps its own through the retrain until
  // software clears it.
  task automatic test_mask();
    random_clocks(0.3);
    bring_up("after reset");
    expect_mask(0, 1'b0, "after training");
    expect_mask(1, 1'b0, "after training");
    set_traffic(80, 50);
    cycles(400 + $urandom_range(200));

    $display("tb_link: side 0 disabled at %0t", $time);
    reg_write(0, RegControl, 32'd0);
    wait_down(3000);
    cycles(20);
    expect_mask(0, 1'b1, "disabled");
    expect_mask(1, 1'b1, "neighbour disabled");
    reg_write(0, RegControl, 32'(1) << ControlClearMask);
    expect_mask(0, 1'b0, "cleared while disabled");
    cycles(300);
    expect_mask(0, 1'b0, "cleared while disabled, later");
    expect_mask(1, 1'b1, "still down");

    reg_write(0, RegControl, 32'(1) << ControlEnable);
    wait_both_up(8000, "after CONTROL.enable was set again");
    if (latency != LatencyReset) program_latency(0);
    cycles(300);
    expect_mask(0, 1'b0, "retrained after the clear");
    expect_mask(1, 1'b1, "retrained without a clear");
    reg_write(1, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlClearMask));
    expect_mask(1, 1'b0, "cleared after the retrain");

    // A second link-down sets both bits again, and a clear of an already
    // clear bit changes nothing
    reg_write(1, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlClearMask));
    expect_mask(1, 1'b0, "cleared twice");
    cycles(200);
    reg_write(1, RegControl, 32'd0);
    wait_down(3000);
    expect_mask(0, 1'b1, "neighbour disabled");
    expect_mask(1, 1'b1, "disabled");
    reg_write(1, RegControl, 32'(1) << ControlEnable);
    wait_both_up(8000, "after CONTROL.enable was set again");
    if (latency != LatencyReset) program_latency(1);
    cycles(200);
    expect_mask(0, 1'b1, "retrained");
    expect_mask(1, 1'b1, "retrained");
    for (int s = 0; s < 2; s++) begin
      reg_write(s, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlClearMask));
      expect_mask(s, 1'b0, "cleared");
    end
    cycles(500);
    drain_and_check(20000);
    board.need("mask set by a link-down");
    board.need("mask cleared by software");
    board.need("LINK_DOWN event");
    board.need("credit reload");
  endtask

  // The link dies with a tail in replay: the open packet ends with a poisoned tail
  task automatic test_tail();
    random_clocks(0.3);
    bring_up("after reset");
    foreach (source[0].vc_weight[v]) source[0].vc_weight[v] = v == 0 ? 1 : 0;
    foreach (source[1].vc_weight[v]) source[1].vc_weight[v] = 0;
    source[0].max_packet = 8;
    set_traffic(100, 90);
    kill_vc      = 0;
    kill_count   = 4;
    kill_on_tail = 1'b1;
    wait_down(1500);
    cycles(300);
    wire_into[1].clear();
    wait_both_up(6000, "after the wires came back");
    foreach (source[0].vc_weight[v]) source[0].vc_weight[v] = 1;
    foreach (source[1].vc_weight[v]) source[1].vc_weight[v] = 1;
    cycles(800);
    drain_and_check(20000);
    board.need("kill with a tail in replay");
    board.need("poisoned tail");
  endtask

  task automatic wait_down(int limit);
    int waited;
    waited = 0;
    while ((port_a.link_up || port_b.link_up) && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (port_a.link_up || port_b.link_up) board.fail($sformatf("link still up after %0d cycles", limit));
  endtask

  // Dead wires per group mapped onto the spares, or training failure with three
  task automatic test_spares();
    int dead;
    int group;
    int position;
    int value;
    if (!$value$plusargs("dead=%d", dead)) dead = 1;
    random_clocks(0.3);

    // One chosen wire into B, or random wires in every group of both directions
    if ($value$plusargs("position=%d", position)) begin
      if (!$value$plusargs("group=%d", group)) group = 0;
      if (!$value$plusargs("value=%d", value)) value = 0;
      wire_into[1].stick(tb_link_wire::group_base(group) + position, 1'(value));
      dead = 0;
      $display("tb_link: wire %0d of group %0d into B stuck at %0d", position, group, value);
    end else begin
      for (int s = 0; s < 2; s++) begin
        for (int g = 0; g < WireGroups; g++) begin
          wire_into[s].stick_in_group(g, dead > 2 ? (s == 1 && g == 1 ? 3 : 2) : dead);
        end
      end
    end
    if (dead > 2) begin
      int waited;
      reset_both(6);
      waited = 0;
      while (event_count[1][EVENT_TRAIN_FAIL] == 0 && waited < 6000) begin
        cycles(1);
        waited++;
      end
      if (event_count[1][EVENT_TRAIN_FAIL] == 0) board.fail("no TRAIN_FAIL with three dead wires in a group");
      begin
        logic [31:0] status;
        reg_read(1, RegStatus, status);
        if (status[5:4] != 2'd1) board.fail($sformatf("side 1: STATUS reason %0d after three dead wires, 1 expected", status[5:4]));
      end
      for (int i = 0; i < 3000; i++) begin
        cycles(1);
        if (port_a.link_up || port_b.link_up) begin
          board.fail("link came up with three dead wires in a group");
          break;
        end
      end
      board.need("TRAIN_FAIL event");
      return;
    end

    bring_up($sformatf("%0d dead wires per group", dead));
    check_training_results("with dead wires");
    check_remap("after training");
    set_traffic(70, 75);
    cycles(1000);

    // One more wire dies on the running link. The map changes only at a
    // training, so software watches CRC_ERRORS and asks for a keep retrain.
    if (dead == 1) begin
      logic [31:0] errors_before;
      logic [31:0] errors_now;
      int          downs_before[2];
      bit          went_down;
      group = $urandom_range(WireGroups - 1);
      for (int s = 0; s < 2; s++) begin
        downs_before[s] = event_count[s][EVENT_LINK_DOWN];
        up_fell_once[s] = 1'b0;
      end
      reg_read(1, RegCrcErrors, errors_before);
      wire_into[1].stick_in_group(group, 1);
      $display("tb_link: a second wire of group %0d into B died on the running link at %0t", group, $time);
      errors_now = errors_before;
      for (int poll = 0; poll < 20 && errors_now == errors_before; poll++) begin
        cycles(50);
        reg_read(1, RegCrcErrors, errors_now);
      end
      $display("tb_link: B's CRC_ERRORS went from %0d to %0d, link %0s", errors_before, errors_now,
               port_a.link_up && port_b.link_up ? "up" : "down");

      // A link-down is allowed only through its own rules, and then the full retrain remaps
      went_down = up_fell_once[0] || up_fell_once[1];
      for (int s = 0; s < 2; s++) begin
        if (up_fell_once[s] && event_count[s][EVENT_LINK_DOWN] == downs_before[s]) begin
          board.fail($sformatf("side %0d: link_up_o fell without a LINK_DOWN event after a wire died", s));
        end
      end
      if (went_down) begin
        $display("tb_link: the link went down on the dead wire before software asked for a retrain");
        wait_both_up(8000, "after a wire died");
        wait_settled(4000, "after a wire died");
      end else begin
        int reloads_before;
        reloads_before = board.seen("credit reload");
        reg_write(1, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
        wait_settled(8000, "keep retrain onto the spare");
        if (up_fell_once[0] || up_fell_once[1]) board.fail("link_up_o fell during the keep retrain onto the spare");
        if (board.seen("credit reload") != reloads_before) board.fail("credits reloaded after a keep retrain");
        board.saw("keep retrain onto a spare");
      end
      check_remap("after a wire died");
      cycles(1000);
    end
    drain_and_check(20000);
  endtask

  // A wire dies on a running link and nobody asks for a retrain. The CRC
  // error limit must start a keep retrain that moves the wire to a spare,
  // and the link must then run without errors.
  task automatic test_crc_limit();
    int          group;
    int          position;
    int          value;
    int          retrains_before;
    int          reloads_before;
    int          waited;
    logic [31:0] errors_before;
    logic [31:0] errors_after;
    logic [31:0] rewinds_before;
    logic [31:0] rewinds_after;
    string       mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "crc";

    random_clocks(0.3);
    bring_up("after reset");
    check_training_results("after reset");

    // Below RETRY_LIMIT (8), so that a wire stuck under a word that every
    // replay repeats is caught before the retry count takes the link down
    reg_write(0, RegCrcLimit, 32'd4);
    reg_write(1, RegCrcLimit, 32'd4);
    set_traffic(70, 75);
    cycles(1000);

    for (int s = 0; s < 2; s++) up_fell_once[s] = 1'b0;
    retrains_before = event_count[1][EVENT_RETRAIN];
    reloads_before = board.seen("credit reload");
    // By default the wire is one of the CRC wires of the sideband group,
    // which change in every word whatever the payload, so about half the
    // words fail and the rest pass. In idle mode a data wire sticks at 1
    // under light traffic. Idle words carry zero data, so nearly every word
    // fails, as on a dead direction, and the limit must still retrain.
    if (mode == "idle") begin
      set_traffic(3, 75);
      cycles(200);
      group = 0;
      position = $urandom_range(SpareGroup - 1);
      value = 1;
    end else begin
      group = WireGroups - 1;
      position = 16 + $urandom_range(15);
      value = $urandom_range(1);
    end
    wire_into[1].stick(tb_link_wire::group_base(group) + position, 1'(value));
    $display("tb_link: wire %0d of group %0d into B stuck at %0d on the running link at %0t",
             position, group, value, $time);

    waited = 0;
    while (event_count[1][EVENT_RETRAIN] == retrains_before && waited < 4000) begin
      cycles(1);
      waited++;
    end
    if (event_count[1][EVENT_RETRAIN] == retrains_before) begin
      board.fail("no retrain from the CRC error limit within 4000 cycles");
    end else begin
      $display("tb_link: B retrained %0d cycles after the wire died", waited);
    end
    wait_settled(8000, "CRC limit retrain");
    if (up_fell_once[0] || up_fell_once[1]) board.fail("link_up_o fell during the CRC limit retrain");
    if (board.seen("credit reload") != reloads_before) board.fail("credits reloaded after a keep retrain");
    check_remap("after the CRC limit retrain");

    // Back at full rate, with no CRC errors and no rewinds from here on
    set_traffic(70, 75);
    reg_read(1, RegCrcErrors, errors_before);
    reg_read(0, RegRewinds, rewinds_before);
    cycles(2000);
    reg_read(1, RegCrcErrors, errors_after);
    reg_read(0, RegRewinds, rewinds_after);
    if (errors_after != errors_before || rewinds_after != rewinds_before) begin
      board.fail($sformatf("after the retrain B saw %0d more CRC errors and A %0d more rewinds",
                           errors_after - errors_before, rewinds_after - rewinds_before));
    end
    board.saw("CRC limit retrain onto a spare");
    drain_and_check(20000);
  endtask

  // REMAP registers against the wires the testbench stuck
  task automatic check_remap(string what);
    for (int s = 0; s < 2; s++) begin
      for (int group = 0; group < WireGroups; group++) begin
        int          inbound[$];
        int          outbound[$];
        logic [31:0] value;
        logic [31:0] expected;
        wire_into[s].dead_in_group(group, inbound);
        wire_into[1-s].dead_in_group(group, outbound);
        expected = {1'b0, 7'(outbound.size() > 1 ? outbound[1] : 127), 1'b0, 7'(outbound.size() > 0 ? outbound[0] : 127),
                    1'b0, 7'(inbound.size() > 1 ? inbound[1] : 127), 1'b0, 7'(inbound.size() > 0 ? inbound[0] : 127)};
        reg_read(s, RegRemap + group, value);
        if (value != expected) begin
          board.fail($sformatf("side %0d %s: REMAP group %0d reads %08h, the stuck wires give %08h", s, what, group,
                               value, expected));
        end
      end
    end
    board.saw("remap checked");
  endtask

  // Training that must fail, then a retrain by software once the cause is gone.
  // The room mode trains at the reset L of 8 over a flight of six cycles, which
  // leaves no pad, and then retrains at the run's L. The flight mode makes B's
  // PHY report its code 20/64 low, so that both sides measure a negative flight.
  // The round-trip mode uses flights of 12.5 cycles, a round trip of 30 or 31,
  // and comes back through a reset with short flights.
  task automatic test_train_fail();
    string       mode;
    int          reason;
    int          fails_before[2];
    int          waited;
    logic [31:0] status;
    if (!$value$plusargs("mode=%s", mode)) mode = "room";
    if (mode == "room") begin
      reason = 2;
      place_clocks($urandom_range(999) / 1000.0, 6 * Period + $urandom_range(Period / 4),
                   6 * Period + $urandom_range(Period / 4));
    end else if (mode == "round_trip") begin
      reason = 3;
      place_clocks($urandom_range(999) / 1000.0, 12 * Period + Period / 2, 12 * Period + Period / 2);
    end else begin
      reason = 3;
      place_clocks(-0.1, Period / 20, Period / 20);
      code_error[1] = -20;
    end
    $display("tb_link: training expected to fail with reason %0d (%s)", reason, clock.describe());
    for (int s = 0; s < 2; s++) fails_before[s] = event_count[s][EVENT_TRAIN_FAIL];
    reset_both(6);

    waited = 0;
    while ((event_count[0][EVENT_TRAIN_FAIL] == fails_before[0] ||
            event_count[1][EVENT_TRAIN_FAIL] == fails_before[1]) && waited < 6000) begin
      cycles(1);
      waited++;
      if (port_a.link_up || port_b.link_up) begin
        board.fail("link came up although training cannot succeed");
        break;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (event_count[s][EVENT_TRAIN_FAIL] == fails_before[s]) board.fail($sformatf("side %0d: no TRAIN_FAIL", s));
      reg_read(s, RegStatus, status);
      if (int'(status[5:4]) != reason || status[StatusUp]) begin
        board.fail($sformatf("side %0d: STATUS %08h after the failed training, reason %0d expected", s, status, reason));
      end
    end
    for (int i = 0; i < 3000; i++) begin
      cycles(1);
      if (port_a.link_up || port_b.link_up) begin
        board.fail("a failed link came up without software");
        break;
      end
    end
    if (tx_wires[0] != '0 || tx_wires[1] != '0) board.fail("a failed side drives its wires");

    // Software removes the cause and asks for a full training
    if (mode == "round_trip") begin
      place_clocks($urandom_range(999) / 1000.0, Period / 4, Period / 4);
      bring_up("short flights after the failure");
    end else begin
      code_error[1] = 0;
      for (int s = 0; s < 2; s++) begin
        reg_write(s, RegLatency, 32'(latency));
        direction[1-s].next_latency = latency;
        direction[1-s].retrained(next_rise[s]);
        clock.mark_training(s);
      end
      open_training(next_rise[0]);
      reg_write(0, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
      reg_write(1, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
      wait_both_up(8000, "retrain after the failure");
    end
    set_traffic(70, 75);
    cycles(1500);
    drain_and_check(20000);
    board.need("credit reload");
  endtask

  // Healthy wires bring the link up without software, whatever the moment
  // of the repair. The down mode kills the wires into one side, which takes
  // the link down, and repairs them a swept number of cycles after that
  // side's LINK_DOWN event. The limit mode sets CRC_LIMIT to 4, so the dead
  // direction starts a keep retrain instead, and the repair counts from its
  // RETRAIN event. The failed mode sticks three wires of one group into a
  // side and asks the other side for a keep retrain, which fails on the
  // first side and takes it down (LINK_DOWN hides its TRAIN_FAIL). The
  // wires are then repaired a swept number of cycles after its LINK_DOWN,
  // while the other side still sits in its keep retrain, and CONTROL.retrain
  // is written on the failed side 16 cycles later. The side whose wires fail alternates
  // from one repair to the next, and +flight= sets the longest wire flight
  // in cycles (0.3 by default).
  task automatic test_repair();
    string mode;
    int    first;
    int    last;
    int    stride;
    int    stuck;
    int    repairs;
    bit    came_up;
    real   flight;
    if (!$value$plusargs("mode=%s", mode)) mode = "down";
    if (!$value$plusargs("flight=%f", flight)) flight = 0.3;
    if (!$value$plusargs("first=%d", first)) first = 940;
    if (!$value$plusargs("last=%d", last)) last = 1020;
    if (!$value$plusargs("stride=%d", stride)) stride = 1;
    random_clocks(flight);
    bring_up("after reset");
    if (mode == "limit") begin
      reg_write(0, RegCrcLimit, 32'd4);
      reg_write(1, RegCrcLimit, 32'd4);
    end
    stuck   = 0;
    repairs = 0;
    for (int delay = first; delay <= last; delay += stride) begin
      repair_once(mode, repairs % 2, delay, came_up);
      repairs++;
      if (!came_up) stuck++;
    end
    $display("tb_link: %s mode, %0d of %0d repairs left the link down", mode, stuck, repairs);
    drain_and_check(20000);
    board.need("link up after a repair");
  endtask

  // One fault on the wires into side r and its repair. A link that stays
  // down is reported and then brought back by clearing and setting
  // CONTROL.enable, so that the sweep goes on.
  task automatic repair_once(string mode, int r, int delay, output bit came_up);
    event_reason_e reason;
    int            marks_before;
    longint        marked;
    int            waited;
    logic [31:0]   status[2];
    reason = mode == "limit" ? EVENT_RETRAIN : EVENT_LINK_DOWN;
    marks_before = event_count[r][reason];
    if (mode == "failed") begin
      int group;
      int chosen[$];
      group = $urandom_range(WireGroups - 2);
      while (chosen.size() < 3) begin
        int position;
        position = $urandom_range(SpareGroup - 1);
        if (!(position inside {chosen})) chosen.push_back(position);
      end
      foreach (chosen[i]) wire_into[r].stick(tb_link_wire::group_base(group) + chosen[i], 1'b0);
      reg_write(1 - r, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
    end else begin
      wire_into[r].kill();
    end
    waited = 0;
    while (event_count[r][reason] == marks_before && waited < 3000) begin
      @(negedge clk[r]);
      waited++;
    end
    marked = rises[r];
    if (event_count[r][reason] == marks_before) begin
      board.fail($sformatf("side %0d: no %s event within 3000 cycles of the wire fault", r, reason.name()));
    end
    if (mode == "failed") begin
      reg_read(r, RegStatus, status[r]);
      reg_read(1 - r, RegStatus, status[1-r]);
      if (status[r][5:4] != 2'd1 || status[r][StatusUp] || !status[1-r][StatusUp] || !status[1-r][StatusKeep]) begin
        board.fail($sformatf("side %0d: STATUS %08h after its keep retrain met three bad wires, side %0d STATUS %08h",
                             r, status[r], 1 - r, status[1-r]));
      end
    end
    while (rises[r] < marked + delay) @(negedge clk[r]);
    wire_into[r].clear();

    // Words that crossed the stuck wires before the repair stay in the
    // crossing and the receive pipeline for a few cycles, and a training that
    // saw them would rightly find the wires bad. The write waits them out.
    if (mode == "failed") begin
      cycles(16);
      reg_write(r, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
    end

    waited  = 0;
    came_up = 1'b0;
    while (waited < RepairBound && !came_up) begin
      cycles(1);
      waited++;
      came_up = port_a.link_up && port_b.link_up && port_a.tx_ready && port_b.tx_ready;
    end
    if (came_up) begin
      $display("tb_link: wires into side %0d repaired %0d cycles after its %s, link up %0d cycles later", r, delay,
               reason.name(), waited);
      board.saw("link up after a repair");
      wait_settled(400, "after the repair");
      return;
    end
    reg_read(0, RegStatus, status[0]);
    reg_read(1, RegStatus, status[1]);
    board.fail($sformatf("wires into side %0d repaired %0d cycles after its %s: link not up %0d cycles later, STATUS A %08h B %08h",
                         r, delay, reason.name(), RepairBound, status[0], status[1]));
    for (int s = 0; s < 2; s++) reg_write(s, RegControl, 32'd0);
    cycles(20);
    for (int s = 0; s < 2; s++) reg_write(s, RegControl, 32'(1) << ControlEnable);
    wait_both_up(8000, "after CONTROL.enable was cleared and set");
    wait_settled(4000, "after CONTROL.enable was cleared and set");
  endtask

  // Pad changes under traffic, in the idle gap after a sync and at other
  // times. The pad is read from ROUND_TRIP, so a link trained at P = 1 also
  // runs at P = 0.
  task automatic test_pad();
    int shift[2];
    random_clocks(0.3);
    bring_up("after reset");
    set_traffic(60, 80);
    shift[0] = 0;
    shift[1] = 0;
    for (int round = 0; round < 16; round++) begin
      int  sender;
      int  receiver;
      int  step;
      int  pad_now;
      bit  in_gap;
      logic [31:0] value;
      sender   = $urandom_range(1);
      receiver = 1 - sender;
      in_gap   = round % 4 != 3;
      reg_read(receiver, RegRoundTrip, value);
      pad_now  = int'(value[11:8]);
      step     = $urandom_range(1) ? 1 : -1;
      if (pad_now + step < 0 || pad_now + step > 13 || shift[receiver] + step > 2 || shift[receiver] + step < -1) step = -step;
      if (pad_now + step == 0) board.saw("pad at 0");
      if (in_gap) begin
        int waited;
        last_sync_rx[receiver] = 0;
        sync_request[sender]   = 1'b1;
        waited = 0;
        while (last_sync_rx[receiver] == 0 && waited < 200) begin
          @(negedge clk[receiver]);
          waited++;
        end
        if (last_sync_rx[receiver] == 0) begin
          board.fail($sformatf("%s: sync not received within 200 cycles", direction[sender].name));
          in_gap = 1'b0;
        end
        repeat ($urandom_range(5)) @(negedge clk[receiver]);
      end
      pad_in_gap[receiver]  = in_gap;
      pad_request[receiver] = step;
      shift[receiver] += step;
      cycles(120);
    end
    drain_and_check(20000);
    check_counter_step();
    $display("tb_link: %0d pad requests to P = 0", board.seen("pad at 0"));
    board.need("pad change");
    board.need("sync sent");
    board.need("counter step checked");
  endtask

  // Reset of one side in mid-traffic, with transfers in the first cycle after it
  task automatic test_reset();
    random_clocks(0.3);
    bring_up("after reset");
    set_traffic(75, 70);
    for (int round = 0; round < 4; round++) begin
      int s;
      int downs;
      s = round % 2;
      downs = event_count[1-s][EVENT_LINK_DOWN];
      cycles(500 + $urandom_range(300));
      reset_one(s, 2 + $urandom_range(20));
      wait_both_up(8000, $sformatf("after a reset of side %0d", s));
      if (latency != LatencyReset) program_latency(s);
      if (event_count[1-s][EVENT_LINK_DOWN] == downs) begin
        board.fail($sformatf("side %0d: no LINK_DOWN event when side %0d was reset", 1 - s, s));
      end
    end
    cycles(500);
    drain_and_check(20000);
    board.need("credit reload");
  endtask

  task automatic reset_one(int s, int length);
    logic [31:0] status;
    @(negedge clk[s]);
    #($urandom_range(Period / 2 - 2, 1));
    rst_n[s] = 1'b0;
    source[s].reset();
    sink[s].reset();
    direction[s].sender_reset();
    direction[1-s].receiver_reset();
    sync_request[s] = 1'b0;
    pad_request[s]  = 0;
    was_up[s]       = 1'b0;
    $display("tb_link: side %0d reset at %0t for %0d cycles", s, $time, length);
    repeat (length) @(posedge clk[s]);
    release_side(s, 1'b1);
  endtask

  // Single-VC streaming rate against the specification's table
  task automatic test_throughput();
    string mode;
    int    stream_vc;
    int    filler_vc;
    int    window;
    int    start_count;
    longint start_cycle;
    real   measured;
    real   expected;
    int    credits;
    if (!$value$plusargs("mode=%s", mode)) mode = "shared";
    stream_vc = 0;
    filler_vc = int'(VcRspBase);
    window    = 3000;
    place_clocks($urandom_range(999) / 1000.0, $urandom_range(int'(0.3 * Period), 30),
                 $urandom_range(int'(0.3 * Period), 30));
    bring_up("after reset");
    foreach (source[1].vc_weight[v]) source[1].vc_weight[v] = 0;
    source[0].credit_lag = 2;
    sink[1].residence    = 2;
    sink[1].drain_percent = 100;

    // Other VCs hold the shared pool: fill it on one VC that the sink never drains
    if (mode == "reserved") begin
      int fill;
      fill = ReservedDefault + source[0].shared_capacity;
      foreach (source[0].vc_weight[v]) source[0].vc_weight[v] = v == filler_vc ? 1 : 0;
      sink[1].hold_vc[filler_vc] = 1'b1;
      source[0].max_packet   = 2;
      source[0].rate_percent = 100;
      source[0].running      = 1'b1;
      cycles(400);
      source[0].running = 1'b0;
      cycles(100);
      if (sink[1].occupancy[filler_vc] != fill) begin
        board.fail($sformatf("VC %0d filled %0d places of the receiver buffer, %0d expected",
                             filler_vc, sink[1].occupancy[filler_vc], fill));
      end
      $display("tb_link: VC %0d holds %0d flits of the receiver buffer", filler_vc, sink[1].occupancy[filler_vc]);
    end

    foreach (source[0].vc_weight[v]) source[0].vc_weight[v] = v == stream_vc ? 1 : 0;
    source[0].max_packet   = 16;
    source[0].rate_percent = 100;
    source[0].running      = 1'b1;
    cycles(300);
    start_count = sink[1].received_vc[stream_vc];
    start_cycle = sink[1].cycle;
    repeat (window) @(negedge clk[1]);
    measured = real'(sink[1].received_vc[stream_vc] - start_count) / real'(sink[1].cycle - start_cycle);

    credits  = mode == "reserved" ? ReservedDefault : ReservedDefault + source[0].shared_capacity;
    expected = real'(credits) / real'(latency + 7);
    if (expected > 1.0) expected = 1.0;
    $display("tb_link: throughput %s build, L = %0d, VC %0d, %s pool: %0.1f %% of line rate, the specification's rate min(1, %0d / (L + 7)) is %0.1f %%",
             DataBits == 256 ? "large" : "small", latency, stream_vc, mode, 100.0 * measured, credits,
             100.0 * expected);
    if (measured < expected - 0.01) begin
      board.fail($sformatf("throughput %0.1f %% below the specification's %0.1f %%", 100.0 * measured, 100.0 * expected));
    end
    sink[1].hold_vc[filler_vc] = 1'b0;
    drain_and_check(20000);
  endtask

  // Long receiver stalls with full-rate sources and frequent syncs
  task automatic test_backpressure();
    random_clocks(0.3);
    bring_up("after reset");
    set_traffic(100, 40);
    for (int round = 0; round < 6; round++) begin
      sink[round % 2].stall_until = sink[round % 2].cycle + 250 + $urandom_range(200);
      for (int i = 0; i < 6; i++) begin
        sync_request[$urandom_range(1)] = 1'b1;
        cycles(40 + $urandom_range(40));
      end
      sink[0].drain_percent = 5 + $urandom_range(60);
      sink[1].drain_percent = 5 + $urandom_range(60);
    end
    drain_and_check(20000);
    board.need("sync sent");
  endtask

  // The pad that training chose shows in the latency of the first flits, so
  // here we only check that the rule can be met: P between 1 and 14
  task automatic check_pad_position(string what);
    for (int s = 0; s < 2; s++) begin
      int pad;
      pad = clock.expected_pad(s, latency, 0.0);
      if (pad < 1 || pad > PadMax) begin
        board.fail($sformatf("side %0d %s: the clocks leave pad %0d for L = %0d, yet training succeeded",
                             s, what, pad, latency));
      end
    end
  endtask

  // The link's counters count every event since its own reset, including those another event hid
  task automatic check_counters();
    int offsets[3] = '{RegCrcErrors, RegRewinds, RegRetrains};
    int reasons[3] = '{EVENT_CRC_ERROR, EVENT_REWIND, EVENT_RETRAIN};
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 3; i++) begin
        logic [31:0] value;
        reg_read(s, offsets[i], value);
        if (value < 32'(event_since_reset[s][reasons[i]])) begin
          board.fail($sformatf("side %0d: counter word %0h reads %0d, below the %0d events seen since reset", s,
                               offsets[i], value, event_since_reset[s][reasons[i]]));
        end
        if (expect_clean && i < 2 && value != 0) begin
          board.fail($sformatf("side %0d: %s %0d on clean wires", s, i == 0 ? "CRC_ERRORS" : "REWINDS", value));
        end
      end
    end
    board.saw("counters checked");
  endtask

  // Each counter reads 0 after a write, and RETRAINS reads exactly 1 on both
  // sides after one requested retrain on clean wires
  task automatic check_counter_step();
    int          offsets[3] = '{RegCrcErrors, RegRewinds, RegRetrains};
    int          retrains_seen[2];
    logic [31:0] value;
    for (int s = 0; s < 2; s++) begin
      foreach (offsets[i]) begin
        reg_write(s, offsets[i], 32'd0);
        reg_read(s, offsets[i], value);
        if (value != 0) board.fail($sformatf("side %0d: counter word %0h reads %0d after a write", s, offsets[i], value));
      end
      retrains_seen[s] = event_count[s][EVENT_RETRAIN];
      event_since_reset[s][EVENT_CRC_ERROR] = 0;
      event_since_reset[s][EVENT_REWIND]    = 0;
      event_since_reset[s][EVENT_RETRAIN]   = 0;
    end
    reg_write(0, RegControl, (32'(1) << ControlEnable) | (32'(1) << ControlRetrain));
    for (int i = 0; i < 200 && (event_count[0][EVENT_RETRAIN] == retrains_seen[0] ||
                                event_count[1][EVENT_RETRAIN] == retrains_seen[1]); i++) begin
      cycles(1);
    end
    wait_settled(4000, "retrain for the counter check");
    for (int s = 0; s < 2; s++) begin
      reg_read(s, RegRetrains, value);
      if (value != 1) board.fail($sformatf("side %0d: RETRAINS reads %0d after one retrain", s, value));
    end
    board.saw("counter step checked");
  endtask

  task automatic run_test();
    expect_clean = test_name inside {"sweep", "offset", "drift", "pad", "throughput", "backpressure"};
    case (test_name)
      "random":       test_random();
      "sweep":        test_sweep();
      "offset":       test_offset();
      "drift":        test_drift();
      "link_down":    test_link_down();
      "mask":         test_mask();
      "tail":         test_tail();
      "spares":       test_spares();
      "crc_limit":    test_crc_limit();
      "train_fail":   test_train_fail();
      "repair":       test_repair();
      "pad":          test_pad();
      "reset":        test_reset();
      "throughput":   test_throughput();
      "backpressure": test_backpressure();
      "crc_window":   test_crc_window();
      default: board.fail($sformatf("unknown test %s", test_name));
    endcase
    if (rst_n[0] && rst_n[1]) check_counters();
    board.need("counters checked");
  endtask
