// lny_cfg through APB: global block, fan-out, errors, time-out, log, irq, reset

module tb_cfg_apb;

  import lny_pkg::*;
  import cfg_apb_pkg::*;

  localparam int EventCount = MeshPorts + 2 * PortCount + 1;
  localparam int CycleLimit = 400000;
  localparam int TransferLimit = 200;
  localparam int LogEntries = 16;
  localparam int IrqBits = 6;
  localparam logic [31:0] ExpectedIdCode = (DataBits == 256) ? 32'h2000_1001 : 32'h2000_2001;

  // Global block word offsets
  localparam int AddrIdCode = 'h00;
  localparam int AddrTileXy = 'h01;
  localparam int AddrMeshMax = 'h02;
  localparam int AddrScratch = 'h03;
  localparam int AddrIrqStatus = 'h04;
  localparam int AddrIrqEnable = 'h05;
  localparam int AddrBusTimeouts = 'h06;
  localparam int AddrLogStatus = 'h08;
  localparam int AddrLogClear = 'h09;
  localparam int AddrTapStatus = 'h0A;
  localparam int AddrLogWindow = 'h40;

  localparam int RepeatLimit = 127;

  typedef struct {
    logic        valid;
    logic [7:0]  sequence_number;
    int          repeats;
    logic [31:0] stamp;
    log_event_t  event_value;
  } log_entry_t;

  logic                        clk;
  logic                        rst_n;
  apb_req_t                    apb_req;
  apb_rsp_t                    apb_rsp;
  reg_req_t   [RegTargets-1:0] target_req;
  reg_rsp_t   [RegTargets-1:0] target_rsp;
  log_event_t [EventCount-1:0] events;
  tile_xy_t                    tile_xy;
  tile_xy_t                    mesh_max;
  logic       [          63:0] time_value;
  logic                        irq;

  int                          accesses          [RegTargets];
  int                          abandoned         [RegTargets];
  int                          target_errors_seen[RegTargets];
  reg_req_t                    last_req          [RegTargets];

  // Reference state
  logic       [          31:0] external_model    [int];
  logic       [          31:0] scratch_model;
  logic       [   IrqBits-1:0] irq_status_model;
  logic       [   IrqBits-1:0] irq_enable_model;
  int                          timeouts_model;
  log_entry_t                  log_model         [LogEntries];
  int                          log_next_slot;
  int                          log_entries;
  int                          log_lost;
  logic       [           7:0] log_sequence;
  logic                        log_last_valid;
  logic                        log_revive;
  event_reason_e               log_last_reason;
  port_e                       log_last_port;
  log_event_t [EventCount-1:0] held_events;
  logic       [          31:0] held_stamp;
  int                          repeats_seen;
  int                          revives_seen;

  int                          errors;
  int                          seed;
  int                          cycles;
  int                          transfers;
  int                          event_percent;
  logic                        events_on;
  logic                        strict;
  int                          timeouts_seen;
  int                          logged_seen;
  int                          wraps_seen;
  int                          coincidences;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lny_cfg #(
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .EventCount(EventCount)
  ) u_cfg (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tile_xy_i   (tile_xy),
      .mesh_max_i  (mesh_max),
      .time_i      (time_value[31:0]),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .target_req_o(target_req),
      .target_rsp_i(target_rsp),
      .event_i     (events),
      .flit_valid_i('0),
      .flit_vc_i   ('0),
      .tck_i       (1'b0),
      .tms_i       (1'b1),
      .tdi_i       (1'b0),
      .trst_ni     (1'b0),
      .tdo_o       (),
      .irq_o       (irq)
  );

  for (genvar target = 0; target < RegTargets; target++) begin : g_target
    reg_target_model #(
        .Index(target)
    ) u_target (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .req_i      (target_req[target]),
        .rsp_o      (target_rsp[target]),
        .accesses_o (accesses[target]),
        .abandoned_o(abandoned[target]),
        .errors_o   (target_errors_seen[target]),
        .last_o     (last_req[target])
    );
  end

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  // Nothing moves while reset is asserted
  always @(posedge clk) begin
    if (!rst_n) begin
      if (apb_rsp.pready) fail("PREADY during reset");
      for (int target = 0; target < RegTargets; target++) begin
        if (target_req[target].valid) fail($sformatf("target %0d valid during reset", target));
      end
      if (irq) fail("interrupt during reset");
    end
  end

  function automatic log_event_t random_event(logic valid);
    log_event_t value;
    value = log_event_t'({$urandom(), $urandom()});
    value.valid = valid;
    value.reason = event_reason_e'($urandom_range(12, 1));
    value.port = port_e'($urandom_range(4));
    return value;
  endfunction

  // Event source and log model. The model takes each event with the low
  // bits of the time in the cycle the event is presented. It enters the
  // events of cycle n - 1 at the edge that ends cycle n, after applying a
  // LOG_CLEAR whose first valid cycle is n, because such a clear keeps the
  // events of cycle n - 1 and later. The time steps by one and jumps now
  // and then, as a load by a sync would make it.
  always @(posedge clk) begin
    if ($urandom_range(499) == 0) time_value <= {$urandom(), $urandom()};
    else time_value <= time_value + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_events = '0;
      events <= '0;
    end else begin
      if (log_clear_seen()) clear_log_model();
      for (int index = 0; index < EventCount; index++) begin
        if (held_events[index].valid) log_event(held_events[index], held_stamp);
      end
      if (log_revive) log_last_valid = 1'b0;
      log_revive = 1'b0;
      held_events = events;
      held_stamp  = time_value[31:0];
      events <= '0;
      if (events_on) begin
        for (int index = 0; index < EventCount; index++) begin
          events[index] <= random_event($urandom_range(99) < event_percent);
        end
      end
    end
  end

  // First valid cycle of a LOG_CLEAR write of 1 at the global block
  function automatic logic log_clear_seen();
    return u_cfg.global_req.valid && !u_cfg.global_rsp.ready && u_cfg.global_req.write &&
        u_cfg.global_req.addr == reg_addr_t'(AddrLogClear) && u_cfg.global_req.wdata[0];
  endfunction

  // A clear keeps the events of its own edge. If the first of them repeats
  // the newest entry removed, it takes that entry's slot and number back.
  function automatic void clear_log_model();
    log_entries = 0;
    log_lost = 0;
    log_revive = log_last_valid;
    for (int slot = 0; slot < LogEntries; slot++) log_model[slot].valid = 1'b0;
  endfunction

  // An event of the same reason and port as the one logged just before it
  // counts in that entry instead of taking a slot
  function automatic void log_event(log_event_t value, logic [31:0] stamp);
    if (log_last_valid && value.reason == log_last_reason && value.port == log_last_port) begin
      int newest = (log_next_slot + LogEntries - 1) % LogEntries;
      if (log_revive) begin
        log_model[newest] = '{
            valid: 1'b1,
            sequence_number: log_sequence - 1'b1,
            repeats: 0,
            stamp: stamp,
            event_value: value
        };
        log_entries++;
        log_revive = 1'b0;
        revives_seen++;
      end else if (log_model[newest].repeats < RepeatLimit) begin
        log_model[newest].repeats++;
      end
      repeats_seen++;
    end else begin
      log_revive = 1'b0;
      log_model[log_next_slot] = '{
          valid: 1'b1,
          sequence_number: log_sequence,
          repeats: 0,
          stamp: stamp,
          event_value: value
      };
      log_next_slot = (log_next_slot + 1) % LogEntries;
      log_sequence++;
      if (log_entries == LogEntries) begin
        log_lost = (log_lost == 'hFFFF) ? log_lost : log_lost + 1;
      end else begin
        log_entries++;
      end
      log_last_valid  = 1'b1;
      log_last_reason = value.reason;
      log_last_port   = value.port;
    end
    irq_status_model[4] = 1'b1;
    if (value.reason == EVENT_LINK_DOWN && value.port != PORT_L) begin
      irq_status_model[int'(value.port)] = 1'b1;
    end
    logged_seen++;
  endfunction

  function automatic void reset_model();
    scratch_model = '0;
    irq_status_model = '0;
    irq_enable_model = '0;
    timeouts_model = 0;
    log_next_slot = 0;
    log_entries = 0;
    log_lost = 0;
    log_sequence = '0;
    log_last_valid = 1'b0;
    log_revive = 1'b0;
    for (int slot = 0; slot < LogEntries; slot++) log_model[slot].valid = 1'b0;
  endfunction

  // APB manager. A reset ends the transfer at once.
  task automatic apb_transfer(input logic write, input int addr, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output logic error, output int wait_cycles, output logic aborted);
    aborted = 1'b0;
    wait_cycles = 0;
    rdata = '0;
    error = 1'b0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = ApbAddrBits'(addr * 4 + $urandom_range(3) * 0);
    apb_req.pwrite = write;
    apb_req.pwdata = write ? wdata : 32'($urandom());
    apb_req.pstrb = write ? strobe : 4'h0;
    apb_req.pprot = 3'($urandom());
    @(posedge clk);
    #1 apb_req.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (apb_rsp.pready) begin
        rdata = apb_rsp.prdata;
        error = apb_rsp.pslverr;
        break;
      end
      wait_cycles++;
      if (wait_cycles > TransferLimit) begin
        fail($sformatf("no PREADY for word %h after %0d cycles", addr, wait_cycles));
        aborted = 1'b1;
        break;
      end
    end
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    transfers++;
  endtask

  // Expected outcome of one access from the register map and the models
  task automatic access_and_check(input logic write, input int addr, input logic [31:0] wdata,
                                  input logic [3:0] strobe);
    logic [31:0] rdata;
    logic        error;
    int          wait_cycles;
    logic        aborted;
    int          target;
    logic        expect_error;
    logic [31:0] expect_data;
    logic        check_data;
    int          accesses_before [RegTargets];
    int          abandoned_before[RegTargets];
    int          expect_access;
    int          expect_abandon;

    for (int index = 0; index < RegTargets; index++) begin
      accesses_before[index]  = accesses[index];
      abandoned_before[index] = abandoned[index];
    end

    target = expected_target(addr);
    expect_error = 1'b0;
    expect_data = '0;
    check_data = !write;
    expect_access = -1;
    expect_abandon = -1;

    if (write && strobe != 4'hF) begin
      expect_error = 1'b1;
    end else if (target == TargetNone) begin
      expect_error = 1'b1;
    end else if (target == TargetGlobal) begin
      global_expect(write, addr, wdata, expect_error, expect_data, check_data);
    end else if (target == TargetCount) begin
      // Counter values follow the random events and are checked by the
      // cfg_count testbench. Here only the decode is checked.
      expect_error = !counter_mapped(addr);
      check_data   = 1'b0;
    end else if (expect_timeout(addr)) begin
      expect_error   = 1'b1;
      expect_abandon = target;
    end else begin
      expect_access = target;
      expect_error  = target_errors(addr);
      expect_data   = external_model.exists(addr) ? external_model[addr] : target_default(addr);
    end

    apb_transfer(write, addr, wdata, strobe, rdata, error, wait_cycles, aborted);
    if (aborted) return;

    if (error !== expect_error) begin
      fail(
          $sformatf(
          "%s word %h: PSLVERR %b, expected %b", write ? "write" : "read", addr, error, expect_error
          ));
    end
    if (!write && !expect_error && check_data && rdata !== expect_data) begin
      fail($sformatf("read word %h: %h, expected %h", addr, rdata, expect_data));
    end

    // The access reached exactly the expected target, with its fields
    for (int index = 0; index < RegTargets; index++) begin
      int seen;
      int dropped;
      seen = accesses[index] - accesses_before[index];
      dropped = abandoned[index] - abandoned_before[index];
      if (seen != ((index == expect_access) ? 1 : 0) ||
          dropped != ((index == expect_abandon) ? 1 : 0)) begin
        fail($sformatf(
             "word %h: target %0d saw %0d accesses and %0d time-outs", addr, index, seen, dropped));
      end
      if (index == expect_access && seen == 1 &&
          (last_req[index].addr != reg_addr_t'(addr) || last_req[index].write != write ||
           (write && last_req[index].wdata != wdata))) begin
        fail($sformatf("word %h: target %0d got the wrong fields", addr, index));
      end
    end

    // Time-out length
    if (expect_abandon >= 0) begin
      timeouts_model++;
      timeouts_seen++;
      irq_status_model[5] = 1'b1;
      if (wait_cycles < 64 || wait_cycles > 64 + 8) begin
        fail($sformatf("time-out after %0d cycles", wait_cycles));
      end
    end

    if (write && !expect_error && expect_access >= 0) external_model[addr] = wdata;
  endtask

  // Global block: expected answer and model update for one access
  task automatic global_expect(input logic write, input int addr, input logic [31:0] wdata,
                               output logic expect_error, output logic [31:0] expect_data,
                               inout logic check_data);
    expect_error = 1'b0;
    expect_data  = '0;
    if (addr >= AddrLogWindow && addr < AddrLogWindow + 4 * LogEntries) begin
      int slot;
      int field;
      slot = (addr - AddrLogWindow) / 4;
      field = (addr - AddrLogWindow) % 4;
      expect_error = write;
      expect_data = log_word(slot, field);
      check_data = strict;
      return;
    end
    case (addr)
      AddrIdCode: begin
        expect_error = write;
        expect_data  = ExpectedIdCode;
      end
      AddrTileXy: begin
        expect_error = write;
        expect_data  = {16'h0, 8'(tile_xy.y), 8'(tile_xy.x)};
      end
      AddrMeshMax: begin
        expect_error = write;
        expect_data  = {16'h0, 8'(mesh_max.y), 8'(mesh_max.x)};
      end
      AddrScratch: begin
        expect_data = scratch_model;
        if (write) scratch_model = wdata;
      end
      AddrIrqStatus: begin
        expect_data = 32'(irq_status_model);
        check_data  = strict;
        if (write) irq_status_model &= ~wdata[IrqBits-1:0];
      end
      AddrIrqEnable: begin
        expect_data = 32'(irq_enable_model);
        if (write) irq_enable_model = wdata[IrqBits-1:0];
      end
      AddrBusTimeouts: begin
        expect_error = write;
        expect_data  = 32'(timeouts_model);
      end
      AddrLogStatus: begin
        expect_error = write;
        expect_data  = {16'(log_lost), 4'h0, 4'(log_next_slot), 3'h0, 5'(log_entries)};
        check_data   = strict;
      end
      AddrTapStatus: begin
        // The TAP is held in reset and never faults here
        expect_data = '0;
      end
      AddrLogClear: begin
        // The event model applies the clear at the cycle the block sees it
        expect_data = '0;
      end
      default: expect_error = 1'b1;
    endcase
  endtask

  function automatic logic [31:0] log_word(int slot, int field);
    log_entry_t entry;
    logic [63:0] head;
    entry = log_model[slot];
    if (!entry.valid) return '0;
    head = 64'(entry.event_value.head);
    case (field)
      0: return entry.stamp;
      1:
      return {
        1'b1,
        7'(entry.repeats),
        entry.sequence_number,
        5'h0,
        entry.event_value.vc,
        1'b0,
        entry.event_value.port,
        entry.event_value.reason
      };
      2: return head[31:0];
      default: return head[63:32];
    endcase
  endfunction

  // Random access somewhere in the map, boundaries included
  function automatic int random_address();
    int boundaries[$] = '{
        'h0000,
        'h00FF,
        'h0100,
        'h013F,
        'h0140,
        'h01FF,
        'h0200,
        'h02FF,
        'h0300,
        'h03FF,
        'h0400,
        'h07FF,
        'h0800,
        'h0FFF,
        'h1000,
        'h1FFF,
        'h2000,
        'h3FFF,
        'h013D,
        'h017C
    };
    case ($urandom_range(
        9
    ))
      0: return boundaries[$urandom_range(boundaries.size()-1)];
      1, 2, 3: return $urandom_range('h0F);
      4: return $urandom_range('hFF);
      5: return 'h0100 + $urandom_range('hFF);
      6: return 'h0200 + $urandom_range('h5FF);
      7: return 'h0800 + $urandom_range('h7FF);
      default: return $urandom_range('h1000, 'h3FFF);
    endcase
  endfunction

  // Avoids hanging targets most of the time to keep the run short
  task automatic random_access(logic allow_irq_writes);
    int          addr;
    logic        write;
    logic [ 3:0] strobe;
    logic [31:0] wdata;
    addr = random_address();
    if (expect_timeout(addr) && $urandom_range(3) != 0) addr = addr ^ 1;
    write  = 1'($urandom_range(1));
    wdata  = $urandom();
    strobe = ($urandom_range(9) == 0) ? 4'($urandom()) : 4'hF;
    if (!allow_irq_writes && write && (addr == AddrIrqStatus || addr == AddrLogClear)) write = 1'b0;
    access_and_check(write, addr, wdata, strobe);
    repeat ($urandom_range(3) == 0 ? $urandom_range(4) : 0) @(posedge clk);
    #1;
  endtask

  // Whole log and status against the model, with no events in flight
  task automatic check_log_and_irq();
    strict = 1'b1;
    access_and_check(1'b0, AddrLogStatus, '0, 4'h0);
    for (int addr = AddrLogWindow; addr < AddrLogWindow + 4 * LogEntries; addr++) begin
      access_and_check(1'b0, addr, '0, 4'h0);
    end
    access_and_check(1'b0, AddrIrqStatus, '0, 4'h0);
    access_and_check(1'b0, AddrBusTimeouts, '0, 4'h0);
    if (irq !== |(irq_status_model & irq_enable_model)) begin
      fail($sformatf("irq %b, status %b enable %b", irq, irq_status_model, irq_enable_model));
    end
  endtask

  // Every input reports an event, in each of a run of cycles. Neighbouring
  // inputs differ in reason, so none of these events is a repeat.
  task automatic present_all(int count);
    repeat (count) begin
      @(posedge clk);
      #1;
      for (int index = 0; index < EventCount; index++) begin
        events[index] = random_event(1'b1);
        events[index].reason = event_reason_e'(1 + index % 12);
      end
    end
    @(posedge clk);
    #1;
  endtask

  task automatic quiesce();
    events_on = 1'b0;
    repeat (4) @(posedge clk);
    #1;
  endtask

  task automatic apply_reset(int cycles_low);
    rst_n   = 1'b0;
    apb_req = '0;
    repeat (cycles_low) @(posedge clk);
    #3 rst_n = 1'b1;
    reset_model();
  endtask

  initial begin
    logic [31:0] rdata;
    logic        error;
    int          wait_cycles;
    logic        aborted;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles = 0;
    errors = 0;
    transfers = 0;
    timeouts_seen = 0;
    logged_seen = 0;
    wraps_seen = 0;
    coincidences = 0;
    repeats_seen = 0;
    revives_seen = 0;
    time_value = {$urandom(), $urandom()};
    events_on = 1'b0;
    event_percent = 0;
    strict = 1'b1;
    apb_req = '0;
    tile_xy = tile_xy_t'($urandom());
    mesh_max = tile_xy_t'($urandom());
    reset_model();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // An access in the first cycle after reset
    #3 rst_n = 1'b1;
    access_and_check(1'b0, AddrIdCode, '0, 4'h0);

    // Every global register, then the fixed cases
    for (int addr = 0; addr < 'h10; addr++) access_and_check(1'b0, addr, '0, 4'h0);
    access_and_check(1'b1, AddrScratch, 32'hDEAD_BEEF, 4'hF);
    access_and_check(1'b0, AddrScratch, '0, 4'h0);
    access_and_check(1'b1, AddrScratch, 32'h1234_5678, 4'h7);
    access_and_check(1'b0, AddrScratch, '0, 4'h0);
    access_and_check(1'b1, AddrIdCode, 32'h0, 4'hF);
    access_and_check(1'b1, AddrLogWindow + 1, 32'h0, 4'hF);
    access_and_check(1'b1, 'h0101, 32'h0BAD_CAFE, 4'h3);
    access_and_check(1'b0, 'h0101, '0, 4'h0);
    access_and_check(1'b0, 'h0800, '0, 4'h0);
    access_and_check(1'b1, 'h0FFF, 32'h1, 4'hF);
    access_and_check(1'b0, 'h0100 + 'h3D, '0, 4'h0);
    access_and_check(1'b1, 'h0300 + 'h3C, 32'h77, 4'hF);
    access_and_check(1'b0, 'h2000 + 'h3F, '0, 4'h0);
    access_and_check(1'b0, 'h0200 + 'h0E, '0, 4'h0);

    // Random register traffic
    for (int count = 0; count < 3000; count++) random_access(1'b1);
    check_log_and_irq();

    // Interrupt enable and write-one-to-clear
    access_and_check(1'b1, AddrIrqEnable, 32'hFFFF_FFFF, 4'hF);
    check_log_and_irq();
    access_and_check(1'b1, AddrIrqStatus, 32'h0000_0020, 4'hF);
    check_log_and_irq();

    // Event bursts of rising density, each checked once quiet
    for (int burst = 0; burst < 12; burst++) begin
      event_percent = (burst < 4) ? 2 : (burst < 8) ? 15 : 60;
      events_on = 1'b1;
      repeat ($urandom_range(40, 2)) @(posedge clk);
      quiesce();
      if (log_lost > 0) wraps_seen++;
      check_log_and_irq();
      if (burst % 3 == 2) begin
        access_and_check(1'b1, AddrIrqStatus, 32'($urandom()), 4'hF);
        access_and_check(1'b1, AddrIrqEnable, 32'($urandom()), 4'hF);
        check_log_and_irq();
      end
      if (burst % 4 == 3) begin
        access_and_check(1'b1, AddrLogClear, 32'h1, 4'hF);
        check_log_and_irq();
      end
    end

    // Every input in one cycle, in order, then two such cycles against a
    // ring that holds only 16, and a clear while all inputs keep reporting
    access_and_check(1'b1, AddrLogClear, 32'h1, 4'hF);
    present_all(1);
    quiesce();
    if (log_entries != EventCount) fail("one cycle of every input was not logged whole");
    check_log_and_irq();
    present_all(2);
    quiesce();
    if (log_lost != 2 * EventCount + EventCount - LogEntries) begin
      fail($sformatf("lost count %0d after three full cycles", log_lost));
    end
    check_log_and_irq();
    for (int trial = 0; trial < 4; trial++) begin
      event_percent = 100;
      events_on = 1'b1;
      fork
        access_and_check(1'b1, AddrLogClear, 32'h1, 4'hF);
        repeat ($urandom_range(12, 1)) @(posedge clk);
      join
      repeat (trial) @(posedge clk);
      quiesce();
      check_log_and_irq();
    end

    // The lost count stops at 0xFFFF
    event_percent = 100;
    events_on = 1'b1;
    repeat (2 * 'hFFFF / EventCount + 8) @(posedge clk);
    quiesce();
    if (log_lost != 'hFFFF) fail($sformatf("lost count %0d, not saturated", log_lost));
    check_log_and_irq();
    access_and_check(1'b1, AddrLogClear, 32'h1, 4'hF);
    check_log_and_irq();

    // A flood of one reason and port from one input counts in place, its
    // repeat count stopping at 127, while another input's event now and
    // then starts a new entry. Nothing is lost.
    access_and_check(1'b1, AddrLogClear, 32'h1, 4'hF);
    quiesce();
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(posedge clk);
      #1;
      events[1] = random_event(1'b1);
      events[1].reason = EVENT_DEMOTION;
      events[1].port = PORT_E;
      if (cycle % 150 == 149) begin
        events[4] = random_event(1'b1);
        events[4].reason = EVENT_LINK_DOWN;
      end else begin
        events[4] = '0;
      end
    end
    @(posedge clk);
    #1;
    events = '0;
    quiesce();
    if (log_entries != 5 || log_lost != 0) begin
      fail($sformatf("flood of one event: %0d entries, %0d lost", log_entries, log_lost));
    end
    check_log_and_irq();

    // A clear in the middle of a flood: the flood's entry is removed and
    // its next event takes the slot back
    for (int trial = 0; trial < 3; trial++) begin
      fork
        begin
          for (int cycle = 0; cycle < 60; cycle++) begin
            @(posedge clk);
            #1;
            events[1] = random_event(1'b1);
            events[1].reason = EVENT_DEMOTION;
            events[1].port = PORT_S;
          end
          @(posedge clk);
          #1;
          events = '0;
        end
        begin
          repeat (20 + trial) @(posedge clk);
          access_and_check(1'b1, AddrLogClear, 32'h1, 4'hF);
        end
      join
      quiesce();
      check_log_and_irq();
    end

    // A set meeting a write-one-to-clear in one cycle must win. The sweep
    // moves one link-down event across the clear, and the unit's own strobes
    // only tell us which trial met the clear in the same cycle.
    for (int offset = 0; offset < 12; offset++) begin
      int   set_cycle;
      int   clear_cycle;
      logic expect_set;
      access_and_check(1'b1, AddrIrqStatus, 32'h3F, 4'hF);
      set_cycle   = -1;
      clear_cycle = -1;
      fork
        access_and_check(1'b1, AddrIrqStatus, 32'h01, 4'hF);
        begin
          repeat (offset) @(posedge clk);
          #1 events[0] = '{valid: 1'b1, reason: EVENT_LINK_DOWN, port: PORT_N, default: '0};
          @(posedge clk);
          #1 events[0] = '0;
        end
        begin
          repeat (20) begin
            @(posedge clk);
            if (u_cfg.u_global.irq_set[0]) set_cycle = cycles;
            if (u_cfg.u_global.irq_clear[0]) clear_cycle = cycles;
          end
        end
      join
      expect_set = (set_cycle >= clear_cycle);
      if (set_cycle == clear_cycle) coincidences++;
      if (!expect_set) irq_status_model[0] = 1'b0;
      check_log_and_irq();
    end
    if (coincidences == 0) fail("no set met a clear in the same cycle");

    // Register traffic while events arrive, checked once quiet
    strict = 1'b0;
    event_percent = 3;
    events_on = 1'b1;
    for (int count = 0; count < 1000; count++) random_access(1'b0);
    quiesce();
    check_log_and_irq();

    // Reset during accesses to a slow, a hanging and the global target
    for (int trial = 0; trial < 6; trial++) begin
      int addr;
      case (trial % 3)
        0: addr = 'h0300 + 'h3D;
        1: addr = 'h0100 + 'h3F;
        default: addr = AddrScratch;
      endcase
      fork
        apb_transfer(1'b1, addr, 32'hFEED_0000 + trial, 4'hF, rdata, error, wait_cycles, aborted);
        begin
          repeat ($urandom_range(trial % 3 == 2 ? 1 : 40, 1)) @(posedge clk);
          repeat ($urandom_range(8, 2)) #1;
          rst_n = 1'b0;
        end
      join
      if (!aborted && trial % 3 != 2) fail("transfer finished across a reset");

      // A transfer attempted in reset does nothing
      apb_req.psel   = 1'b1;
      apb_req.paddr  = ApbAddrBits'(AddrScratch * 4);
      apb_req.pwrite = 1'b1;
      apb_req.pwdata = 32'hBAD0_BAD0;
      apb_req.pstrb  = 4'hF;
      @(posedge clk);
      #1 apb_req.penable = 1'b1;
      repeat (3) @(posedge clk);
      #1 apb_req = '0;
      @(posedge clk);
      #3 rst_n = 1'b1;
      reset_model();
      if (addr != AddrScratch) external_model.delete(addr);

      // First cycle after reset
      access_and_check(1'b0, AddrScratch, '0, 4'h0);
      check_log_and_irq();
      for (int count = 0; count < 50; count++) random_access(1'b1);
    end

    repeat (10) @(posedge clk);
    if (timeouts_seen < 5) fail($sformatf("only %0d time-outs exercised", timeouts_seen));
    if (logged_seen < 50) fail($sformatf("only %0d events logged", logged_seen));
    if (wraps_seen < 1) fail("the log never wrapped");
    if (repeats_seen < 400) fail($sformatf("only %0d repeats counted in place", repeats_seen));
    if (revives_seen < 3) fail($sformatf("only %0d entries revived after a clear", revives_seen));
    for (int index = 0; index < RegTargets; index++) errors += target_errors_seen[index];
    $display("%0d transfers, %0d time-outs, %0d events, %0d of them repeats, %0d revived",
             transfers, timeouts_seen, logged_seen, repeats_seen, revives_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
