// Switch allocator: separable, input first, with speculation
//
// Each input picks one VC and each output picks one input. In both stages
// non-speculative requests hide speculative ones, and aged requests go first
// within what is left. A speculative pick is a head, which takes its output
// VC with the output, and a removal of a dropped flit needs no output. Outputs that are
// not ready and inputs held by scheduled flits are masked here, after the
// input arbiters. The round-robin pointers move one cycle after a grant, so
// the grant ends in few flops.

module lny_sw_alloc
  import lny_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [PortCount-1:0][VcCount-1:0] request_i,
    input  logic      [PortCount-1:0]              out_open_i,
    input  logic      [PortCount-1:0]              in_block_i,
    input  logic      [PortCount-1:0][VcCount-1:0] nonspec_i,
    input  logic      [PortCount-1:0][VcCount-1:0] drop_i,
    input  logic      [PortCount-1:0][VcCount-1:0] aged_i,
    input  port_set_t [PortCount-1:0][VcCount-1:0] port_i,
    output logic      [PortCount-1:0]              pick_valid_o,
    output logic      [PortCount-1:0][VcCount-1:0] pick_o,
    output logic      [PortCount-1:0]              success_o
);

  logic      [PortCount-1:0][  VcCount-1:0] input_request;
  logic      [PortCount-1:0]                pick_nonspec;
  logic      [PortCount-1:0]                pick_drop;
  logic      [PortCount-1:0]                pick_aged;
  port_set_t [PortCount-1:0]                pick_port;
  logic      [PortCount-1:0][PortCount-1:0] output_request;
  logic      [PortCount-1:0][PortCount-1:0] output_nonspec;
  logic      [PortCount-1:0][PortCount-1:0] output_grant;
  logic      [PortCount-1:0]                output_used;
  logic      [PortCount-1:0]                output_granted;
  logic      [PortCount-1:0]                output_won;
  logic      [PortCount-1:0]                success_q;
  logic      [PortCount-1:0][PortCount-1:0] output_grant_q;
  logic      [PortCount-1:0]                output_used_q;

  // Input stage
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_input
    logic [VcCount-1:0] nonspec_request;

    assign nonspec_request = request_i[in_port] & nonspec_i[in_port];
    assign input_request[in_port] = (nonspec_request != '0) ? nonspec_request : request_i[in_port];

    lny_rr_arb #(
        .Count            (VcCount),
        .RegisteredAdvance(1'b1)
    ) u_arb (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .request_i (input_request[in_port]),
        .priority_i(aged_i[in_port]),
        .advance_i (success_q[in_port]),
        .grant_o   (pick_o[in_port]),
        .granted_o (pick_valid_o[in_port])
    );

    always_comb begin
      pick_nonspec[in_port] = 1'b0;
      pick_drop[in_port]    = 1'b0;
      pick_aged[in_port]    = 1'b0;
      pick_port[in_port]    = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        pick_nonspec[in_port] |= pick_o[in_port][vc] && nonspec_i[in_port][vc];
        pick_drop[in_port] |= pick_o[in_port][vc] && drop_i[in_port][vc];
        pick_aged[in_port] |= pick_o[in_port][vc] && aged_i[in_port][vc];
        pick_port[in_port] |= pick_o[in_port][vc] ? port_i[in_port][vc] : '0;
      end
    end

    // Only the output this input asked for can grant it
    always_comb begin
      output_won[in_port] = 1'b0;
      for (int out_port = 0; out_port < PortCount; out_port++) begin
        output_won[in_port] |= output_grant[out_port][in_port];
      end
    end
    assign success_o[in_port] = pick_valid_o[in_port] && !in_block_i[in_port] &&
        (pick_drop[in_port] || output_won[in_port]);
  end

  // Output stage
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_output
    logic [PortCount-1:0] requests;
    logic [PortCount-1:0] nonspec_requests;

    for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_in
      assign output_request[out_port][in_port] = pick_valid_o[in_port] && !pick_drop[in_port] &&
          pick_port[in_port][out_port] && out_open_i[out_port] && !in_block_i[in_port];
      assign output_nonspec[out_port][in_port] = output_request[out_port][in_port] &&
          pick_nonspec[in_port];
    end

    assign nonspec_requests = output_nonspec[out_port];
    assign requests = (nonspec_requests != '0) ? nonspec_requests : output_request[out_port];
    assign output_used[out_port] = (output_grant[out_port] & success_o) != '0;

    lny_rr_arb #(
        .Count            (PortCount),
        .RegisteredAdvance(1'b1)
    ) u_arb (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .request_i (requests),
        .priority_i(pick_aged),
        .advance_i (output_used_q[out_port]),
        .grant_o   (output_grant[out_port]),
        .granted_o (output_granted[out_port])
    );
  end

  // Grants of the previous cycle, which move the round-robin pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      success_q      <= '0;
      output_grant_q <= '0;
    end else begin
      success_q      <= success_o;
      output_grant_q <= output_grant;
    end
  end

  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_used
    assign output_used_q[out_port] = (output_grant_q[out_port] & success_q) != '0;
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
