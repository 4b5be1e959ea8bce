// Registered answer of a register block inside the configuration unit

module lny_cfg_answer #(
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               write_i,
    input  logic               error_i,
    input  lny_pkg::reg_data_t rdata_i,
    output logic               access_o,
    output reg_rsp_t           reg_rsp_o
);

  reg_rsp_t reg_rsp_q;

  // Valid is still high in the cycle of ready, and that is no new access
  assign access_o = valid_i && !reg_rsp_q.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
    end else begin
      reg_rsp_q.ready <= access_o;
      if (access_o) begin
        reg_rsp_q.error <= error_i;
        reg_rsp_q.rdata <= (write_i || error_i) ? '0 : rdata_i;
      end
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_q.ready |-> valid_i)
  else $error("lny_cfg_answer: answer without a request");

endmodule
