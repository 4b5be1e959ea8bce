// Grant properties of lny_sw_alloc, bound into every instance

module sw_alloc_check
  import lny_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic      [PortCount-1:0][VcCount-1:0] request_i,
    input logic      [PortCount-1:0]              out_open_i,
    input logic      [PortCount-1:0]              in_block_i,
    input logic      [PortCount-1:0][VcCount-1:0] drop_i,
    input port_set_t [PortCount-1:0][VcCount-1:0] port_i,
    input logic      [PortCount-1:0]              pick_valid_o,
    input logic      [PortCount-1:0][VcCount-1:0] pick_o,
    input logic      [PortCount-1:0]              success_o,
    input logic      [PortCount-1:0][PortCount-1:0] output_grant
);

  // A flit leaves input i for output o when the input succeeds, its pick
  // is not a drop and output o granted it
  logic [PortCount-1:0][PortCount-1:0] sends;
  logic [PortCount-1:0]                pick_drop;
  port_set_t [PortCount-1:0]           pick_port;

  always_comb begin
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      pick_drop[in_port] = (pick_o[in_port] & drop_i[in_port]) != '0;
      pick_port[in_port] = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        if (pick_o[in_port][vc]) pick_port[in_port] |= port_i[in_port][vc];
      end
      for (int out_port = 0; out_port < PortCount; out_port++) begin
        sends[out_port][in_port] = success_o[in_port] && !pick_drop[in_port] &&
            output_grant[out_port][in_port];
      end
    end
  end

  function automatic logic at_most_one(logic [PortCount-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic vc_at_most_one(logic [VcCount-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  logic one_per_output;
  logic one_per_input;
  logic one_pick;
  logic picked_requester;
  logic sent_as_asked;
  logic blocked_idle;

  always_comb begin
    one_per_output   = 1'b1;
    one_per_input    = 1'b1;
    one_pick         = 1'b1;
    picked_requester = 1'b1;
    sent_as_asked    = 1'b1;
    blocked_idle     = (success_o & in_block_i) == '0;
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      one_per_output &= at_most_one(sends[out_port]);
    end
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      logic [PortCount-1:0] outputs;
      for (int out_port = 0; out_port < PortCount; out_port++) begin
        outputs[out_port] = sends[out_port][in_port];
        if (sends[out_port][in_port] && !(pick_port[in_port][out_port] && out_open_i[out_port])) begin
          sent_as_asked = 1'b0;
        end
      end
      one_per_input &= at_most_one(outputs);
      one_pick &= vc_at_most_one(pick_o[in_port]) && (pick_valid_o[in_port] == (pick_o[in_port] != '0));
      if ((pick_o[in_port] & ~request_i[in_port]) != '0) picked_requester = 1'b0;
      if (success_o[in_port] && !pick_valid_o[in_port]) picked_requester = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (one_per_output);
      assert (one_per_input);
      assert (one_pick);
      assert (picked_requester);
      assert (sent_as_asked);
      assert (blocked_idle);
    end
  end

  // Reach: two flits granted in one cycle
  always_comb begin
    if (rst_ni) cover ((success_o & (success_o - 1'b1)) != '0);
  end
`else
  cover property (@(posedge clk_i) disable iff (!rst_ni) (success_o & (success_o - 1'b1)) != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) one_per_output)
  else $error("sw_alloc_check: two flits granted to one output");

  assert property (@(posedge clk_i) disable iff (!rst_ni) one_per_input)
  else $error("sw_alloc_check: one input granted by two outputs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) one_pick)
  else $error("sw_alloc_check: an input picked two VCs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) picked_requester)
  else $error("sw_alloc_check: grant without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_as_asked)
  else $error("sw_alloc_check: flit granted to an output it did not ask for or that is closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) blocked_idle)
  else $error("sw_alloc_check: grant to an input held for a scheduled flit");
`endif

endmodule
