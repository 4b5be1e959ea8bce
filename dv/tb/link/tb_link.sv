// Two link endpoints on clocks of one frequency and random phase

module tb_link;

  import lny_pkg::*;
  import lny_link_pkg::FifoDepth;
  import tb_link_pkg::*;

  localparam int Period = ClockPeriodPs;

  // Link registers, word offsets inside a port's block
  localparam int RegControl     = 'h00;
  localparam int RegLatency     = 'h01;
  localparam int RegRetryLimit  = 'h02;
  localparam int RegStatus      = 'h03;
  localparam int RegRoundTrip   = 'h04;
  localparam int RegPhase       = 'h05;
  localparam int RegClockOffset = 'h06;
  localparam int RegRemap       = 'h07;
  localparam int RegCrcErrors   = 'h10;
  localparam int RegRewinds     = 'h11;
  localparam int RegRetrains    = 'h12;
  localparam int RegCrcLimit    = 'h14;
  localparam int ControlEnable    = 0;
  localparam int ControlRetrain   = 1;
  localparam int ControlClearMask = 2;
  localparam int StatusUp       = 0;
  localparam int StatusDown     = 2;
  localparam int StatusMask     = 3;
  localparam int StatusKeep     = 11;
  localparam int LatencyReset   = 8;

  // Shortest keep retrain: 64 pattern messages, 8 cycles of DONE and 32 idle words
  localparam int KeepRetrainCycles = 104;

  // Longest stay in one training step
  localparam int StepTimeout = 1024;

  // A training from PATTERN on healthy wires: 64 pattern messages, the map,
  // up to three probes of at most 29 cycles, the phase codes, eight cycles of
  // DONE, 32 idle words and the reload, with a one-way path of up to 14
  // cycles before each step's ready is seen. That is under 300 cycles, and
  // we allow 500.
  localparam int TrainingBound = 500;

  // After a repair a side may still sit in a step it began on bad wires and
  // restart only at the step time-out. Then at most two trainings follow:
  // one that a late restart of the neighbour cuts short, and one that
  // completes.
  localparam int RepairBound = StepTimeout + 2 * TrainingBound;

  localparam port_e PortOf[2] = '{PORT_E, PORT_W};

  // Clocks, resets and wires
  logic                 clk           [2];
  logic                 rst_n         [2];
  logic                 present       [2];
  real                  next_rise     [2];
  longint               rises         [2];
  real                  last_rise     [2];
  logic [PhaseBits-1:0] phase_code    [2];
  link_wires_t          tx_wires      [2];
  logic                 tx_clk        [2];
  link_wires_t          rx_wires      [2];
  logic                 rx_clk        [2];
  logic                 rx_early_valid[2];
  flit_t                rx_early_flit [2];
  logic                 pad_zero      [2];
  logic                 sync_tx_valid [2];
  sync_msg_t            sync_tx_msg   [2];
  logic                 sync_tx_ready [2];
  logic                 sync_rx_valid [2];
  sync_msg_t            sync_rx_msg   [2];
  logic [1:0]           pad_adjust    [2];
  logic signed [15:0]   clock_offset  [2];
  logic [7:0]           round_trip    [2];
  pad_step_t            pad_step      [2];
  logic [4:0]           trained_latency[2];
  logic                 trained       [2];
  reg_req_t             reg_req       [2];
  reg_rsp_t             reg_rsp       [2];

  tb_link_port_if port_a (.clk(clk[0]));
  tb_link_port_if port_b (.clk(clk[1]));

  assign port_a.rst_n = rst_n[0];
  assign port_b.rst_n = rst_n[1];

  // Endpoints
  lny_link #(
      .PORT(PORT_E)
  ) u_link_a (
      .clk_i             (clk[0]),
      .rst_ni            (rst_n[0]),
      .present_i         (present[0]),
      .tx_wires_o        (tx_wires[0]),
      .tx_clk_o          (tx_clk[0]),
      .rx_wires_i        (rx_wires[0]),
      .rx_clk_i          (rx_clk[0]),
      .phase_i           (phase_code[0]),
      .tx_valid_i        (port_a.tx_valid),
      .tx_flit_i         (port_a.tx_flit),
      .tx_ready_o        (port_a.tx_ready),
      .credit_i          (port_a.credit_in),
      .credit_o          (port_a.credit_out),
      .rx_valid_o        (port_a.rx_valid),
      .rx_flit_o         (port_a.rx_flit),
      .rx_early_valid_o  (rx_early_valid[0]),
      .rx_early_flit_o   (rx_early_flit[0]),
      .occupancy_i       (port_a.occupancy),
      .reload_o          (port_a.reload),
      .reload_occupancy_o(port_a.reload_occupancy),
      .link_up_o         (port_a.link_up),
      .masked_o          (port_a.masked),
      .sync_tx_valid_i   (sync_tx_valid[0]),
      .sync_tx_msg_i     (sync_tx_msg[0]),
      .sync_tx_ready_o   (sync_tx_ready[0]),
      .sync_rx_valid_o   (sync_rx_valid[0]),
      .sync_rx_msg_o     (sync_rx_msg[0]),
      .pad_adjust_i      (pad_adjust[0]),
      .clock_offset_o    (clock_offset[0]),
      .round_trip_o      (round_trip[0]),
      .pad_step_o        (pad_step[0]),
      .latency_o         (trained_latency[0]),
      .trained_o         (trained[0]),
      .reg_req_i         (reg_req[0]),
      .reg_rsp_o         (reg_rsp[0]),
      .event_o           (port_a.link_event)
  );

  lny_link #(
      .PORT(PORT_W)
  ) u_link_b (
      .clk_i             (clk[1]),
      .rst_ni            (rst_n[1]),
      .present_i         (present[1]),
      .tx_wires_o        (tx_wires[1]),
      .tx_clk_o          (tx_clk[1]),
      .rx_wires_i        (rx_wires[1]),
      .rx_clk_i          (rx_clk[1]),
      .phase_i           (phase_code[1]),
      .tx_valid_i        (port_b.tx_valid),
      .tx_flit_i         (port_b.tx_flit),
      .tx_ready_o        (port_b.tx_ready),
      .credit_i          (port_b.credit_in),
      .credit_o          (port_b.credit_out),
      .rx_valid_o        (port_b.rx_valid),
      .rx_flit_o         (port_b.rx_flit),
      .rx_early_valid_o  (rx_early_valid[1]),
      .rx_early_flit_o   (rx_early_flit[1]),
      .occupancy_i       (port_b.occupancy),
      .reload_o          (port_b.reload),
      .reload_occupancy_o(port_b.reload_occupancy),
      .link_up_o         (port_b.link_up),
      .masked_o          (port_b.masked),
      .sync_tx_valid_i   (sync_tx_valid[1]),
      .sync_tx_msg_i     (sync_tx_msg[1]),
      .sync_tx_ready_o   (sync_tx_ready[1]),
      .sync_rx_valid_o   (sync_rx_valid[1]),
      .sync_rx_msg_o     (sync_rx_msg[1]),
      .pad_adjust_i      (pad_adjust[1]),
      .clock_offset_o    (clock_offset[1]),
      .round_trip_o      (round_trip[1]),
      .pad_step_o        (pad_step[1]),
      .latency_o         (trained_latency[1]),
      .trained_o         (trained[1]),
      .reg_req_i         (reg_req[1]),
      .reg_rsp_o         (reg_rsp[1]),
      .event_o           (port_b.link_event)
  );

  // Testbench objects, index 0 for A and 1 for B. Direction d is sent by side d.
  tb_link_clock      clock;
  tb_link_wire       wire_into [2];
  tb_link_scoreboard board;
  tb_link_reference  direction [2];
  tb_link_source     source    [2];
  tb_link_sink       sink      [2];

  bit     started;
  bit     verbose;
  bit     expect_clean;
  string  test_name;
  int     seed;
  int     latency;
  longint cycle_limit;
  int     event_count [2][16];
  int     event_since_reset [2][16];
  bit     was_up      [2];
  int     settled     [2];
  bit     training_open;
  bit     sync_request [2];
  int     pad_request  [2];
  bit     pad_in_gap   [2];
  longint last_sync_rx [2];
  bit     kill_on_tail;
  int     kill_vc;
  int     kill_count;
  bit     prev_early_valid [2];
  flit_t  prev_early_flit  [2];
  bit     prev_pad_zero    [2];
  bit     up_fell_once     [2];
  longint keep_ready_from  [2];
  longint keep_ready_until [2];
  int     code_error       [2];
  bit     mask_before      [2];
  bit     up_before        [2];
  longint clear_request    [2];
  bit     down_since_clear [2];
  bit     down_event_before[2];

  // Link events by side, reason and link state
  covergroup link_cover with function sample (int side, event_reason_e reason, bit up);
    side_point: coverpoint side {bins side[] = {[0 : 1]};}
    reason_point: coverpoint reason {
      bins link_down = {EVENT_LINK_DOWN};
      bins retrain = {EVENT_RETRAIN};
      bins crc_error = {EVENT_CRC_ERROR};
      bins rewind = {EVENT_REWIND};
      bins train_fail = {EVENT_TRAIN_FAIL};
    }
    up_point: coverpoint up;
    side_reason: cross side_point, reason_point;
    reason_up: cross reason_point, up_point;
  endgroup

  link_cover link_points = new();

  // Clock generators
  for (genvar s = 0; s < 2; s++) begin : g_clock
    initial begin
      int half;
      clk[s]   = 1'b0;
      rises[s] = 0;
      wait (started);
      next_rise[s] = $realtime + clock.first_edge(s);
      #(clock.first_edge(s));
      forever begin
        clk[s] = 1'b1;
        rises[s]++;
        last_rise[s] = $realtime;
        half = clock.next_half(s);
        #(half);
        clk[s] = 1'b0;
        half = clock.next_half(s);
        next_rise[s] = $realtime + half;
        #(half);
      end
    end

    // PHY phase code, changing away from the sampling edge
    always @(negedge clk[s]) begin
      if (started) phase_code[s] <= clock.code(s) + PhaseBits'(code_error[s]);
    end

    // The model's code must match the edges the wires really deliver
    always @(posedge rx_clk[s]) begin
      if (started && mon_link_up[s] && !clock.drifting()) begin
        real d;
        int  measured;
        d        = $realtime - last_rise[s];
        measured = int'($floor(64.0 * d / Period));
        if (measured != int'(clock.code(s)) && measured != 64 && d > 1.0 && d < Period - 1.0) begin
          board.fail($sformatf("testbench: side %0d phase code %0d, the edges give %0d", s, clock.code(s), measured));
        end
      end
    end
  end

  // Wires into side s: data flight plus one picosecond of hold, clock flight alone
  for (genvar s = 0; s < 2; s++) begin : g_wire
    initial begin
      rx_wires[s] = '0;
      wait (started);
      forever begin
        @(posedge clk[1-s]);
        #1;
        begin
          automatic link_wires_t word = tx_wires[1-s] ^ wire_into[s].flip_mask();
          automatic int delay = clock.flight[s];
          fork
            begin
              #(delay);
              rx_wires[s] = wire_into[s].apply(word);
            end
          join_none
        end
      end
    end

    initial begin
      rx_clk[s] = 1'b0;
      wait (started);
      forever begin
        @(tx_clk[1-s]);
        begin
          automatic logic level = tx_clk[1-s];
          automatic int delay = clock.flight[s];
          fork
            begin
              #(delay);
              rx_clk[s] = level;
            end
          join_none
        end
      end
    end
  end

  // Crossing read distance: from the write of the entry that a read takes to
  // the edge that registers the read. The specification puts it above 37/64
  // and at most 169/64 cycle until a drift retrain, with an exact phase code
  // and drift under one code step a cycle. Clock trees are ideal here. It is
  // checked while the link is up, because a clock move under reset leaves
  // edges with the old phase in flight, and a training that starts then can
  // see a code that the edges do not match yet.
  real crossing_written [2][FifoDepth];
  real crossing_shortest[2];
  real crossing_longest [2];

  always @(posedge u_link_a.u_meso.write_clock) begin
    crossing_written[0][u_link_a.u_meso.write_pointer_q] = $realtime;
  end

  always @(posedge u_link_b.u_meso.write_clock) begin
    crossing_written[1][u_link_b.u_meso.write_pointer_q] = $realtime;
  end

  // Pad length in force, which sets how exact the early valid is
  assign pad_zero[0] = (u_link_a.u_meso.pad_length_o == '0);
  assign pad_zero[1] = (u_link_b.u_meso.pad_length_o == '0);

  always @(posedge clk[0]) check_crossing(0, u_link_a.u_meso.read_select_q, port_a.link_up);

  always @(posedge clk[1]) check_crossing(1, u_link_b.u_meso.read_select_q, port_b.link_up);

  function automatic void check_crossing(int s, logic [FifoDepth-1:0] select, logic up);
    if (!started || !rst_n[s] || !up || code_error[s] != 0) return;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      if (select[entry] && crossing_written[s][entry] > 0.0) begin
        real steps;
        steps = 64.0 * ($realtime - crossing_written[s][entry]) / Period;
        if (steps < crossing_shortest[s]) crossing_shortest[s] = steps;
        if (steps > crossing_longest[s]) crossing_longest[s] = steps;
        if (steps <= 37.0 || steps > 169.0) begin
          board.fail($sformatf("side %0d: crossing read %0.2f/64 cycle after its write (%s)", s, steps, clock.describe()));
        end
      end
    end
  endfunction

  // Link killed on the word that carries a chosen tail
  always @(posedge clk[0]) begin
    if (started && kill_on_tail && rst_n[0] && port_a.tx_valid && port_a.tx_flit.tail &&
        !port_a.tx_flit.head && int'(port_a.tx_flit.vc) == kill_vc) begin
      kill_count--;
      if (kill_count == 0) begin
        #1;
        wire_into[1].kill();
        kill_on_tail = 1'b0;
        board.saw("kill with a tail in replay");
        $display("tb_link: A->B killed on the tail of a packet on VC %0d at %0t", kill_vc, $time);
      end
    end
  end

  // Per-side work in the middle of each cycle
  for (genvar s = 0; s < 2; s++) begin : g_side
    always @(negedge clk[s]) begin
      if (started) side_cycle(s);
    end
  end

  function automatic virtual tb_link_port_if port_of(int side);
    if (side == 0) return port_a;
    return port_b;
  endfunction

  function automatic void side_cycle(int s);
    virtual tb_link_port_if port;
    real edge_time;
    port      = port_of(s);
    edge_time = next_rise[s];

    check_mask(s, port);
    if (rst_n[s]) begin
      monitor_status(s, port, edge_time);
      if (port.reload) begin
        direction[s].reload(port.reload_occupancy, sink[1-s].occupancy);
      end
    end else begin
      prev_early_valid[s] = 1'b0;
      foreach (event_since_reset[s][reason]) event_since_reset[s][reason] = 0;
      keep_ready_from[s]  = 0;
      keep_ready_until[s] = 0;
    end
    source[s].tick(edge_time);
    sink[s].tick(edge_time);
    drive_sync(s, edge_time);
    drive_pad(s);
    if (rst_n[s] && port.link_up) begin
      direction[s].check_conservation(source[s].count, sink[1-s].occupancy, "");
    end
  endfunction

  // masked_o is STATUS.mask: zero from reset, set in the cycle of every
  // link-down and cleared only by a write of CONTROL bit 2, which lands by
  // the cycle of its answer. The LINK_DOWN event may come a cycle before
  // link_up_o falls, so the mask may rise with the event and must be high
  // one cycle after it.
  function automatic void check_mask(int s, virtual tb_link_port_if port);
    bit masked;
    bit down_now;
    bit down_event;
    masked = port.masked;
    if (!rst_n[s]) begin
      if (rises[s] > 2 && masked !== 1'b0) board.fail($sformatf("side %0d: masked_o %b in reset", s, masked));
      mask_before[s]   = 1'b0;
      up_before[s]     = 1'b0;
      clear_request[s] = -1;
      down_event_before[s] = 1'b0;
      return;
    end
    if ($isunknown(port.masked)) begin
      board.fail($sformatf("side %0d: masked_o unknown", s));
      return;
    end
    down_event = port.link_event.valid && port.link_event.reason == EVENT_LINK_DOWN;
    down_now = (up_before[s] && !port.link_up) || down_event_before[s];
    if (down_now && !masked) begin
      board.fail($sformatf("side %0d: masked_o low in the cycle of a link-down (link_up_o %b before %b, event %b reason %0d)",
                           s, port.link_up, up_before[s], port.link_event.valid, port.link_event.reason));
    end
    if (verbose && (masked != mask_before[s] || port.link_up != up_before[s] || port.link_event.valid)) begin
      $display("tb_link: side %0d cycle %0d link_up_o %b masked_o %b event %b reason %0d", s, rises[s], port.link_up,
               masked, port.link_event.valid, port.link_event.reason);
    end
    if (masked && !mask_before[s] && !down_now && !down_event) board.fail($sformatf("side %0d: masked_o rose without a link-down", s));
    if (!masked && mask_before[s] && !(clear_request[s] >= 0 && rises[s] - clear_request[s] <= 2)) begin
      board.fail($sformatf("side %0d: masked_o fell without a write of CONTROL bit 2", s));
    end
    if (!masked && mask_before[s]) board.saw("mask cleared by software");
    if (masked && !mask_before[s]) board.saw("mask set by a link-down");
    if (clear_request[s] >= 0 && rises[s] - clear_request[s] >= 2) begin
      if (masked && !down_since_clear[s]) begin
        board.fail($sformatf("side %0d: masked_o high two cycles after a write of CONTROL bit 2", s));
      end
      clear_request[s] = -1;
    end
    if (down_now || down_event) down_since_clear[s] = 1'b1;
    down_event_before[s] = down_event;
    mask_before[s] = masked;
    up_before[s]   = port.link_up;
  endfunction

  function automatic void monitor_status(int s, virtual tb_link_port_if port, real edge_time);
    bit up;
    up = port.link_up;

    // Link-down and link-up
    if (was_up[s] && !up) begin
      board.saw("link down");
      up_fell_once[s] = 1'b1;
      direction[0].link_down(s);
      direction[1].link_down(s);
      clock.mark_training(s);
      direction[1-s].retrained(edge_time);
      open_training(edge_time);
    end
    if (!was_up[s] && up) begin
      board.saw("link up");
      direction[1-s].receiver_down = 1'b0;
    end
    was_up[s] = up;

    // Events
    if (port.link_event.valid) begin
      int reason;
      reason = int'(port.link_event.reason);
      event_count[s][reason]++;
      event_since_reset[s][reason]++;
      link_points.sample(s, port.link_event.reason, up);
      if (port.link_event.port != PortOf[s] || port.link_event.vc != '0 || port.link_event.head != '0) begin
        board.fail($sformatf("side %0d: event fields port %0d vc %0d head %0h", s,
                             port.link_event.port, port.link_event.vc, port.link_event.head));
      end
      case (port.link_event.reason)
        EVENT_LINK_DOWN:  board.saw("LINK_DOWN event");
        EVENT_TRAIN_FAIL: board.saw("TRAIN_FAIL event");
        EVENT_RETRAIN: begin
          board.saw("RETRAIN event");
          if (up) begin
            keep_ready_from[s]  = rises[s] + 2;
            keep_ready_until[s] = rises[s] + KeepRetrainCycles;
          end
          clock.mark_training(s);
          direction[1-s].retrained(edge_time);
          open_training(edge_time);
        end
        EVENT_REWIND, EVENT_CRC_ERROR: begin
          board.saw(reason == EVENT_REWIND ? "REWIND event" : "CRC_ERROR event");
          if (expect_clean) begin
            board.fail($sformatf("side %0d: %s event on clean wires (%s)", s,
                                 reason == EVENT_REWIND ? "REWIND" : "CRC_ERROR", clock.describe()));
          end
        end
        default: board.fail($sformatf("side %0d: event reason %0d is not a link event", s, reason));
      endcase
    end

    // A keep retrain holds tx_ready_o low from two cycles after its event
    if (!up) begin
      keep_ready_until[s] = 0;
    end else if (rises[s] >= keep_ready_from[s] && rises[s] <= keep_ready_until[s] && port.tx_ready) begin
      board.fail($sformatf("side %0d: tx_ready_o high %0d cycles after a keep RETRAIN event", s,
                           rises[s] - keep_ready_from[s] + 2));
      keep_ready_until[s] = 0;
    end

    // Received syncs
    if (sync_rx_valid[s]) begin
      direction[1-s].receive_sync(sync_rx_msg[s], edge_time);
      last_sync_rx[s] = rises[s];
    end

    // Early outputs lead the presented ones by one cycle. With the pad at
    // zero in either cycle the early valid is high for every word RX may
    // take, so it may announce a word without a flit or one that fails its
    // checks. Otherwise it is exact, wire faults included.
    if (rst_n[s] && prev_early_valid[s] && !port.rx_valid && (prev_pad_zero[s] || pad_zero[s])) begin
      board.saw("early valid at pad 0 without a flit");
    end else if (rst_n[s] && prev_early_valid[s] != port.rx_valid) begin
      board.fail($sformatf("side %0d: rx_valid_o %0d after rx_early_valid_o %0d", s, port.rx_valid,
                           prev_early_valid[s]));
    end else if (port.rx_valid && prev_early_flit[s] != port.rx_flit) begin
      board.fail($sformatf("side %0d: rx_flit_o differs from the early flit of the cycle before", s));
    end
    prev_early_valid[s] = rx_early_valid[s];
    prev_early_flit[s]  = rx_early_flit[s];
    prev_pad_zero[s]    = pad_zero[s];

    // Training and fault periods may hold flits back
    if (up && port.tx_ready && !wire_into[0].faulty() && !wire_into[1].faulty() && !clock.drifting()) begin
      settled[s]++;
    end else begin
      settled[s] = 0;
      if (wire_into[0].faulty() || wire_into[1].faulty() || !up) open_training(edge_time);
    end
    if (training_open && settled[0] > 8 && settled[1] > 8) begin
      training_open = 1'b0;
      direction[0].end_disturbance(edge_time, 100.0 * Period);
      direction[1].end_disturbance(edge_time, 100.0 * Period);
    end
  endfunction

  function automatic void open_training(real edge_time);
    training_open = 1'b1;
    settled[0]    = 0;
    settled[1]    = 0;
    direction[0].begin_disturbance(edge_time - 4.0 * Period);
    direction[1].begin_disturbance(edge_time - 4.0 * Period);
  endfunction

  // Sync messages, taken when sync_tx_ready_o is high in the cycle
  function automatic void drive_sync(int s, real edge_time);
    sync_tx_valid[s] = 1'b0;
    if (rst_n[s] && sync_request[s] && sync_tx_ready[s]) begin
      sync_msg_t message;
      message            = '0;
      message.kind       = CTRL_SYNC;
      message.time_value = {$urandom(), $urandom()};
      message.phase      = 16'($urandom());
      message.generation = 8'($urandom());
      message.hops       = 8'($urandom());
      sync_tx_valid[s]   = 1'b1;
      sync_tx_msg[s]     = message;
      sync_request[s]    = 1'b0;
      direction[s].present_sync(message, edge_time);
      direction[s].disturb(edge_time - Period, edge_time + 12.0 * Period);
      board.saw("sync sent");
    end
  endfunction

  // Pad requests of side s act on its inbound direction
  function automatic void drive_pad(int s);
    pad_adjust[s] = 2'b00;
    if (rst_n[s] && pad_request[s] != 0) begin
      pad_adjust[s] = pad_request[s] > 0 ? 2'b01 : 2'b10;
      direction[1-s].pad_request(pad_request[s]);
      if (pad_in_gap[s]) begin
        direction[1-s].latency     = direction[1-s].pad_target;
        direction[1-s].pad_pending = 1'b0;
      end
      pad_request[s] = 0;
      pad_in_gap[s]  = 1'b0;
      board.saw("pad change");
    end
  endfunction

  // Register bus

  task automatic reg_access(input int s, input bit write, input int offset, input logic [31:0] wdata,
                            input bit expect_error, output logic [31:0] rdata);
    int waited;
    @(negedge clk[s]);
    reg_req[s].valid = 1'b1;
    reg_req[s].write = write;
    reg_req[s].addr  = reg_addr_t'(int'(RegLinkBase) + 64 * int'(PortOf[s]) + offset);
    reg_req[s].wdata = wdata;
    if (write && offset == RegControl && wdata[ControlClearMask]) begin
      clear_request[s]    = rises[s];
      down_since_clear[s] = 1'b0;
    end
    waited           = 0;
    do begin
      @(negedge clk[s]);
      waited++;
    end while (!reg_rsp[s].ready && waited < 8);
    if (!reg_rsp[s].ready) board.fail($sformatf("side %0d: no register answer to word %0h", s, offset));
    else if (waited != 1) board.fail($sformatf("side %0d: register answer after %0d cycles", s, waited));
    if (reg_rsp[s].ready && reg_rsp[s].error != expect_error) begin
      board.fail($sformatf("side %0d: register %s of word %0h answered error %0d", s, write ? "write" : "read",
                           offset, reg_rsp[s].error));
    end
    rdata            = reg_rsp[s].rdata;
    reg_req[s].valid = 1'b0;
  endtask

  task automatic reg_write(int s, int offset, logic [31:0] value);
    logic [31:0] ignored;
    reg_access(s, 1'b1, offset, value, 1'b0, ignored);
  endtask

  task automatic reg_read(int s, int offset, output logic [31:0] value);
    reg_access(s, 1'b0, offset, '0, 1'b0, value);
  endtask

  // Bring-up

  // Enable resets to one, so each side trains with L = 8 right after reset
  task automatic setup_side(int s);
    logic [31:0] status;
    reg_read(s, RegStatus, status);
    if (status[StatusUp] || !status[StatusDown]) board.fail($sformatf("side %0d: STATUS %0h right after reset", s, status));
  endtask

  task automatic reset_both(int cycles);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    for (int s = 0; s < 2; s++) begin
      source[s].reset();
      sink[s].reset();
      direction[s].sender_reset();
      direction[s].receiver_reset();
      was_up[s] = 1'b0;
    end
    repeat (cycles) @(posedge clk[0]);
    fork
      release_side(0, 1'b0);
      release_side(1, 1'b0);
    join
  endtask

  // Release just after a rising edge, as a reset synchronizer would
  task automatic release_side(int s, bit first_cycle_transfers);
    @(posedge clk[s]);
    #1;
    rst_n[s] = 1'b1;
    clock.mark_training(s);
    direction[1-s].next_latency = LatencyReset;
    direction[1-s].retrained(next_rise[s]);
    open_training(next_rise[s] + Period);
    source[s].first_cycle_flit = first_cycle_transfers;
    setup_side(s);
  endtask

  task automatic wait_up(int s, int limit, string what);
    int waited;
    waited = 0;
    while (!(rst_n[s] && port_of(s).link_up) && waited < limit) begin
      @(negedge clk[s]);
      waited++;
    end
    if (!port_of(s).link_up) board.fail($sformatf("side %0d: link not up within %0d cycles (%s)", s, limit, what));
  endtask

  task automatic wait_both_up(int limit, string what);
    fork
      wait_up(0, limit, what);
      wait_up(1, limit, what);
    join
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk[0]);
  endtask

  // Stop new packets, let everything drain, then every counter must be back at zero
  task automatic drain_and_check(int limit);
    int waited;
    source[0].running = 1'b0;
    source[1].running = 1'b0;
    for (int s = 0; s < 2; s++) begin
      sink[s].stall_until = 0;
      if (sink[s].drain_percent < 30) sink[s].drain_percent = 30;
      foreach (sink[s].hold_vc[v]) sink[s].hold_vc[v] = 1'b0;
    end
    waited = 0;
    while (waited < limit && !quiet()) begin
      cycles(1);
      waited++;
    end
    cycles(64);
    if (!quiet()) board.fail($sformatf("traffic did not drain within %0d cycles", limit));
    for (int d = 0; d < 2; d++) begin
      if (direction[d].owed() != 0) board.fail($sformatf("%s: %0d flits never delivered", direction[d].name, direction[d].owed()));
      if (direction[d].syncs_owed($realtime) != 0) begin
        board.fail($sformatf("%s: %0d syncs never delivered", direction[d].name, direction[d].syncs_owed($realtime)));
      end
      foreach (source[d].count[v]) begin
        if (source[d].count[v] != 0) begin
          board.fail($sformatf("%s: sender counter of VC %0d ends at %0d, credits lost or invented",
                               direction[d].name, v, source[d].count[v]));
        end
      end
      direction[d].check_conservation(source[d].count, sink[1-d].occupancy, "at the end");
    end
  endtask

  function automatic bit quiet();
    for (int s = 0; s < 2; s++) begin
      if (!source[s].idle() || sink[s].total() != 0 || direction[s].owed() != 0) return 1'b0;
      foreach (source[s].count[v]) if (source[s].count[v] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Offset, round trip, flight and pad against the clock model and the specification's formulas
  task automatic check_training_results(string what);
    real bound;
    real flight_gap;
    int  rt_model;
    flight_gap = real'(clock.flight[0] - clock.flight[1]) / Period;
    if (flight_gap < 0) flight_gap = -flight_gap;
    bound    = 4.0 + 128.0 * flight_gap + 1.0;
    rt_model = int'(clock.expected_round_trip());
    for (int s = 0; s < 2; s++) begin
      real         truth;
      real         error;
      int          code_local;
      int          distance[2];
      int          flight_twice;
      int          offset64;
      int          pad_low;
      int          pad_high;
      logic [31:0] value;

      // Physical truth, with the error the method is allowed
      truth = 256.0 * clock.offset_cycles(s);
      error = real'(clock_offset[s]) - truth;
      error = error - 256.0 * $floor(error / 256.0 + 0.5);
      if (error > bound || error < -bound) begin
        board.fail($sformatf("side %0d %s: clock_offset_o %0d, the clocks give %0.1f (1/256 cycle, bound %0.1f; %s)",
                             s, what, clock_offset[s], truth, bound, clock.describe()));
      end

      // Exact values of the training formulas for these codes
      for (int side = 0; side < 2; side++) begin
        int q;
        q = (int'(clock.code(side)) + 32) % 64;
        distance[side] = 64 * (q <= 56 ? 2 : 3) - q;
      end
      code_local   = int'(clock.code(s));
      flight_twice = 64 * rt_model - 128 - distance[0] - distance[1];
      offset64     = flight_twice - 2 * code_local;
      offset64     = offset64 - 128 * int'($floor(real'(offset64 + 64) / 128.0));
      if (int'(round_trip[s]) != rt_model) begin
        board.fail($sformatf("side %0d %s: round_trip_o %0d, the path budget gives %0.2f (%s)",
                             s, what, round_trip[s], clock.expected_round_trip(), clock.describe()));
      end else if (int'(clock_offset[s]) != 2 * offset64) begin
        board.fail($sformatf("side %0d %s: clock_offset_o %0d, the training formula gives %0d (2f = %0d/64, p = %0d; %s)",
                             s, what, clock_offset[s], 2 * offset64, flight_twice, code_local, clock.describe()));
      end

      reg_read(s, RegRoundTrip, value);
      if (int'(value[7:0]) != int'(round_trip[s])) board.fail($sformatf("side %0d: ROUND_TRIP.R differs from round_trip_o", s));
      if (int'($signed(value[31:16])) != flight_twice && int'(round_trip[s]) == rt_model) begin
        board.fail($sformatf("side %0d %s: ROUND_TRIP 2f = %0d/64, the formula gives %0d (true %0.1f; %s)", s, what,
                             $signed(value[31:16]), flight_twice,
                             64.0 * (clock.flight[0] + clock.flight[1]) / Period, clock.describe()));
      end
      pad_low  = clock.expected_pad(s, direction[1-s].trained_latency, 2.0 / 64.0);
      pad_high = clock.expected_pad(s, direction[1-s].trained_latency, -2.0 / 64.0);
      if (int'(value[11:8]) < pad_low || int'(value[11:8]) > pad_high) begin
        board.fail($sformatf("side %0d %s: pad %0d, the path budget gives %0d (L = %0d; %s)", s, what, value[11:8],
                             clock.expected_pad(s, direction[1-s].trained_latency, 0.0),
                             direction[1-s].trained_latency, clock.describe()));
      end
      reg_read(s, RegClockOffset, value);
      if (value != 32'(clock_offset[s])) board.fail($sformatf("side %0d: CLOCK_OFFSET differs from clock_offset_o", s));
      reg_read(s, RegPhase, value);
      if (int'(value[5:0]) != code_local || int'(value[21:16]) != int'(clock.code(1-s)) ||
          int'(value[31:24]) != distance[s]) begin
        board.fail($sformatf("side %0d %s: PHASE reads codes %0d and %0d with D %0d, the clocks give %0d, %0d and %0d",
                             s, what, value[5:0], value[21:16], value[31:24], code_local, clock.code(1-s),
                             distance[s]));
      end
      board.saw("offset checked");
    end
  endtask

  `include "tb_link_crc_window.svh"
  `include "tb_link_tests.svh"

  // Watchdog
  always @(posedge clk[0]) begin
    if (started && rises[0] > cycle_limit) begin
      board.fail($sformatf("watchdog: %0d cycles", rises[0]));
      finish_test();
    end
  end

  function automatic void finish_test();
    for (int d = 0; d < 2; d++) begin
      $display("tb_link: %s, %0d words with flipped wires", direction[d].summary(), wire_into[1-d].flips);
    end
    for (int s = 0; s < 2; s++) begin
      $display("tb_link: side %0d events: down %0d, train fail %0d, retrain %0d, rewind %0d, crc %0d", s,
               event_count[s][EVENT_LINK_DOWN], event_count[s][EVENT_TRAIN_FAIL], event_count[s][EVENT_RETRAIN],
               event_count[s][EVENT_REWIND], event_count[s][EVENT_CRC_ERROR]);
    end
    for (int s = 0; s < 2; s++) begin
      $display("tb_link: side %0d crossing reads %0.2f to %0.2f sixty-fourths of a cycle after their writes", s,
               crossing_shortest[s], crossing_longest[s]);
    end
    if (board.report()) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", board.errors);
    $finish;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 8;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    clock = new();
    board = new();
    for (int s = 0; s < 2; s++) begin
      wire_into[s] = new();
      direction[s] = new(s == 0 ? "A->B" : "B->A", s, clock, board);
      direction[s].set_latency(LatencyReset);
      rst_n[s]         = 1'b0;
      present[s]       = 1'b1;
      reg_req[s]       = '0;
      sync_tx_valid[s] = 1'b0;
      sync_tx_msg[s]   = '0;
      pad_adjust[s]    = 2'b00;
      was_up[s]        = 1'b0;
      keep_ready_from[s]  = 0;
      keep_ready_until[s] = 0;
      code_error[s]       = 0;
      crossing_shortest[s] = 1.0e6;
      crossing_longest[s]  = 0.0;
      foreach (crossing_written[s][entry]) crossing_written[s][entry] = 0.0;
      mask_before[s]      = 1'b0;
      up_before[s]        = 1'b0;
      clear_request[s]    = -1;
      down_since_clear[s] = 1'b0;
      down_event_before[s] = 1'b0;
    end
    source[0] = new(0, port_a, direction[0], board);
    source[1] = new(1, port_b, direction[1], board);
    sink[0]   = new(0, port_a, direction[1], board);
    sink[1]   = new(1, port_b, direction[0], board);
    port_a.tx_valid = 1'b0;
    port_b.tx_valid = 1'b0;
    port_a.credit_in = '{valid: 1'b0, vc: VcNone};
    port_b.credit_in = '{valid: 1'b0, vc: VcNone};
    port_a.occupancy = '0;
    port_b.occupancy = '0;

    $display("tb_link: test %s, seed %0d, L = %0d, %s build", test_name, seed, latency,
             DataBits == 256 ? "large" : "small");
    started = 1'b1;
    run_test();
    finish_test();
  end

  // Handshake and port checks

  logic [1:0] mon_rst_n;
  logic [1:0] mon_armed;
  logic [1:0] mon_tx_ready;
  logic [1:0] mon_tx_valid;
  logic [1:0] mon_rx_valid;
  logic [1:0] mon_link_up;
  logic [1:0] mon_reload;
  logic [1:0] mon_credit_valid;
  logic [1:0] mon_reg_valid;
  logic [1:0] mon_reg_ready;

  always_comb begin
    mon_rst_n        = {rst_n[1], rst_n[0]};
    mon_armed        = {rises[1] > 2, rises[0] > 2};
    mon_tx_ready     = {port_b.tx_ready, port_a.tx_ready};
    mon_tx_valid     = {port_b.tx_valid, port_a.tx_valid};
    mon_rx_valid     = {port_b.rx_valid, port_a.rx_valid};
    mon_link_up      = {port_b.link_up, port_a.link_up};
    mon_reload       = {port_b.reload, port_a.reload};
    mon_credit_valid = {port_b.credit_out.valid, port_a.credit_out.valid};
    mon_reg_valid    = {reg_req[1].valid, reg_req[0].valid};
    mon_reg_ready    = {reg_rsp[1].ready, reg_rsp[0].ready};
  end

  for (genvar s = 0; s < 2; s++) begin : g_check
    // Nothing offered or accepted in reset
    assert property (@(posedge clk[s]) mon_armed[s] && !mon_rst_n[s] |-> !mon_tx_ready[s] && !mon_rx_valid[s] && !mon_link_up[s] &&
                     !mon_reload[s] && !mon_credit_valid[s] && !sync_tx_ready[s] && !sync_rx_valid[s] &&
                     !rx_early_valid[s] && tx_wires[s] == '0)
    else board.fail($sformatf("side %0d: an output is active in reset", s));

    assert property (@(posedge clk[s]) mon_armed[s] && !mon_rst_n[s] |-> !mon_reg_ready[s])
    else board.fail($sformatf("side %0d: register answer in reset", s));

    // Known outputs out of reset
    assert property (@(posedge clk[s]) mon_rst_n[s] |-> !$isunknown({mon_tx_ready[s], mon_rx_valid[s], mon_link_up[s],
                     mon_reload[s], mon_credit_valid[s], sync_tx_ready[s], sync_rx_valid[s], (s == 0 ? port_a.link_event.valid : port_b.link_event.valid),
                     mon_reg_ready[s], rx_early_valid[s]}))
    else board.fail($sformatf("side %0d: unknown control output", s));

    assert property (@(posedge clk[s]) mon_rst_n[s] && mon_rx_valid[s] |-> !$isunknown(s == 0 ? port_a.rx_flit : port_b.rx_flit))
    else board.fail($sformatf("side %0d: unknown flit on rx_flit_o", s));

    // Register bus: one answer, one cycle after valid
    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_reg_valid[s] && !$past(mon_reg_valid[s]) |=> mon_reg_ready[s])
    else board.fail($sformatf("side %0d: register answer not one cycle after valid", s));

    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_reg_ready[s] |-> $past(mon_reg_valid[s]) && !$past(mon_reg_ready[s]))
    else board.fail($sformatf("side %0d: register answer without a request", s));

    // Reload: one pulse, with link_up rising, and ready in the next cycle
    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_reload[s] |=> !mon_reload[s] && mon_tx_ready[s])
    else board.fail($sformatf("side %0d: reload_o not a pulse followed by tx_ready_o", s));

    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_reload[s] |-> mon_link_up[s] && !$past(mon_link_up[s]))
    else board.fail($sformatf("side %0d: reload_o without link_up_o rising", s));

    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) $rose(mon_link_up[s]) |-> mon_reload[s])
    else board.fail($sformatf("side %0d: link_up_o rose without a reload", s));

    // Three cycles of low ready before a reload, so no flit is in the router pipeline
    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_reload[s] |-> !$past(mon_tx_ready[s], 1) &&
                     !$past(mon_tx_ready[s], 2) && !$past(mon_tx_ready[s], 3))
    else board.fail($sformatf("side %0d: reload_o without three cycles of low tx_ready_o", s));

    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_reload[s] |-> !mon_tx_valid[s])
    else board.fail($sformatf("side %0d: testbench presented a flit in the reload cycle", s));

    // Syncs only on an up link
    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) !mon_link_up[s] |-> !sync_tx_ready[s])
    else board.fail($sformatf("side %0d: sync_tx_ready_o high on a link that is not up", s));

    // Names and ranges
    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_credit_valid[s] |-> (s == 0 ? port_a.credit_out.vc : port_b.credit_out.vc) < VcCount)
    else board.fail($sformatf("side %0d: credit_o names a VC that does not exist", s));

    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) mon_rx_valid[s] |-> (s == 0 ? port_a.rx_flit.vc : port_b.rx_flit.vc) < VcCount)
    else board.fail($sformatf("side %0d: rx_flit_o names a VC that does not exist", s));

    assert property (@(posedge clk[s]) disable iff (!mon_rst_n[s]) !present[s] |-> !mon_link_up[s] && !(s == 0 ? port_a.link_event.valid : port_b.link_event.valid))
    else board.fail($sformatf("side %0d: absent port is active", s));
  end

endmodule
