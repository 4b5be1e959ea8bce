// Proof top: lny_rr_arb with a direct and a registered advance, reset first

module rr_arb_top (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [4:0] request_i,
    input logic [4:0] priority_i,
    input logic [1:0] advance_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  lny_rr_arb #(
      .Count(5)
  ) u_direct (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (request_i),
      .priority_i(priority_i),
      .advance_i (advance_i[0]),
      .grant_o   (),
      .granted_o ()
  );

  lny_rr_arb #(
      .Count            (4),
      .RegisteredAdvance(1'b1)
  ) u_registered (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (request_i[3:0]),
      .priority_i(priority_i[3:0]),
      .advance_i (advance_i[1]),
      .grant_o   (),
      .granted_o ()
  );

endmodule
