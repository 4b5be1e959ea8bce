// Properties of lny_rr_arb, bound into every instance

module rr_arb_check #(
    parameter int Count             = 4,
    parameter bit RegisteredAdvance = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Count-1:0] request_i,
    input logic [Count-1:0] priority_i,
    input logic             advance_i,
    input logic [Count-1:0] grant_o,
    input logic             granted_o,
    input logic [Count-1:0] pointer_mask_q
);

  localparam int WaitBits = $clog2(Count + 1);

  logic [Count-1:0] urgent;
  logic             one_hot;
  logic             granted_requester;
  logic             urgent_first;
  logic             pointer_suffix;
  logic             wait_bounded;

  // Pointer mask: all ones from some position up, empty after the top one
  assign pointer_suffix = ((~pointer_mask_q) & ((~pointer_mask_q) + Count'(1))) == '0;

  assign urgent            = request_i & priority_i;
  assign one_hot           = granted_o ? ((grant_o & (grant_o - Count'(1))) == '0 && grant_o != '0)
                                       : (grant_o == '0);
  assign granted_requester = (grant_o & ~request_i) == '0;
  assign urgent_first      = (urgent == '0) || ((grant_o & urgent) != '0);

  // Bounded wait with a direct advance: a plain request is passed over by
  // fewer than Count grants while no priority request shows
  logic [Count-1:0][WaitBits-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int index = 0; index < Count; index++) begin
        if (!request_i[index] || grant_o[index] || (urgent != '0)) begin
          wait_q[index] <= '0;
        end else if (advance_i && granted_o) begin
          wait_q[index] <= wait_q[index] + 1'b1;
        end
      end
    end
  end

  // Each grant passed over moves the pointer closer, so the wait and the
  // distance from the pointer to the request add to less than Count
  int pointer;

  always_comb begin
    pointer = 0;
    for (int index = Count - 1; index >= 0; index--) begin
      if (pointer_mask_q[index]) pointer = index;
    end
  end

  always_comb begin
    wait_bounded = 1'b1;
    for (int index = 0; index < Count; index++) begin
      if (wait_q[index] != '0 &&
          int'(wait_q[index]) + (index - pointer + Count) % Count >= Count) begin
        wait_bounded = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (one_hot);
      assert (granted_requester);
      assert (urgent_first);
      assert (pointer_suffix);
      assert (RegisteredAdvance || wait_bounded);
    end
  end
`else
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_hot)
  else $error("rr_arb_check: grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_requester)
  else $error("rr_arb_check: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) urgent_first)
  else $error("rr_arb_check: plain request won over a priority one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_suffix)
  else $error("rr_arb_check: pointer mask is not a suffix");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !RegisteredAdvance |-> wait_bounded)
  else $error("rr_arb_check: a request waited past %0d grants", Count);
`endif

endmodule
