// Proof top: lny_fifo at depths 3 and 4 with free inputs, reset first

module fifo_top (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] push_i,
    input logic [1:0] pop_i,
    input logic [3:0] data_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  lny_fifo #(
      .Depth (3),
      .data_t(logic [3:0])
  ) u_depth3 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i[0]),
      .data_i (data_i),
      .full_o (),
      .pop_i  (pop_i[0]),
      .data_o (),
      .empty_o(),
      .count_o()
  );

  lny_fifo #(
      .Depth (4),
      .data_t(logic [3:0])
  ) u_depth4 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i[1]),
      .data_i (data_i),
      .full_o (),
      .pop_i  (pop_i[1]),
      .data_o (),
      .empty_o(),
      .count_o()
  );

endmodule
