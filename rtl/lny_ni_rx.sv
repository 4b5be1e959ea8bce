// Response receiver of the network interface
//
// Takes one flit per cycle from the response VCs of the ejection buffer,
// keeps one open packet per VC, and checks every head and every data beat
// against the tag's generation before it completes a tag or writes the
// reorder buffer. The first stage picks a VC and works out which tag the
// flit names, and the second reads that tag's state from the tag tables
// and acts on it. Anything that does not match is consumed and dropped.

module lny_ni_rx
  import lny_pkg::*;
#(
    parameter  int Tags        = 64,
    parameter  int RspVcs      = 3,
    localparam int RobAddrBits = TagBits + LenBits
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Response VCs of the ejection buffer
    input  logic      [     RspVcs-1:0]              valid_i,
    input  flit_t     [     RspVcs-1:0]              flit_i,
    output logic      [     RspVcs-1:0]              pop_o,
    // Tag state
    input  logic      [       Tags-1:0]              read_waiting_i,
    input  logic      [       Tags-1:0][GenBits-1:0] read_gen_i,
    input  logic      [       Tags-1:0]              write_waiting_i,
    input  logic      [       Tags-1:0][GenBits-1:0] write_gen_i,
    input  issue_t    [       Tags-1:0]              read_stamp_i,
    input  issue_t    [       Tags-1:0]              write_stamp_i,
    // Request heads injected now, whose tags take a new stamp
    input  logic                                     read_inject_i,
    input  logic                                     write_inject_i,
    input  logic      [    TagBits-1:0]              inject_tag_i,
    // Age limit: a stamp not earlier than the base is too old
    input  logic                                     age_check_i,
    input  issue_t                                   age_base_i,
    // Completions
    output logic                                     read_complete_o,
    output logic      [    TagBits-1:0]              read_complete_tag_o,
    output axi_resp_e                                read_complete_resp_o,
    output logic                                     write_complete_o,
    output logic      [    TagBits-1:0]              write_complete_tag_o,
    output axi_resp_e                                write_complete_resp_o,
    output logic      [       Tags-1:0]              read_hold_o,
    output logic                                     error_o,
    output logic                                     stale_o,
    output head_base_t                               stale_head_o,
    // Reorder buffer write
    output logic                                     rob_write_o,
    output logic      [RobAddrBits-1:0]              rob_address_o,
    output data_t                                    rob_data_o
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [GenBits-1:0] gen_t;
  typedef logic [LenBits-1:0] beat_t;

  typedef struct packed {
    logic      open;
    logic      stale;
    logic      read;
    tag_t      tag;
    gen_t      gen;
    beat_t     beat;
    axi_resp_e resp;
  } vc_state_t;

  function automatic axi_resp_e error_only(axi_resp_e resp);
    return (resp == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
  endfunction

  // Select and pop one VC per cycle
  logic  [RspVcs-1:0] grant;
  logic               granted;
  flit_t              grant_flit;

  lny_rr_arb #(
      .Count(RspVcs)
  ) u_vc_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (valid_i),
      .priority_i('0),
      .advance_i (1'b1),
      .grant_o   (grant),
      .granted_o (granted)
  );

  always_comb begin
    grant_flit = '0;
    for (int vc = 0; vc < RspVcs; vc++) begin
      if (grant[vc]) grant_flit |= flit_i[vc];
    end
  end

  assign pop_o = grant;

  // The arms set a result rather than return, because the simulator's line
  // coverage counts no arm that ends in a return
  function automatic logic read_space(kind_e kind, atomic_e atomic_op, logic ordered);
    logic result;
    case (kind)
      KIND_READ_RSP:  result = 1'b1;
      KIND_ERROR_RSP: result = (atomic_op != ATOMIC_NONE) || !ordered;
      default:        result = 1'b0;
    endcase
    return result;
  endfunction

  typedef struct packed {
    logic  head;
    logic  tail;
    data_t data;
  } stage_flit_t;

  // The staged flit carries its VC's state and the tag to look up, so the
  // next stage starts from flops. A flit of the VC in the stage now sees
  // that stage's update.
  vc_state_t   [RspVcs-1:0] state_q;
  vc_state_t   [RspVcs-1:0] state_seen;
  vc_state_t                state_next;
  vc_state_t                grant_state;
  // A response uses only some of the head fields
  // verilator lint_off UNUSEDSIGNAL
  head_t                    grant_head;
  head_t                    head;
  // verilator lint_on UNUSEDSIGNAL
  logic                     grant_starts;
  logic                     grant_read_space;
  issue_t                   grant_tag_stamp;
  logic                     grant_reissued;
  logic                     grant_fresh;
  logic                     lookup_fresh_q;
  logic                     lookup_stale_q;

  logic                     stage_valid_q;
  stage_flit_t              stage_flit_q;
  logic        [RspVcs-1:0] stage_grant_q;
  vc_state_t                stage_state_q;
  vc_state_t                state;
  tag_t                     lookup_tag_q;
  logic                     lookup_read_q;
  gen_t                     lookup_gen_q;

  always_comb begin
    grant_state = '0;
    for (int vc = 0; vc < RspVcs; vc++) begin
      state_seen[vc] = (stage_valid_q && stage_grant_q[vc]) ? state_next : state_q[vc];
      if (grant[vc]) grant_state |= state_seen[vc];
    end
  end

  assign grant_head   = unpack_head(grant_flit.data);
  assign grant_starts = !grant_state.open && grant_flit.head;

  // A starting head must carry its tag's stamp and be younger than the
  // timeout. This is checked here so the tag check below starts from flops.
  // A tag injected in this cycle takes a new stamp, so nothing matches it.
  assign grant_read_space = read_space(grant_head.base.kind, grant_head.atomic_op,
                                       grant_head.ordered);
  assign grant_tag_stamp = grant_read_space ? read_stamp_i[grant_head.tag] :
      write_stamp_i[grant_head.tag];
  assign grant_reissued = (grant_read_space ? read_inject_i : write_inject_i) &&
      inject_tag_i == grant_head.tag;
  assign grant_fresh = grant_head.stamp == grant_tag_stamp && !grant_reissued &&
      (!age_check_i || issued_before(age_base_i, grant_head.stamp));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_flit_q  <= '0;
      stage_grant_q <= '0;
      stage_state_q <= '0;
      lookup_tag_q  <= '0;
      lookup_read_q <= 1'b0;
      lookup_gen_q  <= '0;
      lookup_fresh_q <= 1'b0;
      lookup_stale_q <= 1'b0;
    end else begin
      stage_valid_q <= granted;
      if (granted) begin
        stage_flit_q  <= '{head: grant_flit.head, tail: grant_flit.tail, data: grant_flit.data};
        stage_grant_q <= grant;
        stage_state_q <= grant_state;
        lookup_tag_q  <= grant_starts ? grant_head.tag : grant_state.tag;
        lookup_read_q <= grant_starts ? read_space(grant_head.base.kind, grant_head.atomic_op, grant_head.ordered) : grant_state.read;
        lookup_gen_q  <= grant_starts ? grant_head.gen : grant_state.gen;
        lookup_fresh_q <= !grant_starts || grant_fresh;
        lookup_stale_q <= grant_starts && !grant_fresh &&
            grant_head.base.kind inside {KIND_READ_RSP, KIND_WRITE_RSP, KIND_ERROR_RSP};
      end
    end
  end

  // Tag check
  logic head_read_space;
  logic lookup_waiting;
  gen_t lookup_gen;
  logic head_match;
  logic beat_match;

  assign state = stage_state_q;
  assign head = unpack_head(stage_flit_q.data);
  assign head_read_space = lookup_read_q;
  assign lookup_waiting = lookup_read_q ? read_waiting_i[lookup_tag_q] : write_waiting_i[lookup_tag_q];
  assign lookup_gen = lookup_read_q ? read_gen_i[lookup_tag_q] : write_gen_i[lookup_tag_q];
  assign head_match = lookup_waiting && (lookup_gen == lookup_gen_q) && lookup_fresh_q;
  assign beat_match = state.read && !state.stale && head_match;

  always_comb begin
    state_next            = state;
    read_complete_o       = 1'b0;
    // The looked-up tag is the head's for a starting head and the open
    // packet's otherwise, and it comes from a flop
    read_complete_tag_o   = lookup_tag_q;
    read_complete_resp_o  = RESP_SLVERR;
    write_complete_o      = 1'b0;
    write_complete_tag_o  = lookup_tag_q;
    write_complete_resp_o = RESP_SLVERR;
    rob_write_o           = 1'b0;
    rob_address_o         = {state.tag, state.beat};
    rob_data_o            = stage_flit_q.data;

    if (stage_valid_q) begin
      if (!state.open) begin
        if (stage_flit_q.head) begin
          state_next.open  = !stage_flit_q.tail;
          state_next.stale = !lookup_fresh_q;
          state_next.read  = head.base.kind == KIND_READ_RSP;
          state_next.tag  = head.tag;
          state_next.gen  = head.gen;
          state_next.beat = '0;
          state_next.resp = error_only(head.resp);
          case (head.base.kind)
            KIND_READ_RSP: begin
              if (stage_flit_q.tail && head_match) begin
                read_complete_o      = 1'b1;
                read_complete_resp_o = error_only(head.resp);
              end
            end
            KIND_WRITE_RSP: begin
              if (stage_flit_q.tail && head_match) begin
                write_complete_o      = 1'b1;
                write_complete_resp_o = error_only(head.resp);
              end
            end
            KIND_ERROR_RSP: begin
              if (head_match) begin
                read_complete_o  = head_read_space;
                write_complete_o = !head_read_space;
              end
            end
            default: ;
          endcase
        end
      end else if (stage_flit_q.head) begin
        // Poisoned tail
        state_next.open     = 1'b0;
        read_complete_o     = beat_match;
      end else begin
        rob_write_o     = beat_match;
        state_next.beat = state.beat + 1'b1;
        if (stage_flit_q.tail) begin
          state_next.open      = 1'b0;
          read_complete_o      = beat_match;
          read_complete_resp_o = state.resp;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      for (int vc = 0; vc < RspVcs; vc++) begin
        if (stage_valid_q && stage_grant_q[vc]) state_q[vc] <= state_next;
      end
    end
  end

  // Tags with a packet in progress
  always_comb begin
    read_hold_o = '0;
    for (int vc = 0; vc < RspVcs; vc++) begin
      if (state_q[vc].open && state_q[vc].read) read_hold_o[state_q[vc].tag] = 1'b1;
    end
  end

  // Responses dropped by stamp or age
  assign stale_o = stage_valid_q && !state.open && stage_flit_q.head && lookup_stale_q;
  assign stale_head_o = head.base;

  assign error_o = (read_complete_o && read_complete_resp_o != RESP_OKAY) ||
      (write_complete_o && write_complete_resp_o != RESP_OKAY);

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o))
  else $error("lny_ni_rx: more than one VC popped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_o & ~valid_i) == '0)
  else $error("lny_ni_rx: pop of an empty VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && state.open && !stage_flit_q.head && state.read |->
      !(state.beat == '1 && !stage_flit_q.tail))
  else $error("lny_ni_rx: read response longer than a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> lookup_tag_q == ((!state.open && stage_flit_q.head) ? head.tag : state.tag))
  else $error("lny_ni_rx: looked-up tag is not the flit's");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && state.open && stage_flit_q.head |-> stage_flit_q.tail)
  else $error("lny_ni_rx: head without tail inside an open packet");

endmodule
