// VC allocator: one round-robin arbiter per output VC
//
// Only the head that the switch allocator's input arbiter picked at an input
// takes part, so each output VC chooses among at most one head per input.
// The picked head names one output port and VC, always of its own class.

module lny_vc_alloc
  import lny_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic [PortCount-1:0][PortCount-1:0][VcCount-1:0] request_i,
    input  logic [PortCount-1:0]                             aged_i,
    output logic [PortCount-1:0]                             grant_o,
    output logic [PortCount-1:0][  VcCount-1:0]              taken_o
);

  logic [PortCount-1:0][VcCount-1:0][PortCount-1:0] requests;
  logic [PortCount-1:0]                             asking;
  logic [PortCount-1:0][VcCount-1:0][PortCount-1:0] grants;

  // Arbiter per output VC
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_port
    for (genvar out_vc = 0; out_vc < VcCount; out_vc++) begin : g_vc
      for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_in_port
        assign requests[out_port][out_vc][in_port] = request_i[in_port][out_port][out_vc];
      end

      lny_rr_arb #(
          .Count(PortCount)
      ) u_arb (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .request_i (requests[out_port][out_vc]),
          .priority_i(aged_i),
          .advance_i (1'b1),
          .grant_o   (grants[out_port][out_vc]),
          .granted_o (taken_o[out_port][out_vc])
      );
    end
  end

  // Grants back to the inputs
  always_comb begin
    grant_o = '0;
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      for (int out_vc = 0; out_vc < VcCount; out_vc++) begin
        grant_o |= grants[out_port][out_vc];
      end
    end
  end

  // Assertions
  for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_check
    assign asking[in_port] = request_i[in_port] != '0;

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(request_i[in_port]))
    else $error("lny_vc_alloc: input %0d asks for more than one output VC", in_port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~asking) == '0)
  else $error("lny_vc_alloc: grant without request");

endmodule
