// Injection port of the network interface
//
// Each cycle one flit is chosen from the response queue, the write
// request queue or the read request queue. Responses and requests keep
// one open packet each, so a request packet waiting for credits never
// holds up a response. Heads take an adaptive VC with a credit, and
// ordered requests always take the request escape VC. The credit counters
// follow the router's local input buffer as an upstream router would, with
// the switch's own reservations per VC and INJECT_SHARED as the pool.

module lny_ni_inject
  import lny_pkg::*;
#(
    parameter int SharedBits = 7
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           epoch_i,
    input  logic          [           1:0] ordered_hold_i,
    input  logic                           quiet_hold_i,
    input  logic          [SharedBits-1:0] inject_shared_i,
    // Packet sources
    input  logic                           rsp_valid_i,
    input  flit_t                          rsp_flit_i,
    output logic                           rsp_pop_o,
    input  logic                           write_valid_i,
    input  flit_t                          write_flit_i,
    output logic                           write_pop_o,
    input  logic                           read_valid_i,
    input  head_t                          read_head_i,
    output logic                           read_pop_o,
    // Scheduled flits, due now, ahead of every other source
    input  logic                           sched_valid_i,
    input  flit_t                          sched_flit_i,
    output logic                           sched_pop_o,
    // Router local input
    output logic                           inject_valid_o,
    output flit_t                          inject_flit_o,
    input  credit_t                        inject_credit_i,
    input  vc_occupancy_t                  reservation_i,
    // Request heads sent
    output logic                           read_inject_o,
    output logic                           write_inject_o,
    output logic          [   TagBits-1:0] inject_tag_o,
    output logic                           inject_ordered_o,
    output logic                           inject_epoch_o,
    output logic                           write_open_o,
    output logic                           write_held_o,
    output logic                           write_sent_o
);

  logic [VcCount-1:0][OccBits-1:0] occupancy_q;
  vc_occupancy_t reservation_q;
  logic [OccBits-1:0] shared_used_q;
  logic [VcCount-1:0] can_send;
  logic [2**VcBits-1:0] can_send_slots;
  logic rsp_open_q;
  vc_t rsp_vc_q;
  logic req_open_q;
  vc_t req_vc_q;
  logic [AdaptiveVcs-1:0] adaptive_pointer_q;

  // RESERVE from the switch, registered. It changes only while the NI has
  // no flit in the local input, so the cycle of delay does no harm.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int vc = 0; vc < VcCount; vc++) reservation_q[vc] <= occupancy_t'(CFG.reserved_flits);
    end else begin
      reservation_q <= reservation_i;
    end
  end

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_can_send
    assign can_send[vc] = (occupancy_q[vc] < reservation_q[vc]) ||
        (int'(shared_used_q) < int'(inject_shared_i));
  end

  assign can_send_slots = (2 ** VcBits)'(can_send);

  // Adaptive VC of a class, rotating between those with a credit
  function automatic vc_t pick_adaptive(msg_class_e cls, logic [VcCount-1:0] allowed,
                                        logic [AdaptiveVcs-1:0] pointer);
    vc_t choice;
    choice = VcNone;
    for (int index = AdaptiveVcs - 1; index >= 0; index--) begin
      if (allowed[vc_adaptive(cls, index)]) choice = vc_adaptive(cls, index);
    end
    for (int index = AdaptiveVcs - 1; index >= 0; index--) begin
      if (allowed[vc_adaptive(cls, index)] && pointer[index]) choice = vc_adaptive(cls, index);
    end
    return choice;
  endfunction

  function automatic logic [AdaptiveVcs-1:0] rotate(logic [AdaptiveVcs-1:0] pointer);
    logic [AdaptiveVcs-1:0] rotated;
    for (int index = 0; index < AdaptiveVcs; index++) begin
      rotated[(index+1)%AdaptiveVcs] = pointer[index];
    end
    return rotated;
  endfunction

  vc_t rsp_head_vc;
  vc_t read_head_vc;
  vc_t write_head_vc;
  vc_t write_vc;
  // A write head is read for its order and epoch only
  // verilator lint_off UNUSEDSIGNAL
  head_t write_head;
  // verilator lint_on UNUSEDSIGNAL
  logic write_held;
  logic rsp_ok;
  logic write_ok;
  logic read_ok;
  logic [2:0] source_request;
  logic [2:0] source_grant;
  logic source_granted;
  flit_t chosen;
  head_t chosen_head;
  logic send;
  logic sched_ok;

  localparam int SourceRsp = 0;
  localparam int SourceWrite = 1;
  localparam int SourceRead = 2;

  assign rsp_head_vc = pick_adaptive(CLASS_RSP, can_send, adaptive_pointer_q);
  assign read_head_vc = pick_adaptive(CLASS_REQ, can_send, adaptive_pointer_q);

  assign rsp_ok = rsp_valid_i && (rsp_open_q ? can_send_slots[rsp_vc_q] : rsp_head_vc != VcNone);
  // A write head goes on the escape VC when ordered and on an adaptive VC
  // otherwise
  assign write_head = unpack_head(write_flit_i.data);
  assign write_head_vc = write_head.ordered ? VcReqEscape : read_head_vc;
  assign write_vc = req_open_q ? req_vc_q : write_head_vc;
  assign write_held = write_head.ordered && ordered_hold_i[write_head.base.epoch];
  assign write_ok = write_valid_i && write_vc != VcNone && can_send_slots[write_vc] &&
      (req_open_q || !write_held);
  assign read_ok = read_valid_i && !req_open_q && read_head_vc != VcNone;

  // A scheduled flit takes the cycle from every other source. It masks the
  // grant rather than the requests, so its late decision from the time
  // port stays off the arbiter, and the pointer stands still meanwhile.
  logic [2:0] arbiter_grant;
  logic arbiter_granted;

  assign sched_ok = sched_valid_i && can_send[VcSched];
  assign source_request[SourceRsp] = rsp_ok;
  assign source_request[SourceWrite] = write_ok;
  assign source_request[SourceRead] = read_ok;

  lny_rr_arb #(
      .Count(3)
  ) u_inject_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (source_request),
      .priority_i('0),
      .advance_i (!sched_ok),
      .grant_o   (arbiter_grant),
      .granted_o (arbiter_granted)
  );

  assign source_grant   = sched_ok ? '0 : arbiter_grant;
  assign source_granted = arbiter_granted && !sched_ok;

  assign send           = source_granted || sched_ok;
  assign sched_pop_o    = sched_ok;
  assign rsp_pop_o      = source_grant[SourceRsp];
  assign write_pop_o    = source_grant[SourceWrite];
  assign read_pop_o     = source_grant[SourceRead];

  always_comb begin
    if (sched_ok) begin
      chosen = sched_flit_i;
    end else if (source_grant[SourceRsp]) begin
      chosen    = rsp_flit_i;
      chosen.vc = rsp_open_q ? rsp_vc_q : rsp_head_vc;
    end else if (source_grant[SourceWrite]) begin
      chosen    = write_flit_i;
      chosen.vc = write_vc;
    end else begin
      chosen = '{vc: read_head_vc, head: 1'b1, tail: 1'b1, data: pack_head(read_head_i)};
    end
    chosen_head = unpack_head(chosen.data);
    if (chosen.head) begin
      // Requests keep the epoch of their handshake. During a quiet drain a
      // response keeps its request's epoch as well.
      if (sched_ok || (source_grant[SourceRsp] && !rsp_open_q && !quiet_hold_i)) begin
        chosen_head.base.epoch = epoch_i;
      end
      // A scheduled head holds payload above the base fields
      if (sched_ok) chosen.data[HeadBaseBits-1:0] = chosen_head.base;
      else chosen.data[HeadBits-1:0] = chosen_head;
    end
  end

  // Request heads sent
  logic request_head;
  assign request_head = source_granted && !source_grant[SourceRsp] && chosen.head;
  assign inject_tag_o = chosen_head.tag;
  assign inject_ordered_o = chosen_head.ordered;
  assign inject_epoch_o = chosen_head.base.epoch;
  assign read_inject_o = request_head && chosen_head.base.kind != KIND_WRITE_REQ;
  assign write_inject_o = request_head && chosen_head.base.kind == KIND_WRITE_REQ;

  logic  inject_valid_q;
  flit_t inject_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_valid_q     <= 1'b0;
      inject_flit_q      <= '0;
      rsp_open_q         <= 1'b0;
      rsp_vc_q           <= '0;
      req_open_q         <= 1'b0;
      req_vc_q           <= '0;
      adaptive_pointer_q <= AdaptiveVcs'(1);
    end else begin
      inject_valid_q <= send;
      if (send) inject_flit_q <= chosen;
      if (source_grant[SourceRsp]) begin
        rsp_open_q <= !chosen.tail;
        rsp_vc_q   <= chosen.vc;
      end
      if (source_grant[SourceWrite]) begin
        req_open_q <= !chosen.tail;
        req_vc_q   <= chosen.vc;
      end
      if (source_granted && chosen.head && !(rsp_open_q && source_grant[SourceRsp]) &&
          !(req_open_q && source_grant[SourceWrite])) begin
        adaptive_pointer_q <= rotate(adaptive_pointer_q);
      end
    end
  end

  assign inject_valid_o = inject_valid_q;
  assign inject_flit_o  = inject_flit_q;

  // Credit counters for the local input buffer. One flit is sent and one
  // credit returns per cycle at most, so the shared count moves by one and
  // is found from two flags rather than a walk over the VCs. Whether the
  // flit takes a shared slot is worked out for every source beside the
  // arbiter, which then only picks one of the answers.
  logic [VcCount-1:0] beyond_reserve;
  logic [VcCount-1:0] above_reserve;
  logic [2**VcBits-1:0] grows_slots;
  logic rsp_grows;
  logic write_grows;
  logic read_grows;
  logic shared_grow;
  logic shared_shrink;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_beyond
    assign beyond_reserve[vc] = (occupancy_q[vc] >= reservation_q[vc]) &&
        !(inject_credit_i.valid && inject_credit_i.vc == vc_t'(vc));
    assign above_reserve[vc] = occupancy_q[vc] > reservation_q[vc];
  end

  assign grows_slots = (2 ** VcBits)'(beyond_reserve);
  assign rsp_grows = grows_slots[rsp_open_q?rsp_vc_q : rsp_head_vc];
  assign write_grows = grows_slots[write_vc];
  assign read_grows = grows_slots[read_head_vc];

  assign shared_grow = sched_ok ? beyond_reserve[VcSched] :
      ((source_grant[SourceRsp] && rsp_grows) || (source_grant[SourceWrite] && write_grows) ||
       (source_grant[SourceRead] && read_grows));
  // A credit never names a VC past the last one (asserted below), and the
  // padded copies keep the index inside the array for every input value
  logic [2**VcBits-1:0][OccBits-1:0] occupancy_slots;
  logic [2**VcBits-1:0] above_slots;

  for (genvar vc = 0; vc < 2 ** VcBits; vc++) begin : g_occupancy_slots
    if (vc < VcCount) begin : g_vc
      assign occupancy_slots[vc] = occupancy_q[vc];
    end else begin : g_none
      assign occupancy_slots[vc] = '0;
    end
  end
  assign above_slots = (2 ** VcBits)'(above_reserve);
  assign shared_shrink = inject_credit_i.valid && above_slots[inject_credit_i.vc] &&
      !(send && inject_credit_i.vc == chosen.vc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q   <= '0;
      shared_used_q <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic sent;
        logic returned;
        sent = send && chosen.vc == vc_t'(vc);
        returned = inject_credit_i.valid && inject_credit_i.vc == vc_t'(vc);
        if (sent && !returned) begin
          occupancy_q[vc] <= occupancy_q[vc] + 1'b1;
        end else if (returned && !sent) begin
          occupancy_q[vc] <= occupancy_q[vc] - 1'b1;
        end
      end
      if (shared_grow && !shared_shrink) shared_used_q <= shared_used_q + 1'b1;
      else if (shared_shrink && !shared_grow) shared_used_q <= shared_used_q - 1'b1;
    end
  end

  assign write_open_o = req_open_q;
  assign write_held_o = write_held;
  assign write_sent_o = source_grant[SourceWrite] && !req_open_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> can_send_slots[chosen.vc])
  else $error("lny_ni_inject: flit injected without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_credit_i.valid |-> inject_credit_i.vc < vc_t'(VcCount))
  else $error("lny_ni_inject: credit for a VC past the last one");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_credit_i.valid |-> occupancy_slots[inject_credit_i.vc] != '0)
  else $error("lny_ni_inject: credit returned for an empty VC");

  // Holds while INJECT_SHARED is the buffer less every reservation
  function automatic int flits_held(logic [VcCount-1:0][OccBits-1:0] occupancy);
    int total = 0;
    for (int vc = 0; vc < VcCount; vc++) total += int'(occupancy[vc]);
    return total;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) flits_held(occupancy_q) <= BufferFlits)
  else $error("lny_ni_inject: more flits in the local input than it holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      source_grant[SourceWrite] && !req_open_q |-> chosen.head)
  else $error("lny_ni_inject: write packet without a head");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(source_grant))
  else $error("lny_ni_inject: more than one source granted");

endmodule
