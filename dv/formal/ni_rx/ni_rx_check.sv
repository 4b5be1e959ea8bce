// Generation check of lny_ni_rx: reorder buffer writes follow their packet

module ni_rx_check
  import lny_pkg::*;
#(
    parameter  int Tags        = 64,
    parameter  int RspVcs      = 3,
    parameter  int StateBits   = 3 + TagBits + GenBits + LenBits + 2,
    localparam int RobAddrBits = TagBits + LenBits
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input flit_t      [RspVcs-1:0]             flit_i,
    input logic       [RspVcs-1:0]             pop_o,
    input logic       [Tags-1:0]               read_waiting_i,
    input logic       [Tags-1:0][GenBits-1:0]  read_gen_i,
    input logic                                rob_write_o,
    input logic       [RobAddrBits-1:0]        rob_address_o,
    input data_t                               rob_data_o,
    input logic                                stage_valid_q,
    input logic       [RspVcs-1:0]             stage_grant_q,
    input logic                                stage_head_q,
    input logic                                stage_tail_q,
    input data_t                               stage_data_q,
    input logic       [RspVcs-1:0][StateBits-1:0] state_q,
    input logic       [StateBits-1:0]          stage_state_q,
    input logic       [TagBits-1:0]            lookup_tag_q,
    input logic       [GenBits-1:0]            lookup_gen_q,
    input logic                                lookup_read_q
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [GenBits-1:0] gen_t;
  typedef logic [LenBits-1:0] beat_t;

  // Fields of a VC's state from the top: open, stale, read, tag,
  // generation, beat and response
  logic  [RspVcs-1:0] open_q;
  logic  [RspVcs-1:0] read_q;
  tag_t  [RspVcs-1:0] tag_q;
  gen_t  [RspVcs-1:0] gen_q;
  beat_t [RspVcs-1:0] beat_q;

  for (genvar vc = 0; vc < RspVcs; vc++) begin : g_fields
    assign open_q[vc] = state_q[vc][StateBits-1];
    assign read_q[vc] = state_q[vc][StateBits-3];
    assign tag_q[vc]  = state_q[vc][2+LenBits+GenBits+:TagBits];
    assign gen_q[vc]  = state_q[vc][2+LenBits+:GenBits];
    assign beat_q[vc] = state_q[vc][2+:LenBits];
  end

  // Our own copy of the popped flit, one cycle on, and of each VC's open
  // packet as its head announced it
  logic                 popped;
  flit_t                popped_flit;
  logic                 seen_valid_q;
  logic    [RspVcs-1:0] seen_vc_q;
  flit_t                seen_flit_q;
  logic    [RspVcs-1:0] open_m;
  logic    [RspVcs-1:0] read_m;
  tag_t    [RspVcs-1:0] tag_m;
  gen_t    [RspVcs-1:0] gen_m;
  beat_t   [RspVcs-1:0] beat_m;
  head_t                seen_head;
  int                   seen_index;

  assign popped = pop_o != '0;

  always_comb begin
    popped_flit = '0;
    seen_index  = 0;
    for (int vc = 0; vc < RspVcs; vc++) begin
      if (pop_o[vc]) popped_flit = flit_i[vc];
      if (seen_vc_q[vc]) seen_index = vc;
    end
  end

  assign seen_head = unpack_head(seen_flit_q.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= 1'b0;
      seen_vc_q    <= '0;
      seen_flit_q  <= '0;
      open_m       <= '0;
      read_m       <= '0;
      tag_m        <= '0;
      gen_m        <= '0;
      beat_m       <= '0;
    end else begin
      seen_valid_q <= popped;
      if (popped) begin
        seen_vc_q   <= pop_o;
        seen_flit_q <= popped_flit;
      end
      if (seen_valid_q) begin
        if (!open_m[seen_index]) begin
          if (seen_flit_q.head) begin
            open_m[seen_index] <= !seen_flit_q.tail;
            read_m[seen_index] <= seen_head.base.kind == KIND_READ_RSP;
            tag_m[seen_index]  <= seen_head.tag;
            gen_m[seen_index]  <= seen_head.gen;
            beat_m[seen_index] <= '0;
          end
        end else if (seen_flit_q.head || seen_flit_q.tail) begin
          open_m[seen_index] <= 1'b0;
        end else begin
          beat_m[seen_index] <= beat_m[seen_index] + 1'b1;
        end
        if (open_m[seen_index] && !seen_flit_q.head && seen_flit_q.tail) begin
          beat_m[seen_index] <= beat_m[seen_index] + 1'b1;
        end
      end
    end
  end

  // A write is a data beat of an open read response, at its tag and beat,
  // while that tag waits under the generation its head carried
  logic write_owned;
  tag_t write_tag;

  assign write_tag = rob_address_o[RobAddrBits-1-:TagBits];
  assign write_owned = !rob_write_o || (seen_valid_q && open_m[seen_index] &&
      read_m[seen_index] && !seen_flit_q.head && write_tag == tag_m[seen_index] &&
      rob_address_o[LenBits-1:0] == beat_m[seen_index] && int'(write_tag) < Tags &&
      read_waiting_i[write_tag] && read_gen_i[write_tag] == gen_m[seen_index] &&
      rob_data_o == seen_flit_q.data);

  // Helpers: the stage and the open packets agree with our copy
  logic stage_agrees;
  logic state_agrees;

  assign stage_agrees = stage_valid_q == seen_valid_q && (!seen_valid_q ||
      (stage_grant_q == seen_vc_q && stage_head_q == seen_flit_q.head &&
       stage_tail_q == seen_flit_q.tail && stage_data_q == seen_flit_q.data &&
       stage_state_q[StateBits-1] == open_m[seen_index] &&
       (!open_m[seen_index] || (stage_state_q == state_q[seen_index] &&
        lookup_tag_q == tag_m[seen_index] && lookup_gen_q == gen_m[seen_index] &&
        lookup_read_q == read_m[seen_index]))));

  always_comb begin
    state_agrees = 1'b1;
    for (int vc = 0; vc < RspVcs; vc++) begin
      if (open_q[vc] != open_m[vc] || (open_m[vc] && int'(tag_m[vc]) >= Tags)) state_agrees = 1'b0;
      if (open_m[vc] && (read_q[vc] != read_m[vc] || tag_q[vc] != tag_m[vc] || gen_q[vc] != gen_m[vc] ||
                         beat_q[vc] != beat_m[vc])) begin
        state_agrees = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (write_owned);
      assert (stage_agrees);
      assert (state_agrees);
    end
  end

  // Reach: a beat written to the reorder buffer
  always_comb begin
    if (rst_ni) cover (rob_write_o);
  end
`else
  cover property (@(posedge clk_i) disable iff (!rst_ni) rob_write_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_owned)
  else $error("ni_rx_check: reorder buffer write outside its tag's generation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_agrees)
  else $error("ni_rx_check: staged flit is not the popped one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_agrees)
  else $error("ni_rx_check: open packet state differs from its head");
`endif

endmodule
