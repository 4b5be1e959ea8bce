// Scheduled injection and ejection of the network interface
//
// Flits from the core wait in a short queue until two cycles before their
// launch time, when they are offered to the injection arbiter ahead of every
// other source, so they enter the router's local input at the launch time.
// A flit that can no longer make it goes as soon as it can with its late mark
// set. Arriving scheduled flits wait in their own buffer until the core takes
// them, and each one taken returns its credit.

module lny_ni_sched
  import lny_pkg::*;
#(
    parameter  type flit_t      = lny_pkg::flit_t,
    parameter  type sched_tx_t  = lny_pkg::sched_tx_t,
    parameter  type sched_rx_t  = lny_pkg::sched_rx_t,
    localparam int  QueueDepth  = 4,
    localparam int  EjectDepth  = 2 * NiEjectDepth
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     active_i,
    input tile_xy_t tile_xy_i,

    input logic [TimeBits-1:0] time_i,
    input logic                time_valid_i,
    input logic                time_load_i,

    // Core side
    input  logic      sched_tx_valid_i,
    input  sched_tx_t sched_tx_i,
    output logic      sched_tx_ready_o,
    output logic      sched_rx_valid_o,
    output sched_rx_t sched_rx_o,
    input  logic      sched_rx_ready_i,

    // Injection arbiter
    output logic  inject_valid_o,
    output flit_t inject_flit_o,
    input  logic  inject_taken_i,

    // Ejection
    input  logic  eject_valid_i,
    input  flit_t eject_flit_i,
    output logic  eject_pop_o,

    // Counts
    output logic injected_o,
    output logic late_o,
    output logic delivered_o
);

  localparam logic [TimeBits-1:0] AheadNext = 3;
  localparam logic [TimeBits-1:0] AheadFromRegister = AheadNext + 1;
  localparam int AheadShift = 2;
  localparam int HighBits = TimeBits - AheadShift;
  localparam int CompareGroup = 8;
  localparam int CompareGroups = (HighBits + CompareGroup - 1) / CompareGroup;

  typedef logic [TimeBits-1:0] time_t;
  typedef logic [HighBits-1:0] high_t;

  // a + b == sum without a carry chain: every bit's carry in, as the sum
  // needs it, must be the carry out of the bit below
  function automatic logic adds_to(high_t a, high_t b, high_t sum);
    high_t needed;
    high_t produced;
    needed   = a ^ b ^ sum;
    produced = {((a & b) | ((a ^ b) & ~sum)) << 1};
    return needed == produced;
  endfunction

  function automatic logic time_adds_to(time_t a, time_t b, time_t sum);
    time_t needed;
    time_t produced;
    needed   = a ^ b ^ sum;
    produced = ((a & b) | ((a ^ b) & ~sum)) << 1;
    return needed == produced;
  endfunction

  // a <= b in groups of eight, so no compare runs down all the bits
  function automatic logic at_most(high_t a, high_t b);
    logic [CompareGroups*CompareGroup-1:0] wide_a;
    logic [CompareGroups*CompareGroup-1:0] wide_b;
    logic [CompareGroups-1:0] group_less;
    logic [CompareGroups-1:0] group_equal;
    logic result;
    wide_a = (CompareGroups * CompareGroup)'(a);
    wide_b = (CompareGroups * CompareGroup)'(b);
    for (int group = 0; group < CompareGroups; group++) begin
      group_less[group]  = wide_a[group*CompareGroup+:CompareGroup] <
          wide_b[group*CompareGroup+:CompareGroup];
      group_equal[group] = wide_a[group*CompareGroup+:CompareGroup] ==
          wide_b[group*CompareGroup+:CompareGroup];
    end
    result = 1'b1;
    for (int group = 0; group < CompareGroups; group++) begin
      result = group_less[group] || (group_equal[group] && result);
    end
    return result;
  endfunction

  // Launch time against the time the next cycle compares with, which is
  // time_q + AheadFromRegister. The offset is a power of two, so the low
  // bits compare as they are and the high bits against high + 1.
  function automatic logic launch_equal(time_t launch, time_t now);
    return time_adds_to(now, AheadFromRegister, launch);
  endfunction

  function automatic logic launch_before(time_t launch, time_t now);
    high_t launch_high;
    high_t now_high;
    launch_high = launch[TimeBits-1:AheadShift];
    now_high    = now[TimeBits-1:AheadShift];
    return at_most(launch_high, now_high) ||
        (adds_to(now_high, high_t'(1), launch_high) &&
         launch[AheadShift-1:0] < now[AheadShift-1:0]);
  endfunction

  // Injection queue: the front flit sits in a register with its compares
  // done a cycle ahead, and the others wait in a FIFO behind it
  logic                          back_full;
  logic                          back_empty;
  logic                          back_push;
  logic                          back_pop;
  sched_tx_t                     back_head;
  logic                          queue_push;
  logic                          front_valid_q;
  sched_tx_t                     front_q;
  logic                          front_equal_q;
  logic                          front_before_q;
  logic                          front_pop;
  logic                          front_open;
  logic                          front_load;
  sched_tx_t                     front_next;
  time_t                         time_q;
  logic                          load_q;
  logic                          ahead_valid_q;
  logic                          ahead_valid;
  logic                          due;
  logic                          late;
  sched_head_t                   head;
  logic                          injected_q;
  logic                          late_q;

  assign sched_tx_ready_o = active_i && !(front_valid_q && back_full);
  assign queue_push = sched_tx_valid_i && sched_tx_ready_o;
  assign front_pop = inject_valid_o && inject_taken_i;
  assign front_open = !front_valid_q || front_pop;
  assign back_pop = front_open && !back_empty;
  assign front_load = front_open && (!back_empty || queue_push);
  assign back_push = queue_push && !(front_open && back_empty);
  assign front_next = back_empty ? sched_tx_i : back_head;

  lny_fifo #(
      .Depth (QueueDepth - 1),
      .data_t(sched_tx_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (back_push),
      .data_i (sched_tx_i),
      .full_o (back_full),
      .pop_i  (back_pop),
      .data_o (back_head),
      .empty_o(back_empty),
      .count_o()
  );

  // The time is registered on entry. The compares for the next cycle read
  // that register, so they lag the time port by two cycles and are wrong in
  // the two cycles after a load, when we wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q         <= '0;
      load_q         <= 1'b0;
      ahead_valid_q  <= 1'b0;
      front_valid_q  <= 1'b0;
      front_q        <= '0;
      front_equal_q  <= 1'b0;
      front_before_q <= 1'b0;
    end else begin
      time_q        <= time_i;
      load_q        <= time_load_i;
      ahead_valid_q <= time_valid_i;
      if (front_load) begin
        front_valid_q  <= 1'b1;
        front_q        <= front_next;
        front_equal_q  <= launch_equal(front_next.launch_time, time_q);
        front_before_q <= launch_before(front_next.launch_time, time_q);
      end else begin
        if (front_pop) front_valid_q <= 1'b0;
        front_equal_q  <= launch_equal(front_q.launch_time, time_q);
        front_before_q <= launch_before(front_q.launch_time, time_q);
      end
    end
  end

  assign ahead_valid = ahead_valid_q && time_valid_i && !time_load_i && !load_q;
  assign due = ahead_valid && front_equal_q;
  assign late = !time_valid_i || (ahead_valid && front_before_q);

  always_comb begin
    head                 = '0;
    head.payload         = front_q.payload;
    head.base.kind       = KIND_SCHED;
    head.base.src        = tile_xy_i;
    head.base.dst        = front_q.dst;
    inject_flit_o        = '0;
    inject_flit_o.vc     = VcSched;
    inject_flit_o.head   = 1'b1;
    inject_flit_o.tail   = late;
    inject_flit_o.data   = data_t'(head);
  end

  assign inject_valid_o = front_valid_q && (due || late);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      injected_q <= 1'b0;
      late_q     <= 1'b0;
    end else begin
      injected_q <= front_pop;
      late_q     <= front_pop && late;
    end
  end

  // Ejection buffer
  logic                          eject_full;
  logic                          eject_empty;
  // The VC and head bits of a delivered flit are not passed on
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t                         eject_head;
  /* verilator lint_on UNUSEDSIGNAL */
  sched_head_t                   arrived;
  logic                          delivered_q;

  lny_fifo #(
      .Depth (EjectDepth),
      .data_t(flit_t)
  ) u_eject (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (eject_valid_i),
      .data_i (eject_flit_i),
      .full_o (eject_full),
      .pop_i  (eject_pop_o),
      .data_o (eject_head),
      .empty_o(eject_empty),
      .count_o()
  );

  assign arrived = sched_head_t'(eject_head.data);
  assign sched_rx_valid_o = !eject_empty;
  assign sched_rx_o = '{
          late: eject_head.tail,
          epoch: arrived.base.epoch,
          src: arrived.base.src,
          payload: arrived.payload
      };
  assign eject_pop_o = sched_rx_valid_o && sched_rx_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) delivered_q <= 1'b0;
    else delivered_q <= eject_pop_o;
  end

  assign injected_o  = injected_q;
  assign late_o      = late_q;
  assign delivered_o = delivered_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !back_empty |-> front_valid_q)
  else $error("lny_ni_sched: queued flit behind an empty front register");

  assert property (@(posedge clk_i) disable iff (!rst_ni) eject_valid_i |-> !eject_full)
  else $error("lny_ni_sched: scheduled flit ejected into a full buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sched_rx_valid_o && !sched_rx_ready_i) |=> (sched_rx_valid_o && $stable(sched_rx_o)))
  else $error("lny_ni_sched: delivered flit changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_taken_i |-> inject_valid_o)
  else $error("lny_ni_sched: injection taken with no flit offered");

endmodule
