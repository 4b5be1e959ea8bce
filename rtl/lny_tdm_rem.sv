// Bit-serial remainder of a time value by a slot-table length
//
// A start loads the dividend and the divisor, and we then shift in one
// dividend bit per cycle from the top, keeping the partial remainder below
// the divisor by one compare and subtract. The result is valid from the
// cycle after the last step until the next start.

module lny_tdm_rem #(
    parameter  int ValueBits = 64,
    parameter  int RemBits   = 8,
    localparam int StepBits  = $clog2(ValueBits + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [ValueBits-1:0] value_i,
    input  logic [  RemBits-1:0] divisor_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [  RemBits-1:0] remainder_o
);

  localparam logic [StepBits-1:0] LastStep = 1;
  localparam logic [StepBits-1:0] AllSteps = StepBits'(ValueBits);

  logic [ValueBits-1:0] value_q;
  logic [  RemBits-1:0] divisor_q;
  logic [  RemBits-1:0] remainder_q;
  logic [ StepBits-1:0] steps_q;
  logic                 done_q;
  logic [    RemBits:0] doubled;
  logic [  RemBits-1:0] reduced;

  // One step
  assign doubled = {remainder_q, value_q[ValueBits-1]};
  assign reduced = (doubled >= {1'b0, divisor_q}) ? RemBits'(doubled - {1'b0, divisor_q}) :
      RemBits'(doubled);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q     <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      steps_q     <= '0;
      done_q      <= 1'b0;
    end else if (start_i) begin
      value_q     <= value_i;
      divisor_q   <= divisor_i;
      remainder_q <= '0;
      steps_q     <= AllSteps;
      done_q      <= 1'b0;
    end else if (steps_q != '0) begin
      value_q     <= value_q << 1;
      remainder_q <= reduced;
      steps_q     <= steps_q - 1'b1;
      done_q      <= steps_q == LastStep;
    end else begin
      done_q <= 1'b0;
    end
  end

  assign busy_o      = steps_q != '0;
  assign done_o      = done_q;
  assign remainder_o = remainder_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (divisor_i != '0))
  else $error("lny_tdm_rem: divisor of zero");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> (remainder_q < divisor_q))
  else $error("lny_tdm_rem: partial remainder not below the divisor");

endmodule
