// lny_ni_sched: launch timing, late flits and delivery, against the rules
// of the scheduled injection and ejection

module tb_ni_sched;
  import lny_pkg::*;

  localparam int CycleLimit = 200000;
  localparam tile_xy_t Tile = '{y: CoordBits'(3), x: CoordBits'(1)};

  logic                clk;
  logic                rst_n;
  logic [TimeBits-1:0] time_value;
  logic                time_valid;
  logic                time_load;
  logic                tx_valid;
  sched_tx_t           tx;
  logic                tx_ready;
  logic                rx_valid;
  sched_rx_t           rx;
  logic                rx_ready;
  logic                inject_valid;
  flit_t               inject_flit;
  logic                inject_taken;
  logic                take_now;
  logic                eject_valid;
  flit_t               eject_flit;
  logic                eject_pop;
  logic                injected;
  logic                late;
  logic                delivered;

  logic [TimeBits-1:0] now_time;
  int                  errors;
  int                  cycles;
  int                  on_time;
  int                  late_flits;
  int                  late_pulses;
  int                  injected_pulses;
  int                  delivered_pulses;
  int                  credits;
  sched_tx_t           sent[$];
  flit_t               ejected[$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The arbiter takes a due flit at once except now and then
  assign inject_taken = inject_valid && take_now;

  lny_ni_sched u_sched (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .active_i        (rst_n),
      .tile_xy_i       (Tile),
      .time_i          (time_value),
      .time_valid_i    (time_valid),
      .time_load_i     (time_load),
      .sched_tx_valid_i(tx_valid),
      .sched_tx_i      (tx),
      .sched_tx_ready_o(tx_ready),
      .sched_rx_valid_o(rx_valid),
      .sched_rx_o      (rx),
      .sched_rx_ready_i(rx_ready),
      .inject_valid_o  (inject_valid),
      .inject_flit_o   (inject_flit),
      .inject_taken_i  (inject_taken),
      .eject_valid_i   (eject_valid),
      .eject_flit_i    (eject_flit),
      .eject_pop_o     (eject_pop),
      .injected_o      (injected),
      .late_o          (late),
      .delivered_o     (delivered)
  );

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycles, message);
  endfunction

  // Time, the injection arbiter and the checks, at the falling edge
  always @(negedge clk) begin
    cycles++;
    if (cycles > CycleLimit) $fatal(1, "tb_ni_sched: cycle limit reached");
    if (rst_n) begin
      time_value <= time_value + 1'b1;
      injected_pulses += injected;
      late_pulses += late;
      delivered_pulses += delivered;

      // A flit the arbiter takes now enters the local input two cycles later,
      // which must be its launch time unless it is marked late. The time of
      // this cycle is the one sampled at its closing edge, set just now.
      now_time = time_value + 1'b1;

      // The oldest flit, already in the front register, must be offered as
      // soon as it can no longer go on time
      if (cycles > 8 && time_valid && sent.size() > 0 && sent[0].launch_time < now_time + 2 &&
          !inject_valid)
        fail($sformatf("late flit for %0d not offered at time %0d", sent[0].launch_time, now_time));

      if (inject_valid && inject_taken) begin
        sched_tx_t   expected;
        sched_head_t head;
        head = sched_head_t'(inject_flit.data);
        if (sent.size() == 0) begin
          fail("flit injected with none taken from the core");
        end else begin
          expected = sent.pop_front();
          if (head.payload != expected.payload || head.base.dst != expected.dst ||
              head.base.src != Tile || head.base.kind != KIND_SCHED || inject_flit.vc != VcSched ||
              !inject_flit.head)
            fail("injected flit differs from the one the core handed over");
          if (!inject_flit.tail && now_time + 2 != expected.launch_time)
            fail($sformatf("on-time flit for %0d injected at time %0d", expected.launch_time,
                           now_time));
          if (inject_flit.tail && now_time + 2 <= expected.launch_time && time_valid)
            fail($sformatf("flit for %0d marked late at time %0d", expected.launch_time,
                           now_time));
          if (inject_flit.tail) late_flits++;
          else on_time++;
        end
      end

      // Delivery in arrival order, with the late mark and fields kept
      if (rx_valid && rx_ready) begin
        sched_head_t head;
        if (ejected.size() == 0) begin
          fail("delivery with nothing ejected");
        end else begin
          flit_t flit;
          flit = ejected.pop_front();
          head = sched_head_t'(flit.data);
          if (rx.payload != head.payload || rx.src != head.base.src || rx.late != flit.tail ||
              rx.epoch != head.base.epoch)
            fail("delivered flit differs from the ejected one");
        end
      end
      if (eject_pop) credits--;
    end
  end

  // Ejection within the credits the buffer gives, core taking at random
  task automatic eject_one();
    flit_t       flit;
    sched_head_t head;
    head = '0;
    head.payload = SchedPayloadBits'({$urandom, $urandom, $urandom, $urandom});
    head.base.kind = KIND_SCHED;
    head.base.src = tile_xy_t'($urandom);
    head.base.epoch = 1'($urandom);
    flit = '{vc: VcSched, head: 1'b1, tail: 1'($urandom), data: data_t'(head)};
    while (credits >= 2 * NiEjectDepth) @(posedge clk);
    @(posedge clk);
    #1;
    eject_valid = 1'b1;
    eject_flit = flit;
    ejected.push_back(flit);
    credits++;
    @(posedge clk);
    #1 eject_valid = 1'b0;
  endtask

  initial begin
    int flits;
    if (!$value$plusargs("flits=%d", flits)) flits = 200;
    errors = 0;
    cycles = 0;
    credits = 0;
    tx_valid = 1'b0;
    tx = '0;
    eject_valid = 1'b0;
    eject_flit = '0;
    take_now = 1'b1;
    rx_ready = 1'b0;
    time_value = {$urandom, $urandom};
    time_valid = 1'b1;
    time_load = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // The arbiter takes a due flit at once except now and then, and the core
    // takes delivered flits at random
    fork
      forever begin
        @(posedge clk);
        #2 take_now = $urandom_range(7) != 0;
      end
      forever begin
        @(posedge clk);
        #2 rx_ready = $urandom_range(2) != 0;
      end
    join_none

    fork
      // The core: launch times in increasing order, some too close to make
      begin
        logic [TimeBits-1:0] next;
        next = time_value + 20;
        for (int index = 0; index < flits; index++) begin
          next = next + TimeBits'($urandom_range(12, 1));
          if ($urandom_range(9) == 0 && next < time_value + 2) next = time_value + 1;
          if ($urandom_range(9) == 0) next = next > time_value ? next : time_value;
          @(negedge clk);
          tx_valid = 1'b1;
          tx.launch_time = next;
          tx.dst = tile_xy_t'($urandom);
          tx.payload = SchedPayloadBits'({$urandom, $urandom, $urandom, $urandom});
          #1;
          while (!tx_ready) begin
            @(negedge clk);
            #1;
          end
          sent.push_back(tx);
          @(posedge clk);
          #1 tx_valid = 1'b0;
        end
      end
      for (int index = 0; index < flits; index++) eject_one();
    join
    repeat (400) @(posedge clk);

    if (sent.size() != 0) fail($sformatf("%0d flits never injected", sent.size()));
    if (ejected.size() != 0) fail($sformatf("%0d flits never delivered", ejected.size()));
    if (injected_pulses != on_time + late_flits || late_pulses != late_flits)
      fail($sformatf("counts: %0d injected, %0d late, expected %0d and %0d", injected_pulses,
                     late_pulses, on_time + late_flits, late_flits));
    if (on_time == 0 || late_flits == 0) fail("no on-time or no late flit");
    $display("tb_ni_sched: %0d on time, %0d late, %0d delivered, %0d errors", on_time, late_flits,
             delivered_pulses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
