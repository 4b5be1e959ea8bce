// Switch allocator: separable, input first, with speculation
//
// Each input picks one VC and each output picks one input. In both stages
// non-speculative requests hide speculative ones, and aged requests go first
// within what is left. A speculative pick counts only if its head also won
// its VC, and a removal of a dropped flit needs no output.

module lny_sw_alloc
  import lny_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic  [PortCount-1:0][VcCount-1:0] request_i,
    input  logic  [PortCount-1:0][VcCount-1:0] nonspec_i,
    input  logic  [PortCount-1:0][VcCount-1:0] drop_i,
    input  logic  [PortCount-1:0][VcCount-1:0] aged_i,
    input  port_e [PortCount-1:0][VcCount-1:0] port_i,
    input  logic  [PortCount-1:0][VcCount-1:0] va_grant_i,
    output logic  [PortCount-1:0]              pick_valid_o,
    output vc_t   [PortCount-1:0]              pick_vc_o,
    output logic  [PortCount-1:0]              success_o
);

  logic  [PortCount-1:0][  VcCount-1:0] input_request;
  logic  [PortCount-1:0][  VcCount-1:0] pick;
  logic  [PortCount-1:0]                pick_nonspec;
  logic  [PortCount-1:0]                pick_drop;
  logic  [PortCount-1:0]                pick_aged;
  logic  [PortCount-1:0]                pick_va;
  port_e [PortCount-1:0]                pick_port;
  logic  [PortCount-1:0][PortCount-1:0] output_request;
  logic  [PortCount-1:0][PortCount-1:0] output_nonspec;
  logic  [PortCount-1:0][PortCount-1:0] output_grant;
  logic  [PortCount-1:0]                output_used;
  logic  [PortCount-1:0]                output_granted;
  logic  [PortCount-1:0]                output_won;

  // Input stage
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_input
    logic [VcCount-1:0] nonspec_request;

    assign nonspec_request = request_i[in_port] & nonspec_i[in_port];
    assign input_request[in_port] = (nonspec_request != '0) ? nonspec_request : request_i[in_port];

    lny_rr_arb #(
        .Count(VcCount)
    ) u_arb (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .request_i (input_request[in_port]),
        .priority_i(aged_i[in_port]),
        .advance_i (success_o[in_port]),
        .grant_o   (pick[in_port]),
        .granted_o (pick_valid_o[in_port])
    );

    always_comb begin
      pick_vc_o[in_port]    = '0;
      pick_nonspec[in_port] = 1'b0;
      pick_drop[in_port]    = 1'b0;
      pick_aged[in_port]    = 1'b0;
      pick_va[in_port]      = 1'b0;
      pick_port[in_port]    = PORT_N;
      for (int vc = 0; vc < VcCount; vc++) begin
        if (pick[in_port][vc]) begin
          pick_vc_o[in_port]    = vc_t'(vc);
          pick_nonspec[in_port] = nonspec_i[in_port][vc];
          pick_drop[in_port]    = drop_i[in_port][vc];
          pick_aged[in_port]    = aged_i[in_port][vc];
          pick_va[in_port]      = va_grant_i[in_port][vc];
          pick_port[in_port]    = port_i[in_port][vc];
        end
      end
    end

    // Only the output this input asked for can grant it
    always_comb begin
      output_won[in_port] = 1'b0;
      for (int out_port = 0; out_port < PortCount; out_port++) begin
        output_won[in_port] |= output_grant[out_port][in_port];
      end
    end
    assign success_o[in_port] = pick_valid_o[in_port] &&
        (pick_drop[in_port] || (output_won[in_port] && (pick_nonspec[in_port] || pick_va[in_port])));
  end

  // Output stage
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_output
    logic [PortCount-1:0] requests;
    logic [PortCount-1:0] nonspec_requests;

    for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_in
      assign output_request[out_port][in_port] = pick_valid_o[in_port] && !pick_drop[in_port] &&
          (pick_port[in_port] == port_e'(out_port));
      assign output_nonspec[out_port][in_port] = output_request[out_port][in_port] &&
          pick_nonspec[in_port];
    end

    assign nonspec_requests = output_nonspec[out_port];
    assign requests = (nonspec_requests != '0) ? nonspec_requests : output_request[out_port];
    assign output_used[out_port] = (output_grant[out_port] & success_o) != '0;

    lny_rr_arb #(
        .Count(PortCount)
    ) u_arb (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .request_i (requests),
        .priority_i(pick_aged),
        .advance_i (output_used[out_port]),
        .grant_o   (output_grant[out_port]),
        .granted_o (output_granted[out_port])
    );
  end

  // Assertions
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_busy
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        output_used[out_port] |-> output_granted[out_port])
    else $error("lny_sw_alloc: output %0d used without a grant", out_port);
  end

  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        output_grant[out_port] & success_o & ~pick_drop
    ))
    else $error("lny_sw_alloc: two flits to output %0d", out_port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (success_o & ~pick_valid_o) == '0)
  else $error("lny_sw_alloc: success without a pick");

endmodule
