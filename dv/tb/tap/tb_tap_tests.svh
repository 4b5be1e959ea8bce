// TAP tests, included in tb_tap

int selected_tap = -1;

// CFGACC helpers

task automatic ensure_selected(int tap);
  if (selected_tap == tap) return;
  driver.select_one(tap, IrCfgacc);
  selected_tap = tap;
endtask

// One scan with any word. The update is recorded as its edge passes,
// because the core side can answer before the scan returns to Run-Test/Idle.
task automatic tap_scan(int tap, logic [CfgaccBits-1:0] word, output logic [2:0] ack);
  logic [CfgaccBits-1:0] captured;
  ensure_selected(tap);
  driver.cfgacc_scan(tap, word, captured, 1'b0);
  ack = scoreboard.capture(tap, captured, driver.capture_time);
  driver.step(1'b1);
  scoreboard.update(tap, ack, word, driver.update_time);
  driver.step(1'b0);
endtask

task automatic tap_access(int tap, logic read, int addr, logic [31:0] data,
                          output logic [2:0] ack);
  tap_scan(tap, cfgacc_word(read, 14'(addr), data), ack);
endtask

// Repeats a scan answered with WAIT, as a debugger does
task automatic tap_transfer_word(int tap, logic [CfgaccBits-1:0] word, output logic [2:0] ack);
  int tries = 0;
  do begin
    tap_scan(tap, word, ack);
    tries++;
    if (tries > 40) begin
      fail($sformatf("tile %0d: WAIT on 40 scans in a row", tap));
      break;
    end
  end while (ack == AckWait);
endtask

task automatic tap_transfer(int tap, logic read, int addr, logic [31:0] data,
                            output logic [2:0] ack);
  tap_transfer_word(tap, cfgacc_word(read, 14'(addr), data), ack);
endtask

// Posted read: a read of IDCODE brings back the previous read's data
task automatic tap_read(int tap, int addr);
  logic [2:0] ack;
  tap_transfer(tap, 1'b1, addr, '0, ack);
  driver.idle($urandom_range(6));
  tap_transfer(tap, 1'b1, AddrIdcode, '0, ack);
endtask

task automatic tap_write(int tap, int addr, logic [31:0] data);
  logic [2:0] ack;
  tap_transfer(tap, 1'b0, addr, data, ack);
endtask

// Clears a sticky FAULT, then checks that it is gone
task automatic clear_fault(int tap);
  logic [2:0] ack;
  tap_write(tap, AddrTapStatus, 32'h1);
  driver.idle(10);
  tap_transfer(tap, 1'b1, AddrScratch, '0, ack);
  if (ack != AckOk) fail($sformatf("tile %0d: FAULT not cleared by a write", tap));
endtask

// Register addresses the TAP may use: the link block belongs to APB traffic
function automatic int tap_address();
  int addr;
  case ($urandom_range(8))
    0:       addr = AddrScratch;
    8:       addr = AddrTapStatus;
    1:       addr = $urandom_range(AddrMeshMax);
    2:       addr = 'h0200 + $urandom_range('hFF);
    3:       addr = 'h0300 + $urandom_range('hFF);
    4:       addr = 'h0400 + $urandom_range('h3FF);
    default: addr = 'h1000 + $urandom_range('hFFF);
  endcase
  if (expect_timeout(addr) && $urandom_range(5) != 0) addr ^= 1;
  return addr;
endfunction

function automatic int quiet_address(int base);
  int addr;
  do addr = base + $urandom_range('hFFF); while (target_errors(addr) || expect_timeout(addr));
  return addr;
endfunction

// Core reset of one tile, released on a clock edge
task automatic core_reset(int tile, int cycles);
  rst_n[tile] = 1'b0;
  apb_req[tile] = '0;
  scoreboard.core_reset(tile);
  repeat (cycles) tile_edge(tile);
  #($urandom_range(CorePeriodPs - 2) + 1);
  rst_n[tile] = 1'b1;
  scoreboard.core_release(tile);
endtask

// Controller states and transitions

task automatic probe_chain();
  logic [ScanBits-1:0] out;
  driver.scan(1'b0, random_bits(), $urandom_range(40, 140), out, 1'b0);
  driver.goto(SHIFT_IR);
  driver.shift(random_bits(), $urandom_range(4, 26), out);
  driver.goto(RUN_TEST_IDLE);
endtask

task automatic test_states();
  scoreboard.strict_log = 1'b0;

  // Every arc, each followed by scans that show where the controller went
  for (int state = 0; state < TapStates; state++) begin
    for (int tms = 0; tms < 2; tms++) begin
      driver.goto(tap_state_e'(state));
      driver.step(1'(tms));
      probe_chain();
    end
  end

  // Five TMS ones from every state
  for (int state = 0; state < TapStates; state++) begin
    logic [ScanBits-1:0] out;
    driver.goto(tap_state_e'(state));
    repeat (5) driver.step(1'b1);
    driver.scan(1'b0, random_bits(), 4 * IdcodeBits + 8, out, 1'b0);
    driver.goto(RUN_TEST_IDLE);
  end

  // Random walk with TRST_N now and then
  for (int count = 0; count < 3000; count++) begin
    if ($urandom_range(699) == 0) begin
      #($urandom_range(TckHalfPs));
      driver.trst($urandom_range(1000, 3 * TckHalfPs));
    end
    driver.step($urandom_range(99) < 35);
  end
  driver.reset_by_tms();
  probe_chain();

  if (driver.arcs_missed() != 0) fail($sformatf("%0d transitions never taken", driver.arcs_missed()));
endtask

// IDCODE, BYPASS and IR capture through the chain

task automatic test_chain();
  logic [ScanBits-1:0] out;
  logic [ScanBits-1:0] bits;
  logic [IrBits-1:0] instructions[Taps];

  // Four IDCODEs straight out of Test-Logic-Reset, TAP 0 with the defaults
  bits = random_bits();
  driver.scan(1'b0, bits, 4 * IdcodeBits + 32, out);
  for (int t = 0; t < Taps; t++) begin
    logic [31:0] idcode;
    idcode = out[(Taps-1-t)*IdcodeBits+:IdcodeBits];
    if (idcode !== tile_idcode(t)) fail($sformatf("TAP %0d IDCODE %h", t, idcode));
  end
  if (out[4*IdcodeBits+:32] !== bits[0+:32]) fail("TDI does not come through four IDCODEs");

  // Capture-IR gives 00001 in every TAP, and a 20-bit scan reaches all
  bits = random_bits();
  driver.scan(1'b1, bits, ChainIrBits + 12, out, 1'b0);
  for (int t = 0; t < Taps; t++) begin
    if (out[t*IrBits+:IrBits] !== IrCaptureValue) begin
      fail($sformatf("IR capture %b at position %0d", out[t*IrBits+:IrBits], t));
    end
  end
  if (out[ChainIrBits+:12] !== bits[0+:12]) fail("TDI does not come through the 20-bit IR");
  driver.goto(RUN_TEST_IDLE);

  // All BYPASS: four zeros, then TDI
  foreach (instructions[t]) instructions[t] = IrBypass;
  driver.select(instructions);
  bits = random_bits();
  driver.scan(1'b0, bits, Taps + 40, out);
  if (out[Taps-1:0] !== '0 || out[Taps+:40] !== bits[0+:40]) fail("BYPASS chain");

  // One TAP in IDCODE, three bypass bits around it
  for (int t = 0; t < Taps; t++) begin
    driver.select_one(t, IrIdcode);
    bits = random_bits();
    driver.scan(1'b0, bits, IdcodeBits + Taps - 1 + 16, out);
    if (out[model.dr_offset(t)+:IdcodeBits] !== tile_idcode(t)) begin
      fail($sformatf("TAP %0d IDCODE among bypass bits", t));
    end
  end

  // Every other code selects BYPASS, whatever the other TAPs hold
  for (int t = 0; t < Taps; t++) begin
    for (int code = 0; code < 32; code++) begin
      if (IrBits'(code) == IrCfgacc) continue;
      foreach (instructions[other]) begin
        instructions[other] = ($urandom_range(1) != 0) ? IrBypass : IrIdcode;
      end
      instructions[t] = IrBits'(code);
      driver.select(instructions);
      if (model.taps[t].data_length() != (IrBits'(code) == IrIdcode ? IdcodeBits : 1)) begin
        fail("model length");
      end
      bits = random_bits();
      if ($urandom_range(3) == 0) begin
        driver.goto(SHIFT_DR);
        driver.shift_paused(bits, model.dr_length() + 8, $urandom_range(model.dr_length()), 2, out);
        driver.finish_update();
      end else begin
        driver.scan(1'b0, bits, model.dr_length() + 8, out);
      end
    end
  end
endtask

// CFGACC reads and writes, posted data, four TAPs at once, under APB traffic

task automatic test_cfgacc();
  logic [2:0] ack;
  int bases[$] = '{'h0200, 'h0300, 'h0400, 'h0500, 'h0600, 'h0700, 'h1000, 'h1700, 'h1F00};
  start_traffic();

  for (int t = 0; t < Taps; t++) begin
    int addr;
    tap_read(t, AddrIdcode);
    tap_read(t, AddrTileXy);
    tap_read(t, AddrMeshMax);
    tap_write(t, AddrScratch, $urandom());
    tap_read(t, AddrScratch);
    foreach (bases[i]) begin
      int base;
      base = bases[i];
      addr = base + $urandom_range('hFF);
      if (target_errors(addr) || expect_timeout(addr)) addr = base;
      tap_write(t, addr, $urandom());
      tap_read(t, addr);
    end
  end

  // Random accesses, idle gaps and TAP changes
  for (int count = 0; count < 100; count++) begin
    int tap;
    tap = (count % 7 == 0) ? $urandom_range(Taps - 1) : (selected_tap < 0 ? 0 : selected_tap);
    tap_transfer(tap, 1'($urandom()), tap_address(), $urandom(), ack);
    if ($urandom_range(2) == 0) driver.idle($urandom_range(10));
    if (scoreboard.fault[tap] === 1'b1 && $urandom_range(3) == 0) clear_fault(tap);
  end

  // One scan, four accesses
  begin
    logic [IrBits-1:0] instructions[Taps];
    foreach (instructions[t]) instructions[t] = IrCfgacc;
    driver.select(instructions);
    selected_tap = -1;
    for (int round = 0; round < 12; round++) begin
      logic [CfgaccBits-1:0] words[Taps];
      logic [CfgaccBits-1:0] captured[Taps];
      logic [2:0] acks[Taps];
      foreach (words[t]) begin
        words[t] = cfgacc_word(1'($urandom()), 14'(tap_address()), $urandom());
      end
      driver.cfgacc_scan_all(words, captured);
      foreach (words[t]) acks[t] = scoreboard.capture(t, captured[t], driver.capture_time);
      driver.step(1'b1);
      foreach (words[t]) scoreboard.update(t, acks[t], words[t], driver.update_time);
      driver.step(1'b0);
      driver.idle($urandom_range(12));
    end
  end

  for (int t = 0; t < Taps; t++) begin
    clear_fault(t);
    tap_read(t, AddrScratch);
  end
  stop_traffic();
endtask

// WAIT: a slow target, an ignored Update-DR and a time-out

task automatic test_wait();
  logic [2:0] ack;
  for (int round = 0; round < 16; round++) begin
    int tap;
    int addr;
    int other;
    tap = round % Taps;
    addr = quiet_address('h1000);
    other = quiet_address('h0300);
    forced_latency[tap] = $urandom_range(40, 60);
    tap_write(tap, addr, $urandom());

    // The next capture comes long before the answer. The word shifted
    // with it must be dropped, even with bad parity.
    case (round % 4)
      0: tap_access(tap, 1'b0, other, $urandom(), ack);
      1: tap_access(tap, 1'b1, other, '0, ack);
      2: tap_scan(tap, cfgacc_word(1'b0, 14'(other), $urandom()) ^ 48'h1, ack);
      default: tap_scan(tap, '0, ack);
    endcase
    if (ack != AckWait) fail($sformatf("tile %0d: ack %b, WAIT expected", tap, ack));

    driver.idle($urandom_range(30));
    tap_read(tap, addr);
    forced_latency[tap] = -1;
  end

  // A target that never answers: WAIT until the time-out, then FAULT
  for (int tap = 0; tap < Taps; tap++) begin
    int addr;
    addr = 'h0300 + 'h3F;
    tap_write(tap, addr, $urandom());
    tap_access(tap, 1'b1, AddrScratch, '0, ack);
    if (ack != AckWait) fail($sformatf("tile %0d: ack %b, WAIT expected", tap, ack));
    driver.idle(10);
    tap_access(tap, 1'b1, AddrScratch, '0, ack);
    if (ack != AckFault) fail($sformatf("tile %0d: ack %b after a time-out", tap, ack));
    clear_fault(tap);
  end
endtask

// FAULT: parity, bus errors, and sticky until a write

task automatic test_fault();
  logic [2:0] ack;
  int positions[$] = '{0, 31, 32, 45, 46, 47};
  start_traffic();
  for (int tap = 0; tap < Taps; tap++) begin
    int addr;
    addr = quiet_address('h1000);

    // A single wrong bit anywhere: no access, then FAULT
    foreach (positions[i]) begin
      logic [CfgaccBits-1:0] word;
      word = cfgacc_word(1'b0, 14'(addr), $urandom());
      word[positions[i]] = ~word[positions[i]];
      tap_transfer_word(tap, word, ack);
      driver.idle($urandom_range(4));
      tap_transfer(tap, 1'b1, addr, '0, ack);
      if (ack != AckFault) fail($sformatf("tile %0d: ack %b after a parity error", tap, ack));
      tap_read(tap, addr);
      clear_fault(tap);
    end

    // The all-zero scan
    tap_transfer_word(tap, '0, ack);
    tap_transfer(tap, 1'b1, AddrTapStatus, '0, ack);
    if (ack != AckFault) fail($sformatf("tile %0d: ack %b after an all-zero scan", tap, ack));

    // FAULT shows in TAP_STATUS, and neither APB nor a write of 0 clears it
    driver.idle(12);
    apb_check(tap, 1'b0, AddrTapStatus, '0);
    apb_check(tap, 1'b1, AddrTapStatus, 32'h1);
    tap_write(tap, AddrTapStatus, 32'h0);
    tap_read(tap, AddrTapStatus);
    if (scoreboard.fault[tap] !== 1'b1) fail($sformatf("tile %0d: FAULT cleared by APB or a zero", tap));
    clear_fault(tap);
    apb_check(tap, 1'b0, AddrTapStatus, '0);

    // Errors from the register bus, each sticky across reads
    for (int kind = 0; kind < 5; kind++) begin
      int bad;
      logic read;
      read = 1'b0;
      case (kind)
        0: bad = AddrIdcode;
        1: bad = AddrGlobalUnused;
        2: bad = 'h0200 + 'h0E;
        3: begin
          bad  = 'h1000 + 'h1E;
          read = 1'b1;
        end
        default: bad = 'h0400 + 'h3C;
      endcase
      tap_transfer(tap, read, bad, $urandom(), ack);
      driver.idle(12);
      tap_transfer(tap, 1'b1, AddrScratch, '0, ack);
      if (ack != AckFault) fail($sformatf("tile %0d: ack %b after error %0d", tap, ack, kind));
      tap_read(tap, AddrScratch);
      clear_fault(tap);
    end
  end
  stop_traffic();
endtask

// TRST_N while a CFGACC access is in flight, under APB traffic

task automatic test_trst_access();
  logic [ScanBits-1:0] out;
  start_traffic();
  for (int round = 0; round < 24; round++) begin
    int tap;
    int addr;
    logic [31:0] value;
    logic [2:0] ack;
    tap = $urandom_range(Taps - 1);
    addr = quiet_address('h1000);
    value = $urandom();
    forced_latency[tap] = ($urandom_range(1) != 0) ? $urandom_range(60) : -1;
    tap_access(tap, 1'b0, addr, value, ack);
    if (ack == AckWait) tap_write(tap, addr, value);

    repeat ($urandom_range(4)) driver.step(1'b0);
    #($urandom_range(2 * TckHalfPs));
    driver.trst($urandom_range(1000, 6 * TckHalfPs));
    scoreboard.tap_reset();
    selected_tap = -1;

    // First TCK cycle after the release: the IDCODEs
    driver.scan(1'b0, random_bits(), 4 * IdcodeBits + 8, out);
    tap_read(tap, addr);
    forced_latency[tap] = -1;
  end
  stop_traffic();
endtask

// Core reset in mid-scan under traffic, then accesses in the first cycle after it

task automatic test_core_reset();
  logic [2:0] ack;
  start_traffic();
  for (int round = 0; round < 18; round++) begin
    int tile;
    int rises;
    int addr;
    logic [31:0] value;
    logic [CfgaccBits-1:0] word;
    logic [CfgaccBits-1:0] captured;
    tile = $urandom_range(Taps - 1);

    // Reset lands somewhere in a run of scans
    fork
      begin
        for (int count = 0; count < 4; count++) begin
          tap_access(tile, 1'($urandom()), tap_address(), $urandom(), ack);
        end
      end
      begin
        #($urandom_range(4 * 60 * 2 * TckHalfPs));
        core_reset(tile, $urandom_range(4, 40));
      end
    join
    driver.idle(8);
    clear_fault(tile);

    // A scan held across a reset, parked in Exit1-DR or Pause-DR, so that
    // its Update-DR falls at the first to the sixth TCK rising edge after
    // the release. The TAP takes it from the fourth on, and drops the
    // earlier ones with a FAULT. APB starts in the first core cycle after
    // the release.
    rises = 1 + round % 6;
    addr = quiet_address('h1000);
    value = $urandom();
    word = cfgacc_word(1'b0, 14'(addr), value);
    ensure_selected(tile);
    driver.cfgacc_scan(tile, word, captured, 1'b0);
    ack = scoreboard.capture(tile, captured, driver.capture_time);
    if (rises > 1) driver.step(1'b0);
    apb_hold[tile] = 1'b1;
    #(2 * CorePeriodPs);
    rst_n[tile] = 1'b0;
    apb_req[tile] = '0;
    scoreboard.core_reset(tile);
    repeat ($urandom_range(3, 20)) tile_edge(tile);
    #1;
    rst_n[tile] = 1'b1;
    scoreboard.core_release(tile);
    scoreboard.update(tile, ack, word, $realtime, 1'b1);
    fork
      apb_check(tile, 1'b1, 'h0100 + $urandom_range(3), $urandom());
      begin
        #($urandom_range(CorePeriodPs));
        repeat (rises - 2) driver.step(1'b0);
        if (rises > 1) driver.step(1'b1);
        driver.step(1'b1);
        scoreboard.settle_update(tile, driver.update_time);
        driver.step(1'b0);
      end
    join
    apb_check(tile, 1'b0, AddrScratch, '0);
    apb_hold[tile] = 1'b0;
    driver.idle(4);
    tap_transfer(tile, 1'b1, addr, '0, ack);
    tap_read(tile, addr);
    clear_fault(tile);
  end
  stop_traffic();
endtask

// Core reset with TCK stopped in Run-Test/Idle, then a CFGACC write whose
// Capture-DR acts at the fifth, sixth or seventh TCK rising edge after the
// release. The TAP stops answering WAIT for the reset from the fifth. The
// write before the reset still owed its answer, so the capture may answer
// FAULT, which is cleared before the check read. A handshake that leaves
// reset with request and acknowledge apart answers WAIT here instead.

task automatic test_reset_capture();
  for (int round = 0; round < 24; round++) begin
    int tile;
    int addr;
    int lead;
    logic [31:0] value;
    logic [2:0] ack;
    tile = round % Taps;
    lead = 2 + (round / Taps) % 3;
    addr = quiet_address('h1000);
    value = $urandom();

    // One or two accesses first, so the reset finds the request toggle at
    // either value
    repeat (1 + round % 2) tap_write(tile, AddrScratch, $urandom());
    ensure_selected(tile);
    driver.idle($urandom_range(2, 8));
    core_reset(tile, $urandom_range(4, 40));

    repeat (lead) driver.step(1'b0);
    tap_access(tile, 1'b0, addr, value, ack);
    if (ack == AckWait) begin
      fail($sformatf("tile %0d: WAIT at TCK rise %0d after a core reset", tile, lead + 3));
    end
    if (ack == AckFault) clear_fault(tile);
    tap_read(tile, addr);
  end
endtask

// Core reset at each phase of one access's handshake, with TCK stopped
// where the phase needs it: 0 between the capture and the Update-DR, 1
// before the core side sees the request, 2 while the target holds the bus,
// 3 after the core's acknowledge and before the TAP sees it, 4 after the
// TAP has seen it and before the capture that answers, 5 between the
// capture and an Update-DR that comes after the TAP is ready again. An
// answer still owed at the reset, or a dropped Update-DR, must make the
// next capture answer FAULT, so only phase 5 answers OK.

task automatic test_reset_phases();
  for (int round = 0; round < 24; round++) begin
    int phase;
    int tile;
    int addr;
    int logged;
    logic read;
    logic [2:0] ack;
    logic [CfgaccBits-1:0] word;
    logic [CfgaccBits-1:0] captured;
    phase = round % 6;
    tile = round % Taps;
    read = (round / 6) % 2 == 0;
    addr = quiet_address('h1000);
    forced_latency[tile] = 40;
    ensure_selected(tile);
    tap_transfer(tile, 1'b1, AddrScratch, '0, ack);
    driver.idle(12);

    word = cfgacc_word(read, 14'(addr), $urandom());
    driver.cfgacc_scan(tile, word, captured, 1'b0);
    ack = scoreboard.capture(tile, captured, driver.capture_time);
    if (ack == AckWait) fail($sformatf("tile %0d: WAIT before the access under test", tile));
    logged = bus_log.size();

    case (phase)
      0: begin
        #1;
        core_reset(tile, $urandom_range(4, 20));
        driver.step(1'b1);
        scoreboard.update(tile, ack, word, driver.update_time);
      end
      5: begin
        #1;
        core_reset(tile, $urandom_range(4, 20));
        driver.step(1'b0);
        repeat (ReadyRises + $urandom_range(3)) driver.step(1'b0);
        driver.step(1'b1);
        driver.step(1'b1);
        scoreboard.update(tile, ack, word, driver.update_time);
      end
      default: begin
        driver.step(1'b1);
        scoreboard.update(tile, ack, word, driver.update_time);
        if (phase == 1) begin
          #1;
        end else if (phase == 2) begin
          repeat (20) tile_edge(tile);
          #1;
        end else begin
          while (bus_log.size() == logged) tile_edge(tile);
          repeat (2) tile_edge(tile);
          #1;
          if (phase == 4) driver.idle(4);
        end
        core_reset(tile, $urandom_range(4, 20));
      end
    endcase
    driver.idle(2);

    tap_transfer(tile, 1'b1, AddrScratch, '0, ack);
    if ((ack == AckFault) != (phase != 5)) begin
      fail($sformatf("tile %0d: ack %b after a core reset in phase %0d of a %s", tile, ack, phase,
                     read ? "read" : "write"));
    end
    clear_fault(tile);
    forced_latency[tile] = -1;
  end
  $display("reset phases: %0d updates dropped in a core reset", scoreboard.ignored_in_reset);
endtask

// TRST_N at each TCK offset after the Update-DR of a write, with TCK then
// stopped: the write must land exactly once

task automatic test_trst_handshake();
  logic [ScanBits-1:0] out;
  for (int round = 0; round < 32; round++) begin
    int offset;
    int latency;
    int tap;
    int addr;
    logic [31:0] value;
    logic [2:0] ack;
    logic [CfgaccBits-1:0] word;
    logic [CfgaccBits-1:0] captured;
    offset = round / 2;
    latency = (round / 4) % 2;
    tap = round % Taps;
    addr = quiet_address('h1000);
    value = $urandom();
    forced_latency[tap] = (latency == 0) ? 0 : 60;
    ensure_selected(tap);

    // One or two reads first, so the write finds the request toggle at
    // either value
    repeat (1 + round % 2) tap_transfer(tap, 1'b1, AddrScratch, '0, ack);
    driver.idle(12);

    // Shift the write and stop after the falling edge in Update-DR
    word = cfgacc_word(1'b0, 14'(addr), value);
    driver.cfgacc_scan(tap, word, captured, 1'b0);
    ack = scoreboard.capture(tap, captured, driver.capture_time);
    if (ack == AckWait) fail("WAIT before the write under test");
    scoreboard.update(tap, ack, word, $realtime);
    driver.step(1'b1);

    // Whole and half TCK cycles after the update, then TCK stops
    repeat (offset / 2) driver.step(1'b0);
    if (offset % 2 == 1) begin
      driver.bus.tms = 1'b0;
      #(TckHalfPs);
      driver.bus.tck = 1'b1;
      begin
        bit known;
        void'(driver.model.clock(1'b0, 1'b0, known));
      end
      #($urandom_range(TckHalfPs - 1) + 1);
    end else begin
      #($urandom_range(2 * TckHalfPs));
    end
    driver.trst($urandom_range(1000, 4 * TckHalfPs));
    scoreboard.tap_reset();
    driver.bus.tck = 1'b0;
    selected_tap = -1;
    #($urandom_range(40 * CorePeriodPs));

    driver.scan(1'b0, random_bits(), 4 * IdcodeBits + 8, out);
    tap_read(tap, addr);
    forced_latency[tap] = -1;

    // Parity is odd, so the all-zero scan is refused
    if (round % 3 == 0) begin
      tap_transfer_word(tap, '0, ack);
      tap_transfer(tap, 1'b1, addr, '0, ack);
      if (ack != AckFault) fail($sformatf("tile %0d: ack %b after an all-zero scan", tap, ack));
      clear_fault(tap);
    end
  end
endtask

// A TAP write and an APB write to one register, same and adjacent cycles

int same_cycle_seen = 0;

task automatic aligned_update(int tile, int edges, int offset_ps);
  repeat (edges) tile_edge(tile);
  #(offset_ps);
  driver.finish_update();
endtask

task automatic aligned_apb(int tile, int edges, int addr, logic [31:0] value);
  logic [31:0] rdata;
  logic error;
  logic aborted;
  repeat (edges) tile_edge(tile);
  #1;
  apb_transfer(tile, 1'b1, addr, value, rdata, error, aborted);
  if (error || aborted) fail($sformatf("tile %0d: APB write failed", tile));
endtask

// Core cycles from the reference edge to the first valid of the last
// logged write of this data
function automatic int start_cycle_of(int tile, int addr, logic [31:0] value, realtime reference);
  for (int i = bus_log.size() - 1; i >= 0; i--) begin
    if (bus_log[i].tile == tile && bus_log[i].addr == 14'(addr) && bus_log[i].write &&
        bus_log[i].wdata == value) begin
      return int'($floor((bus_log[i].start_time - reference) / CorePeriodPs + 0.5));
    end
  end
  return -1000;
endfunction

// One TAP write and one APB write to a register, the APB write launched
// start cycles after the reference edge. Returns the cycles in which the
// unit saw each, if the register belongs to one.
task automatic meet_once(int tile, int addr, int start, int offset_ps, logic [31:0] tap_value,
                         logic [31:0] apb_value, output int tap_start, output int apb_start);
  logic [2:0] ack;
  logic [CfgaccBits-1:0] captured;
  realtime reference;
  ensure_selected(tile);
  driver.idle(8);
  driver.cfgacc_scan(tile, cfgacc_word(1'b0, 14'(addr), tap_value), captured, 1'b0);
  ack = scoreboard.capture(tile, captured, driver.capture_time);
  if (ack == AckWait) fail("WAIT before the same-cycle write");
  scoreboard.update(tile, ack, cfgacc_word(1'b0, 14'(addr), tap_value), $realtime);
  tile_edge(tile);
  reference = $realtime;
  fork
    aligned_update(tile, (start < 0) ? -start : 0, offset_ps);
    aligned_apb(tile, (start < 0) ? 0 : start, addr, apb_value);
  join
  driver.idle(12);
  scoreboard.process_log();
  tap_start = start_cycle_of(tile, addr, tap_value, reference);
  apb_start = start_cycle_of(tile, addr, apb_value, reference);
endtask

task automatic test_same_cycle();
  for (int round = 0; round < 6; round++) begin
    int tile;
    int addr;
    int offset_ps;
    int tap_delay;
    int apb_delay;
    int sampling_edge;
    tile = round % Taps;
    addr = quiet_address('h1000);
    offset_ps = $urandom_range(CorePeriodPs - 1);
    forced_latency[tile] = round % 3;

    // Alone, each master reaches the unit a fixed number of cycles after
    // the reference edge. PSEL rises after the reference edge E0, so APB
    // is at the arbiter from E2. The toggle is first sampled at Ek, so the
    // TAP is there from E(k+1), and the TAP trails APB by k - 1 cycles.
    begin
      realtime reference;
      logic [31:0] value;
      logic [2:0] ack;
      logic [CfgaccBits-1:0] captured;
      value = $urandom();
      ensure_selected(tile);
      driver.idle(8);
      driver.cfgacc_scan(tile, cfgacc_word(1'b0, 14'(addr), value), captured, 1'b0);
      ack = scoreboard.capture(tile, captured, driver.capture_time);
      scoreboard.update(tile, ack, cfgacc_word(1'b0, 14'(addr), value), $realtime);
      tile_edge(tile);
      reference = $realtime;
      aligned_update(tile, 0, offset_ps);
      driver.idle(12);
      scoreboard.process_log();
      tap_delay = start_cycle_of(tile, addr, value, reference);

      value = $urandom();
      tile_edge(tile);
      reference = $realtime;
      aligned_apb(tile, 0, addr, value);
      apb_delay = start_cycle_of(tile, addr, value, reference);
      if (tap_delay < 0 || apb_delay < 0) fail("calibration access not seen");

      sampling_edge = int'($floor((real'(offset_ps) + 2.0 * TckHalfPs) / CorePeriodPs)) + 1;
      if (tap_delay - apb_delay != sampling_edge - 1) begin
        fail($sformatf("tile %0d: TAP arrives %0d cycles after APB, the arrival rules give %0d",
                       tile, tap_delay - apb_delay, sampling_edge - 1));
      end
    end

    // Arrival of APB minus arrival of the TAP, in core cycles, on a unit's
    // register and on SCRATCH
    for (int delta = -3; delta <= 3; delta++) begin
      int tap_start;
      int apb_start;
      logic [31:0] tap_value;
      logic [31:0] apb_value;
      tap_value = $urandom();
      apb_value = ~tap_value;
      meet_once(tile, addr, tap_delay - apb_delay + delta, offset_ps, tap_value, apb_value,
                tap_start, apb_start);
      if (delta == 0) same_cycle_seen++;
      if ((delta <= 0) != (apb_start < tap_start)) begin
        fail($sformatf("tile %0d delta %0d: APB reached the unit at cycle %0d, TAP at %0d",
                       tile, delta, apb_start, tap_start));
      end

      // The register holds the write the specification puts last
      scoreboard.memory[tile][addr] = (delta <= 0) ? tap_value : apb_value;
      apb_check(tile, 1'b0, addr, '0);
      tap_read(tile, addr);

      tap_value = $urandom();
      apb_value = ~tap_value;
      meet_once(tile, AddrScratch, tap_delay - apb_delay + delta, offset_ps, tap_value,
                apb_value, tap_start, apb_start);
      scoreboard.scratch[tile] = (delta <= 0) ? tap_value : apb_value;
      apb_check(tile, 1'b0, AddrScratch, '0);
      tap_read(tile, AddrScratch);
    end
    forced_latency[tile] = -1;
  end
  if (same_cycle_seen == 0) fail("no same-cycle case was run");
endtask

// Core reset at every TCK phase around an Update-DR and around a Capture-DR,
// with TCK running, judged at the pins only: an access answered OK must have
// been performed exactly once, with its read data, and no access is
// performed twice. The scans here bypass the scoreboard, whose timing model
// covers the other tests.

int edge_answers[2][3];

task automatic edge_reset_at(int tile, realtime start, int length_ps);
  #(start - $realtime);
  rst_n[tile] = 1'b0;
  apb_req[tile] = '0;
  #(length_ps);
  rst_n[tile] = 1'b1;
endtask

// One scan that stops in Run-Test/Idle. Returns the capture, its time and
// the time of the Update-DR falling edge.
task automatic edge_scan(int tile, logic [CfgaccBits-1:0] word, output logic [CfgaccBits-1:0] captured,
                         output realtime capture_time, output realtime update_time);
  driver.cfgacc_scan(tile, word, captured, 1'b0);
  capture_time = driver.capture_time;
  driver.step(1'b1);
  update_time = $realtime;
  driver.step(1'b0);
endtask

// Accesses performed for a word between an Update-DR and a capture
function automatic int edge_performed(int tile, logic [CfgaccBits-1:0] word, realtime from,
                                      realtime upto, output logic [31:0] rdata);
  int count = 0;
  rdata = '0;
  foreach (bus_log[i]) begin
    if (bus_log[i].tile == tile && bus_log[i].answered && !bus_log[i].error &&
        bus_log[i].addr == word[45:32] && bus_log[i].write == !word[46] &&
        (word[46] || bus_log[i].wdata == word[31:0]) && bus_log[i].start_time > from &&
        bus_log[i].start_time < upto) begin
      count++;
      rdata = bus_log[i].rdata;
    end
  end
  return count;
endfunction

// Repeats a scan until its capture is not WAIT, as a debugger does
task automatic edge_transfer(int tile, logic [CfgaccBits-1:0] word, output logic [2:0] ack,
                             output logic [31:0] data, output realtime capture_time,
                             output realtime update_time);
  logic [CfgaccBits-1:0] captured;
  int tries = 0;
  do begin
    edge_scan(tile, word, captured, capture_time, update_time);
    ack = captured[2:0];
    data = captured[34:3];
    if (++tries > 60) begin
      fail($sformatf("tile %0d: WAIT on 60 scans in a row", tile));
      break;
    end
  end while (ack == AckWait);
  if (ack != AckOk && ack != AckFault) fail($sformatf("tile %0d: acknowledgment %b", tile, ack));
endtask

// FAULT and LOST cleared, and the last answer collected
task automatic edge_clean(int tile);
  logic [2:0] ack;
  logic [31:0] data;
  realtime capture_time;
  realtime update_time;
  for (int tries = 0; tries < 4; tries++) begin
    edge_transfer(tile, cfgacc_word(1'b0, 14'(AddrTapStatus), 32'h1), ack, data, capture_time,
                  update_time);
    driver.idle(12);
    edge_transfer(tile, cfgacc_word(1'b1, 14'(AddrIdcode), '0), ack, data, capture_time,
                  update_time);
    driver.idle(12);
    edge_transfer(tile, cfgacc_word(1'b1, 14'(AddrIdcode), '0), ack, data, capture_time,
                  update_time);
    if (ack == AckOk) return;
  end
  fail($sformatf("tile %0d: FAULT not cleared", tile));
endtask

// The answer of one access
function automatic void edge_judge(int tile, int kind, logic [CfgaccBits-1:0] word, realtime update_time,
                                   logic [2:0] ack, logic [31:0] data, realtime capture_time,
                                   int offset_ps);
  int performed;
  logic [31:0] rdata;
  string what;
  performed = edge_performed(tile, word, update_time, capture_time, rdata);
  what = $sformatf("tile %0d, reset %0d ps from the %s, %s of word %h", tile, offset_ps,
                   kind == 0 ? "Update-DR" : "Capture-DR", word[46] ? "read" : "write", word[45:32]);
  if (performed > 1) fail($sformatf("%s: performed %0d times", what, performed));
  if (ack == AckOk) edge_answers[kind][0]++;
  else edge_answers[kind][1]++;
  if (ack == AckOk && (performed != 1 || (word[46] && data !== rdata))) begin
    edge_answers[kind][2]++;
    fail($sformatf("%s: answered OK (data %h), performed %0d times (data %h)", what, data,
                   performed, rdata));
  end
endfunction

task automatic edge_round(int tile, int kind, int offset_ps, logic read);
  int addr;
  int other;
  int length_ps;
  realtime start;
  realtime edge_time;
  realtime capture_time;
  realtime update_time;
  realtime next_capture;
  realtime next_update;
  realtime last_update;
  logic [2:0] ack;
  logic [2:0] next_ack;
  logic [31:0] data;
  logic [31:0] next_data;
  logic [CfgaccBits-1:0] word;
  logic [CfgaccBits-1:0] next_word;
  logic [CfgaccBits-1:0] captured;

  addr = quiet_address('h1000);
  do other = quiet_address('h1000); while (other == addr);
  word = cfgacc_word(read, 14'(addr), $urandom());
  next_word = cfgacc_word(1'b1, 14'(other), '0);
  forced_latency[tile] = $urandom_range(3);
  length_ps = ($urandom_range(3) == 0) ? $urandom_range(1, 60 * CorePeriodPs) :
      $urandom_range(1, 4 * CorePeriodPs);
  ensure_selected(tile);
  edge_clean(tile);
  driver.idle(12);

  // The access under test. Update-DR falls at the end of the fifth TCK
  // cycle after the start, through Pause-DR.
  if (kind == 0) begin
    driver.cfgacc_scan(tile, word, captured, 1'b0);
    if (captured[2:0] == AckWait) fail($sformatf("tile %0d: WAIT before the access", tile));
    start = $realtime;
    edge_time = start + 5 * 2 * TckHalfPs;
    fork
      edge_reset_at(tile, edge_time + offset_ps, length_ps);
    join_none
    repeat (3) driver.step(1'b0);
    driver.step(1'b1);
    driver.step(1'b1);
    update_time = $realtime;
    if (update_time != edge_time) fail("Update-DR off its planned time");
    driver.step(1'b0);
  end else begin
    edge_transfer(tile, word, ack, data, capture_time, update_time);
    driver.idle(12);
  end

  // The scan whose capture answers it. In the second kind the capture acts
  // at the rising edge of the sixth TCK cycle after the start.
  if (kind == 1) begin
    start = $realtime;
    edge_time = start + 5 * 2 * TckHalfPs + TckHalfPs;
    fork
      edge_reset_at(tile, edge_time + offset_ps, length_ps);
    join_none
    repeat (3) driver.step(1'b0);
    edge_scan(tile, next_word, captured, capture_time, next_update);
    if (capture_time != edge_time) fail("Capture-DR off its planned time");
    ack  = captured[2:0];
    data = captured[34:3];
  end
  if (kind == 0 || ack == AckWait) begin
    edge_transfer(tile, next_word, ack, data, capture_time, next_update);
  end
  driver.idle(12);
  edge_transfer(tile, cfgacc_word(1'b1, 14'(AddrIdcode), '0), next_ack, next_data, next_capture,
                last_update);
  edge_judge(tile, kind, word, update_time, ack, data, capture_time, offset_ps);
  edge_judge(tile, kind, next_word, next_update, next_ack, next_data, next_capture, offset_ps);
  forced_latency[tile] = -1;
  wait (rst_n[tile] === 1'b1);
endtask

task automatic test_reset_edges();
  int offsets[$];
  scoreboard.strict_log = 1'b0;

  // Every half TCK cycle from three cycles before the edge to two after,
  // and one picosecond either side of every edge in that span
  for (int half = -6; half <= 4; half++) begin
    offsets.push_back(half * TckHalfPs);
    offsets.push_back(half * TckHalfPs - 1);
    offsets.push_back(half * TckHalfPs + 1);
    if (half < 4) offsets.push_back(half * TckHalfPs + TckHalfPs / 2);
  end
  for (int kind = 0; kind < 2; kind++) begin
    foreach (offsets[i]) edge_round(i % Taps, kind, offsets[i], 1'((i / Taps) % 2));
  end
  for (int kind = 0; kind < 2; kind++) begin
    $display("reset edges, %s: %0d OK, %0d FAULT, %0d OK for an access lost or with wrong data",
             kind == 0 ? "Update-DR" : "Capture-DR", edge_answers[kind][0], edge_answers[kind][1],
             edge_answers[kind][2]);
  end
  if (edge_answers[1][0] == 0 || edge_answers[1][1] == 0 || edge_answers[0][1] == 0) begin
    fail("reset edges: an outcome was never seen");
  end
endtask

// Answer time. An access, then n TCK cycles in Run-Test/Idle (n = 0 goes
// straight from Update-DR to Select-DR-Scan), then the next CFGACC scan,
// for n = 0 to 7, eight times each at a random TCK phase, with SCRATCH
// and with a unit's register. A capture four TCK cycles or more after
// the unit's answer must answer OK or FAULT. The global block's answer is
// not seen at a port, so for SCRATCH the bound is the fourth TCK rising
// edge after the Update-DR, which the arbiter timing and the handshake
// give at 384 MHz and 50 MHz. The checker judges the answer and its data.

int answer_counts[2][8][2];

task automatic test_answer_time();
  for (int round = 0; round < 128; round++) begin
    int gap;
    int tile;
    int addr;
    int rises;
    bit global;
    bit late;
    logic read;
    logic [2:0] ack;
    logic [CfgaccBits-1:0] word;
    logic [CfgaccBits-1:0] captured;
    realtime update_time;
    realtime answer_time;
    gap = round % 8;
    tile = $urandom_range(Taps - 1);
    global = (round / 8) % 2 == 0;
    read = 1'($urandom());
    addr = global ? AddrScratch : quiet_address('h1000);
    word = cfgacc_word(read, 14'(addr), $urandom());
    forced_latency[tile] = $urandom_range(3);
    ensure_selected(tile);
    driver.idle(12);
    #($urandom_range(2 * TckHalfPs - 1));

    // The access under test
    driver.cfgacc_scan(tile, word, captured, 1'b0);
    ack = scoreboard.capture(tile, captured, driver.capture_time);
    if (ack == AckWait) fail($sformatf("tile %0d: WAIT before the access under test", tile));
    driver.step(1'b1);
    update_time = driver.update_time;
    scoreboard.update(tile, ack, word, update_time);
    if (gap == 0) driver.step(1'b1);
    else repeat (gap) driver.step(1'b0);

    // The scan that collects its answer
    word = cfgacc_word(1'b1, 14'(AddrIdcode), '0);
    driver.cfgacc_scan(tile, word, captured, 1'b0);
    ack = scoreboard.capture(tile, captured, driver.capture_time);
    rises = 0;
    foreach (tck_rises[i]) begin
      if (tck_rises[i] > update_time && tck_rises[i] <= driver.capture_time) rises++;
    end
    answer_time = scoreboard.flight[tile].answer_time;
    if (global) late = rises >= 4;
    else late = scoreboard.flight[tile].answered &&
        driver.capture_time >= answer_time + 4 * 2 * TckHalfPs;
    answer_counts[global][gap][ack == AckWait]++;
    if (ack == AckWait && late) begin
      fail($sformatf("tile %0d: WAIT at TCK rise %0d after the Update-DR of a %s of %s", tile,
                     rises, read ? "read" : "write", global ? "SCRATCH" : "a unit's register"));
    end
    driver.step(1'b1);
    scoreboard.update(tile, ack, word, driver.update_time);
    driver.step(1'b0);
    if (ack == AckWait) tap_transfer(tile, 1'b1, AddrIdcode, '0, ack);
    forced_latency[tile] = -1;
  end
  foreach (answer_counts[kind, gap]) begin
    $display("answer time, %s, %0d TCK cycles in Run-Test/Idle: %0d OK or FAULT, %0d WAIT",
             kind ? "SCRATCH" : "unit", gap, answer_counts[kind][gap][0],
             answer_counts[kind][gap][1]);
  end
endtask
