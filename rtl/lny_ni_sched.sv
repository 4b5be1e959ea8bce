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

  // Injection queue
  logic                          queue_full;
  logic                          queue_empty;
  logic                          queue_push;
  logic                          queue_pop;
  sched_tx_t                     queue_head;
  logic      [TimeBits-1:0]      time_q;
  logic                          load_q;
  logic      [TimeBits-1:0]      ahead_q;
  logic                          ahead_valid_q;
  logic                          ahead_valid;
  logic                          due;
  logic                          late;
  sched_head_t                   head;
  logic                          injected_q;
  logic                          late_q;

  assign sched_tx_ready_o = active_i && !queue_full;
  assign queue_push = sched_tx_valid_i && sched_tx_ready_o;

  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(sched_tx_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (sched_tx_i),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o()
  );

  // The time two cycles ahead, from a register so the compares start at a
  // flop. The time is registered on entry first, which keeps the 64-bit add
  // off the time port, so the sum lags by one more cycle. It is wrong in the
  // two cycles after the time is loaded, so we wait then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q        <= '0;
      load_q        <= 1'b0;
      ahead_q       <= '0;
      ahead_valid_q <= 1'b0;
    end else begin
      time_q        <= time_i;
      load_q        <= time_load_i;
      ahead_q       <= time_q + AheadFromRegister;
      ahead_valid_q <= time_valid_i;
    end
  end

  assign ahead_valid = ahead_valid_q && time_valid_i && !time_load_i && !load_q;
  assign due = ahead_valid && (queue_head.launch_time == ahead_q);
  assign late = !time_valid_i || (ahead_valid && (queue_head.launch_time < ahead_q));

  always_comb begin
    head                 = '0;
    head.payload         = queue_head.payload;
    head.base.kind       = KIND_SCHED;
    head.base.src        = tile_xy_i;
    head.base.dst        = queue_head.dst;
    inject_flit_o        = '0;
    inject_flit_o.vc     = VcSched;
    inject_flit_o.head   = 1'b1;
    inject_flit_o.tail   = late;
    inject_flit_o.data   = data_t'(head);
  end

  assign inject_valid_o = !queue_empty && (due || late);
  assign queue_pop = inject_valid_o && inject_taken_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      injected_q <= 1'b0;
      late_q     <= 1'b0;
    end else begin
      injected_q <= queue_pop;
      late_q     <= queue_pop && late;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) eject_valid_i |-> !eject_full)
  else $error("lny_ni_sched: scheduled flit ejected into a full buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sched_rx_valid_o && !sched_rx_ready_i) |=> (sched_rx_valid_o && $stable(sched_rx_o)))
  else $error("lny_ni_sched: delivered flit changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_taken_i |-> inject_valid_o)
  else $error("lny_ni_sched: injection taken with no flit offered");

endmodule
