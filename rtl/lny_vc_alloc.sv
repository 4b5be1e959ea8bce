// VC allocator: one round-robin arbiter per output VC
//
// Each head names exactly one output VC, so input-first selection has
// already happened in lny_alloc. Requests between VCs of different classes
// are constant zero and drop out in synthesis.

module lny_vc_alloc
  import lny_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [PortCount-1:0][VcCount-1:0] request_i,
    input  port_set_t [PortCount-1:0][VcCount-1:0] port_i,
    input  vc_t       [PortCount-1:0][VcCount-1:0] vc_i,
    input  logic      [PortCount-1:0][VcCount-1:0] aged_i,
    output logic      [PortCount-1:0][VcCount-1:0] grant_o
);

  localparam int Requesters = PortCount * VcCount;

  typedef logic [Requesters-1:0] requesters_t;
  typedef logic [PortCount-1:0][VcCount-1:0] grid_t;

  requesters_t                              aged;
  requesters_t [PortCount-1:0][VcCount-1:0] requests;
  requesters_t [PortCount-1:0][VcCount-1:0] grants;
  logic        [PortCount-1:0][VcCount-1:0] granted;

  function automatic logic same_class(vc_t in_vc, vc_t out_vc);
    return (vc_is_sched(in_vc) == vc_is_sched(out_vc)) && (vc_class(in_vc) == vc_class(out_vc));
  endfunction

  assign aged = requesters_t'(aged_i);

  // Arbiter per output VC
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_port
    for (genvar out_vc = 0; out_vc < VcCount; out_vc++) begin : g_vc
      for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_in_port
        for (genvar in_vc = 0; in_vc < VcCount; in_vc++) begin : g_in_vc
          if (same_class(vc_t'(in_vc), vc_t'(out_vc))) begin : g_match
            assign requests[out_port][out_vc][in_port*VcCount+in_vc] =
                request_i[in_port][in_vc] && port_i[in_port][in_vc][out_port] &&
                (vc_i[in_port][in_vc] == vc_t'(out_vc));
          end else begin : g_other
            assign requests[out_port][out_vc][in_port*VcCount+in_vc] = 1'b0;
          end
        end
      end

      lny_rr_arb #(
          .Count(Requesters)
      ) u_arb (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .request_i (requests[out_port][out_vc]),
          .priority_i(aged),
          .advance_i (1'b1),
          .grant_o   (grants[out_port][out_vc]),
          .granted_o (granted[out_port][out_vc])
      );
    end
  end

  // Grants back to the heads
  always_comb begin
    requesters_t all_grants;
    all_grants = '0;
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      for (int out_vc = 0; out_vc < VcCount; out_vc++) begin
        all_grants |= grants[out_port][out_vc];
      end
    end
    grant_o = grid_t'(all_grants);
  end

  // Assertions
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_check
    for (genvar out_vc = 0; out_vc < VcCount; out_vc++) begin : g_vc
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          granted[out_port][out_vc] == (requests[out_port][out_vc] != '0))
      else $error("lny_vc_alloc: output VC %0d of port %0d idle with requests", out_vc, out_port);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0)
  else $error("lny_vc_alloc: grant without request");

endmodule
