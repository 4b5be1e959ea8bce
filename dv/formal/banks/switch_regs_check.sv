// Bank write properties of lny_switch_regs

module switch_regs_check
  import lny_pkg::*;
#(
    parameter int TurnBits = MeshPorts * MeshPorts
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [1:0]                  bank_live_i,
    input logic                        table_write_o,
    input logic                        table_write_bank_o,
    input logic [1:0][TurnBits-1:0]    turn_request_q,
    input logic [1:0][TurnBits-1:0]    turn_response_q
);

  logic [1:0][TurnBits-1:0] turn_request_past_q;
  logic [1:0][TurnBits-1:0] turn_response_past_q;
  logic [1:0]               live_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_request_past_q  <= '0;
      turn_response_past_q <= '0;
      live_past_q          <= '0;
    end else begin
      turn_request_past_q  <= turn_request_q;
      turn_response_past_q <= turn_response_q;
      live_past_q          <= bank_live_i;
    end
  end

  // A table write lands in a bank that is not live in the cycle it lands,
  // and a turn mask changes only in a bank that was not live as it was
  // written
  logic table_to_idle;
  logic turn_to_idle;

  assign table_to_idle = !table_write_o || !bank_live_i[table_write_bank_o];

  always_comb begin
    turn_to_idle = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      if ((turn_request_q[bank] != turn_request_past_q[bank] ||
           turn_response_q[bank] != turn_response_past_q[bank]) && live_past_q[bank]) begin
        turn_to_idle = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (table_to_idle);
      assert (turn_to_idle);
    end
  end

  // Reach: a table write landing while the other bank is live
  always_comb begin
    if (rst_ni) cover (table_write_o && bank_live_i != '0);
  end
`else
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_write_o && bank_live_i != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) table_to_idle)
  else $error("switch_regs_check: table write landed in live bank %0d", table_write_bank_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) turn_to_idle)
  else $error("switch_regs_check: turn mask of a live bank changed");
`endif

endmodule
