// Round-robin arbiter with a priority class
//
// Priority requests, when any are present, hide the others. The pointer is
// kept as a mask of the positions at or after the next one to serve, so the
// grant is the lowest masked request, or the lowest request when none is
// masked. Two short priority encoders replace a search over a doubled vector.
// With RegisteredAdvance the pointer moves one cycle after the grant, and
// advance_i then tells whether the previous cycle's grant was used. This
// keeps a late advance out of the pointer logic, and a requester can then
// win twice in a row.

module lny_rr_arb #(
    parameter int Count             = 4,
    parameter bit RegisteredAdvance = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Count-1:0] request_i,
    input  logic [Count-1:0] priority_i,
    input  logic             advance_i,
    output logic [Count-1:0] grant_o,
    output logic             granted_o
);

  localparam logic [Count-1:0] One = Count'(1);

  logic [Count-1:0] urgent;
  logic [Count-1:0] candidates;
  logic [Count-1:0] masked;
  logic [Count-1:0] pointer_mask_q;

  function automatic logic [Count-1:0] lowest_set(logic [Count-1:0] bits);
    return bits & (~bits + One);
  endfunction

  // Grant
  assign urgent     = request_i & priority_i;
  assign candidates = (|urgent) ? urgent : request_i;
  assign masked     = candidates & pointer_mask_q;
  assign grant_o    = (|masked) ? lowest_set(masked) : lowest_set(candidates);
  assign granted_o  = |request_i;

  // Pointer: positions above the grant
  if (RegisteredAdvance) begin : g_registered
    logic [Count-1:0] grant_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grant_q        <= '0;
        pointer_mask_q <= '1;
      end else begin
        grant_q <= grant_o;
        if (advance_i && (grant_q != '0)) pointer_mask_q <= ~(grant_q | (grant_q - One));
      end
    end
  end else begin : g_direct
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pointer_mask_q <= '1;
      end else if (advance_i && granted_o) begin
        pointer_mask_q <= ~(grant_o | (grant_o - One));
      end
    end
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0)
  else $error("lny_rr_arb: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_o == $onehot(grant_o))
  else $error("lny_rr_arb: grant not one-hot");

endmodule
