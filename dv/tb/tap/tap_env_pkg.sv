// JTAG driver and CFGACC checker of the TAP testbench

package tap_env_pkg;

  import lny_pkg::*;
  import cfg_apb_pkg::*;
  import tap_pkg::*;

  // The global block answers a few cycles after it gets the bus, which an
  // APB access to a slow unit can hold for up to 64 cycles. We give it 120
  // core cycles, and the answer four TCK cycles to return, before a capture
  // must stop answering WAIT.
  localparam realtime GlobalAnswerPs = 120 * CorePeriodPs;
  localparam realtime HandshakePs = 4 * 2 * TckHalfPs;

  // After a core reset the TAP takes Update-DR from this TCK rising edge
  // after the release on, at 384 MHz and 50 MHz
  localparam int ReadyRises = 4;

  // The TAP logic sees a core reset at the second TCK rising edge after it
  // starts. A capture at one of the first two answers as if there were no
  // reset, except that one at the second may answer WAIT, because the
  // capture already waits on the first synchronizer stage.
  localparam int SeenRises = 2;

  localparam int ScanBits = 256;

  localparam int AddrIdcode = 'h0000;
  localparam int AddrTileXy = 'h0001;
  localparam int AddrMeshMax = 'h0002;
  localparam int AddrScratch = 'h0003;
  localparam int AddrTapStatus = 'h000A;
  localparam int AddrGlobalUnused = 'h0007;

  // Instructions selected and acknowledgments captured, per TAP
  covergroup tap_instruction_cover with function sample (int tap, int instruction);
    tap_point: coverpoint tap {bins tap[] = {[0 : Taps - 1]};}
    instruction_point: coverpoint instruction {
      bins idcode = {0}; bins cfgacc = {1}; bins bypass = {2}; bins other = {3};
    }
    tap_instruction: cross tap_point, instruction_point;
  endgroup

  covergroup tap_ack_cover with function sample (int tap, logic [2:0] ack);
    tap_point: coverpoint tap {bins tap[] = {[0 : Taps - 1]};}
    ack_point: coverpoint ack {bins ok = {AckOk}; bins wait_ack = {AckWait}; bins fault = {AckFault};}
    tap_ack: cross tap_point, ack_point;
  endgroup

  function automatic logic [ScanBits-1:0] random_bits();
    logic [ScanBits-1:0] bits;
    for (int i = 0; i < ScanBits; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  function automatic int instruction_kind(logic [IrBits-1:0] instruction);
    if (instruction == IrIdcode) return 0;
    if (instruction == IrCfgacc) return 1;
    if (instruction == IrBypass) return 2;
    return 3;
  endfunction

  class tap_driver;
    virtual tap_if  bus;
    tap_chain_model model;
    tap_instruction_cover instruction_points;
    int             errors;
    int             checked_bits;
    int             arcs              [TapStates][2];
    realtime        capture_time;
    realtime        update_time;

    function new(virtual tap_if bus, tap_chain_model model);
      this.bus = bus;
      this.model = model;
      errors = 0;
      checked_bits = 0;
      foreach (arcs[s, tms]) arcs[s][tms] = 0;
      instruction_points = new();
    endfunction

    // One TCK cycle. TMS and TDI change at the falling edge and TDO is
    // sampled just before the rising edge. TCK stays low between calls.
    task clock(bit tms, logic tdi, output logic tdo);
      logic       expected;
      bit         known;
      tap_state_e previous_state;
      previous_state = model.state();
      bus.tms = tms;
      bus.tdi = tdi;
      #(TckHalfPs);
      tdo = bus.tdo;
      expected = model.clock(tms, tdi, known);
      if (known) begin
        checked_bits++;
        if (tdo !== expected) begin
          errors++;
          $error("TDO %b in %s, expected %b", tdo, previous_state.name(), expected);
        end
      end
      arcs[int'(previous_state)][tms]++;
      if (previous_state == CAPTURE_DR) capture_time = $realtime;
      bus.tck = 1'b1;
      tck_rises.push_back($realtime);
      #(TckHalfPs);
      bus.tck = 1'b0;
      if (model.state() == UPDATE_DR) update_time = $realtime;
    endtask

    task step(bit tms);
      logic tdo;
      clock(tms, 1'($urandom()), tdo);
    endtask

    task trst(int low_ps);
      bus.trst_n = 1'b0;
      model.reset();
      #(low_ps);
      bus.trst_n = 1'b1;
    endtask

    task goto(tap_state_e state);
      bit path[$];
      tms_path(model.state(), state, path);
      foreach (path[i]) step(path[i]);
    endtask

    task idle(int cycles);
      goto(RUN_TEST_IDLE);
      repeat (cycles) step(1'b0);
    endtask

    task reset_by_tms();
      repeat (5) step(1'b1);
      step(1'b0);
    endtask

    // Shift from Shift-IR or Shift-DR and leave in Exit1
    task shift(logic [ScanBits-1:0] bits, int length, output logic [ScanBits-1:0] out);
      out = '0;
      for (int i = 0; i < length; i++) begin
        logic tdo;
        clock(i == length - 1, bits[i], tdo);
        out[i] = tdo;
      end
    endtask

    // As shift, with a stay in Pause after bit pause_at
    task shift_paused(logic [ScanBits-1:0] bits, int length, int pause_at, int pause_cycles,
                      output logic [ScanBits-1:0] out);
      out = '0;
      for (int i = 0; i < length; i++) begin
        logic tdo;
        clock(i == length - 1 || i == pause_at, bits[i], tdo);
        out[i] = tdo;
        if (i == pause_at && i != length - 1) begin
          repeat (pause_cycles + 1) step(1'b0);
          step(1'b1);
          step(1'b0);
        end
      end
    endtask

    task finish_update();
      step(1'b1);
      step(1'b0);
    endtask

    task scan(bit instruction, logic [ScanBits-1:0] bits, int length, output logic [ScanBits-1:0] out,
              input bit update = 1'b1);
      goto(instruction ? SHIFT_IR : SHIFT_DR);
      shift(bits, length, out);
      if (update) finish_update();
    endtask

    // Instruction of every TAP, TAP 0 nearest TDI
    task select(logic [IrBits-1:0] instructions[Taps]);
      logic [ScanBits-1:0] bits;
      logic [ScanBits-1:0] out;
      bits = '0;
      for (int t = 0; t < Taps; t++) bits[(Taps-1-t)*IrBits+:IrBits] = instructions[t];
      scan(1'b1, bits, ChainIrBits, out);
      foreach (instructions[t]) instruction_points.sample(t, instruction_kind(instructions[t]));
    endtask

    task select_one(int tap, logic [IrBits-1:0] instruction);
      logic [IrBits-1:0] instructions[Taps];
      foreach (instructions[t]) instructions[t] = (t == tap) ? instruction : IrBypass;
      select(instructions);
    endtask

    // One CFGACC data scan with the other TAPs in BYPASS. Stops in Exit1-DR
    // when update is clear.
    task cfgacc_scan(int tap, logic [CfgaccBits-1:0] word, output logic [CfgaccBits-1:0] captured,
                     input bit update = 1'b1);
      logic [ScanBits-1:0] bits;
      logic [ScanBits-1:0] out;
      int offset;
      offset = model.dr_offset(tap);
      bits = random_bits();
      bits[offset+:CfgaccBits] = word;
      if ($urandom_range(7) == 0) begin
        goto(SHIFT_DR);
        shift_paused(bits, model.dr_length(), $urandom_range(model.dr_length() - 1),
                     $urandom_range(8), out);
        if (update) finish_update();
      end else begin
        scan(1'b0, bits, model.dr_length(), out, update);
      end
      captured = out[offset+:CfgaccBits];
    endtask

    // Every TAP in CFGACC: one word each, TAP 0 nearest TDI. Stops in
    // Exit1-DR.
    task cfgacc_scan_all(logic [CfgaccBits-1:0] words[Taps],
                         output logic [CfgaccBits-1:0] captured[Taps]);
      logic [ScanBits-1:0] bits;
      logic [ScanBits-1:0] out;
      bits = '0;
      for (int t = 0; t < Taps; t++) bits[model.dr_offset(t)+:CfgaccBits] = words[t];
      scan(1'b0, bits, model.dr_length(), out, 1'b0);
      for (int t = 0; t < Taps; t++) captured[t] = out[model.dr_offset(t)+:CfgaccBits];
    endtask

    function int arcs_missed();
      int missed = 0;
      foreach (arcs[s, tms]) if (arcs[s][tms] == 0) missed++;
      return missed;
    endfunction
  endclass


  // An access started by Update-DR, as the model expects it
  typedef struct {
    bit          active;
    logic [47:0] word;
    realtime     update_time;
    bit          internal;
    bit          answered;
    realtime     answer_time;
    logic        error;
    logic [31:0] rdata;
    int          performed;
    bit          across_trst;
  } tap_access_t;

  // CFGACC acknowledgments, posted read data and sticky FAULT of every TAP,
  // with the register contents behind them
  class cfgacc_checker;
    tap_access_t flight     [Taps];
    logic        fault      [Taps];
    logic        lost       [Taps];
    tap_access_t before_flight[Taps];
    logic        before_fault[Taps];
    logic        before_lost[Taps];
    logic [31:0] before_read_data[Taps];
    int          stale_captures;
    logic [31:0] read_data  [Taps];
    logic [31:0] scratch    [Taps];
    logic [31:0] idcode     [Taps];
    logic [15:0] tile_xy    [Taps];
    logic [15:0] mesh_max   [Taps];
    logic [31:0] memory     [Taps][int];
    bit          apb_active [Taps];
    logic        apb_write  [Taps];
    logic [13:0] apb_addr   [Taps];
    logic [31:0] apb_wdata  [Taps];
    int          apb_seen   [Taps];
    realtime     reset_start[Taps];
    realtime     reset_end  [Taps];
    int          log_index;
    int          errors;
    int          acks       [3];
    tap_ack_cover ack_points;
    int          tap_accesses;
    int          ignored_in_reset;
    bit          strict_log;

    function new();
      errors = 0;
      log_index = 0;
      tap_accesses = 0;
      ignored_in_reset = 0;
      stale_captures = 0;
      strict_log = 1'b1;
      foreach (acks[i]) acks[i] = 0;
      ack_points = new();
      for (int t = 0; t < Taps; t++) begin
        flight[t] = '{default: 0};
        fault[t] = 1'b0;
        lost[t] = 1'b0;
        before_flight[t] = '{default: 0};
        before_fault[t] = 1'b0;
        before_lost[t] = 1'b0;
        before_read_data[t] = '0;
        read_data[t] = '0;
        scratch[t] = '0;
        apb_active[t] = 1'b0;
        apb_seen[t] = 0;
        reset_start[t] = -1.0;
        reset_end[t] = -1.0;
      end
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    function logic [31:0] stored(int tile, int addr);
      return memory[tile].exists(addr) ? memory[tile][addr] : target_default(addr);
    endfunction

    // A core reset loses the access in flight and clears FAULT, the read
    // data and the global registers. An answer still owed to the debugger
    // is lost with it, which the TAP keeps as its own FAULT. The state before
    // the reset is kept for captures that come before the TAP sees it.
    function void core_reset(int tile);
      process_log();
      reset_start[tile] = $realtime;
      reset_end[tile] = 1.0e18;
      scratch[tile] = '0;
      before_flight[tile] = flight[tile];
      before_fault[tile] = fault[tile];
      before_lost[tile] = lost[tile];
      before_read_data[tile] = read_data[tile];
      if (flight[tile].active) lost[tile] = 1'b1;
      flight[tile].active = 1'b0;
      fault[tile] = 1'b0;
      read_data[tile] = '0;
      apb_active[tile] = 1'b0;
    endfunction

    // TRST_N clears the TAP's record of lost accesses and its read data on
    // every TAP. An access in flight across it is answered without data.
    function void tap_reset();
      foreach (lost[t]) begin
        lost[t] = 1'b0;
        read_data[t] = '0;
        flight[t].across_trst = 1'b1;
      end
    endfunction

    function void core_release(int tile);
      reset_end[tile] = $realtime;
    endfunction

    // TCK rising edges after the release of the last core reset, up to a time
    function int rises_after_release(int tile, realtime upto, bit inclusive);
      int count = 0;
      for (int i = tck_rises.size() - 1; i >= 0 && tck_rises[i] > reset_end[tile]; i--) begin
        if (tck_rises[i] < upto || (inclusive && tck_rises[i] == upto)) count++;
      end
      return count;
    endfunction

    // The TCK side leaves reset at the second rising edge after the
    // release, and takes Update-DR once the core side's ready has crossed,
    // from the fourth
    function bit update_in_reset(int tile, realtime update_time);
      if (reset_start[tile] < 0 || update_time < reset_start[tile]) return 1'b0;
      if (update_time < reset_end[tile]) return 1'b1;
      return rises_after_release(tile, update_time, 1'b0) < ReadyRises;
    endfunction

    // TCK rising edges after the start of the last core reset, up to a time
    function int rises_after_start(int tile, realtime upto);
      int count = 0;
      for (int i = tck_rises.size() - 1; i >= 0 && tck_rises[i] > reset_start[tile]; i--) begin
        if (tck_rises[i] <= upto) count++;
      end
      return count;
    endfunction

    // 0: ready, 1: in reset or not ready, 2: may still answer WAIT, 3: the
    // TAP logic has not yet seen the reset
    function int capture_in_reset(int tile, realtime capture_time);
      int rises;
      if (reset_start[tile] < 0 || capture_time < reset_start[tile]) return 0;
      if (rises_after_start(tile, capture_time) <= SeenRises) return 3;
      if (capture_time < reset_end[tile]) return 1;
      rises = rises_after_release(tile, capture_time, 1'b1);
      return rises <= ReadyRises ? 1 : rises == ReadyRises + 1 ? 2 : 0;
    endfunction

    function void apb_start(int tile, logic write, int addr, logic [31:0] wdata);
      process_log();
      apb_active[tile] = 1'b1;
      apb_write[tile] = write;
      apb_addr[tile] = 14'(addr);
      apb_wdata[tile] = wdata;
      apb_seen[tile] = 0;
    endfunction

    function void apb_end(int tile);
      process_log();
      apb_active[tile] = 1'b0;
    endfunction

    function bit matches_tap(int tile, bus_access_t entry);
      logic [47:0] word;
      word = flight[tile].word;
      return flight[tile].active && !flight[tile].internal && entry.addr == word[45:32] &&
          entry.write == !word[46] && (!entry.write || entry.wdata == word[31:0]) &&
          entry.start_time > flight[tile].update_time;
    endfunction

    function bit matches_apb(int tile, bus_access_t entry);
      return apb_active[tile] && entry.addr == apb_addr[tile] && entry.write == apb_write[tile] &&
          (!entry.write || entry.wdata == apb_wdata[tile]);
    endfunction

    function void remember_write(bus_access_t entry);
      if (entry.answered && entry.write && !entry.error) begin
        memory[entry.tile][int'(entry.addr)] = entry.wdata;
      end
    endfunction

    // Route every logged bus access to the TAP or APB access it belongs to
    function void process_log();
      while (log_index < bus_log.size()) begin
        bus_access_t entry;
        int tile;
        entry = bus_log[log_index++];
        tile = entry.tile;
        if (matches_tap(tile, entry) && !flight[tile].answered) begin
          take_answer(tile, entry);
        end else if (matches_apb(tile, entry)) begin
          apb_seen[tile]++;
          if (apb_seen[tile] > 1) fail($sformatf("tile %0d: APB access performed twice", tile));
          remember_write(entry);
        end else if (matches_tap(tile, entry)) begin
          flight[tile].performed++;
          fail($sformatf("tile %0d: TAP access to word %h performed twice", tile, entry.addr));
        end else if (entry.start_time <= reset_start[tile]) begin
          // Started before a core reset, by either master
          remember_write(entry);
        end else if (strict_log) begin
          fail($sformatf("tile %0d: unexpected %s of word %h at %0t", tile,
                         entry.write ? "write" : "read", entry.addr, entry.start_time));
        end
      end
    endfunction

    function void take_answer(int tile, bus_access_t entry);
      int addr;
      logic expect_error;
      addr = int'(entry.addr);
      expect_error = target_errors(addr) || expect_timeout(addr);
      flight[tile].answered = 1'b1;
      flight[tile].performed++;
      flight[tile].answer_time = entry.end_time;
      flight[tile].error = expect_error;
      flight[tile].rdata = stored(tile, addr);
      if (entry.answered == expect_timeout(addr)) begin
        fail($sformatf("tile %0d word %h: answered %b", tile, addr, entry.answered));
      end
      if (!expect_error) remember_write(entry);
    endfunction

    // Global block and parity errors, decided when the access starts
    function void internal_access(int tile);
      logic [47:0] word;
      int addr;
      logic read;
      word = flight[tile].word;
      addr = int'(word[45:32]);
      read = word[46];
      flight[tile].answered = 1'b1;
      flight[tile].answer_time = flight[tile].update_time + GlobalAnswerPs;
      flight[tile].error = 1'b0;
      flight[tile].rdata = '0;
      if (!parity_good(word)) begin
        flight[tile].error = 1'b1;
        return;
      end
      flight[tile].performed = 1;
      case (addr)
        AddrIdcode: begin
          flight[tile].error = !read;
          flight[tile].rdata = idcode[tile];
        end
        AddrTileXy: begin
          flight[tile].error = !read;
          flight[tile].rdata = 32'(tile_xy[tile]);
        end
        AddrMeshMax: begin
          flight[tile].error = !read;
          flight[tile].rdata = 32'(mesh_max[tile]);
        end
        AddrScratch: begin
          flight[tile].rdata = scratch[tile];
          if (!read) scratch[tile] = word[31:0];
        end
        AddrTapStatus: flight[tile].rdata = 32'(fault[tile]);
        default: flight[tile].error = 1'b1;
      endcase
    endfunction

    // Checks one CFGACC capture and returns its acknowledgment
    function logic [2:0] capture(int tile, logic [CfgaccBits-1:0] captured, realtime capture_time);
      logic [2:0] ack;
      logic [31:0] data;
      int in_reset;
      process_log();
      ack = captured[2:0];
      data = captured[34:3];
      if (ack == AckOk) acks[0]++;
      else if (ack == AckWait) acks[1]++;
      else if (ack == AckFault) acks[2]++;
      ack_points.sample(tile, ack);
      if (captured[47:35] != '0) begin
        fail($sformatf("tile %0d: capture bits 47:35 %h", tile, captured[47:35]));
      end

      // A capture that the TAP logic took before it saw the last core reset,
      // checked against the state before that reset. One that gives the owed
      // answer leaves nothing for the reset to lose.
      in_reset = capture_in_reset(tile, capture_time);
      if (in_reset == 3 || (capture_time < reset_start[tile] && $realtime > reset_start[tile])) begin
        tap_access_t after_flight;
        logic after_fault;
        logic after_lost;
        logic [31:0] after_read_data;
        if (in_reset == 3) stale_captures++;
        after_flight = flight[tile];
        after_fault = fault[tile];
        after_lost = lost[tile];
        after_read_data = read_data[tile];
        flight[tile] = before_flight[tile];
        fault[tile] = before_fault[tile];
        lost[tile] = before_lost[tile];
        read_data[tile] = before_read_data[tile];
        judge(tile, ack, data, capture_time, rises_after_start(tile, capture_time) == SeenRises);
        before_flight[tile] = flight[tile];
        before_fault[tile] = fault[tile];
        before_lost[tile] = lost[tile];
        before_read_data[tile] = read_data[tile];
        lost[tile] = before_flight[tile].active ? after_lost : before_lost[tile];
        flight[tile] = after_flight;
        fault[tile] = after_fault;
        read_data[tile] = after_read_data;
        return ack;
      end
      if (in_reset == 1 || (in_reset == 2 && ack == AckWait)) begin
        if (ack != AckWait || data !== '0) begin
          fail($sformatf("tile %0d: ack %b data %h while the TAP side is in reset", tile, ack, data));
        end
        return ack;
      end
      judge(tile, ack, data, capture_time);
      return ack;
    endfunction

    // The answer of a capture against the model's state, which it updates
    function void judge(int tile, logic [2:0] ack, logic [31:0] data, realtime capture_time,
                        bit wait_allowed = 1'b0);
      logic result_fault;
      logic result_lost;
      logic [31:0] result_data;
      bit may_wait;
      bit must_wait;
      may_wait = wait_allowed;
      must_wait = 1'b0;
      result_fault = fault[tile];
      result_lost = lost[tile];
      result_data = read_data[tile];
      if (flight[tile].active) begin
        logic [47:0] word;
        word = flight[tile].word;
        if (!flight[tile].internal && !(flight[tile].answered &&
                                          flight[tile].answer_time <= capture_time)) begin
          must_wait = 1'b1;
        end else if (capture_time < flight[tile].answer_time + HandshakePs) begin
          may_wait = 1'b1;
        end
        if (flight[tile].answered) begin
          if (flight[tile].error) result_fault = 1'b1;
          else if (!word[46] && int'(word[45:32]) == AddrTapStatus && word[0]) begin
            result_fault = 1'b0;
            result_lost  = 1'b0;
          end
          result_data = (word[46] && !flight[tile].error && !flight[tile].across_trst) ?
              flight[tile].rdata : '0;
        end
      end

      if (ack == AckWait && (must_wait || may_wait)) begin
        if (data !== '0) fail($sformatf("tile %0d: WAIT with data %h", tile, data));
        return;
      end
      if (must_wait) begin
        fail($sformatf("tile %0d: ack %b before the access to word %h completed", tile, ack,
                       flight[tile].word[45:32]));
        return;
      end
      if (ack != ((result_fault || result_lost) ? AckFault : AckOk)) begin
        fail($sformatf("tile %0d: ack %b, expected %b (FAULT %b, lost access %b)", tile, ack,
                       (result_fault || result_lost) ? AckFault : AckOk, result_fault, result_lost));
      end
      if (data !== result_data) begin
        fail($sformatf("tile %0d: read data %h, expected %h", tile, data, result_data));
      end
      flight[tile].active = 1'b0;
      fault[tile] = result_fault;
      lost[tile] = result_lost;
      read_data[tile] = result_data;
    endfunction

    // Update-DR of the same scan. It is ignored after a WAIT capture. One
    // that falls while the TAP side is in reset or not yet ready is
    // dropped, and the next capture answers FAULT. A deferred update is
    // settled once the edge has happened.
    function void update(int tile, logic [2:0] ack, logic [CfgaccBits-1:0] word,
                         realtime update_time, bit deferred = 1'b0);
      if (ack == AckWait) return;
      if (!deferred && update_in_reset(tile, update_time)) begin
        ignored_in_reset++;
        lost[tile] = 1'b1;
        return;
      end
      if (parity_good(word)) tap_accesses++;
      flight[tile] = '{default: 0};
      flight[tile].active = 1'b1;
      flight[tile].word = word;
      flight[tile].update_time = update_time;
      flight[tile].internal = !parity_good(word) ||
          expected_target(int'(word[45:32])) == TargetGlobal;
      if (flight[tile].internal) internal_access(tile);
    endfunction

    function void settle_update(int tile, realtime update_time);
      if (!flight[tile].active || !update_in_reset(tile, update_time)) return;
      process_log();
      if (flight[tile].performed > 0 && !flight[tile].internal) begin
        fail($sformatf("tile %0d: Update-DR in the TAP side's reset was performed", tile));
      end
      if (flight[tile].internal && !flight[tile].word[46] &&
          int'(flight[tile].word[45:32]) == AddrScratch) begin
        scratch[tile] = '0;
      end
      flight[tile].active = 1'b0;
      lost[tile] = 1'b1;
      ignored_in_reset++;
    endfunction
  endclass

endpackage
