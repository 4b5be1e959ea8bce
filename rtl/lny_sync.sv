// Two-flop synchronizer

module lny_sync #(
    parameter int               Width      = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] first_stage_o,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] first_q;
  logic [Width-1:0] second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= ResetValue;
      second_q <= ResetValue;
    end else begin
      first_q  <= data_i;
      second_q <= first_q;
    end
  end

  // The first stage can be metastable after data_i changes, so a reader
  // must sample it at the next edge of clk_i, as the second stage does.
  assign first_stage_o = first_q;
  assign data_o        = second_q;

endmodule
