// AXI4 channel bundle with protocol checks on both sides

interface ni_axi_if #(
    parameter type axi_req_t    = lny_pkg::axi_req_t,
    parameter type axi_rsp_t    = lny_pkg::axi_rsp_t,
    parameter bit  DutIsManager = 1'b0
) (
    input logic clk_i,
    input logic rst_ni
);

  axi_req_t req;
  axi_rsp_t rsp;

  function automatic void failed(string message);
    $error("%m: %s", message);
    ni_tb_status_pkg::note_failure();
  endfunction

  // Valid and payload hold until ready
  property hold_p(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(payload);
  endproperty

  assert property (hold_p(req.aw_valid, rsp.aw_ready, 1024'(req.aw)))
  else failed("AW dropped or changed before AWREADY");
  assert property (hold_p(req.w_valid, rsp.w_ready, 1024'(req.w)))
  else failed("W dropped or changed before WREADY");
  assert property (hold_p(req.ar_valid, rsp.ar_ready, 1024'(req.ar)))
  else failed("AR dropped or changed before ARREADY");
  assert property (hold_p(rsp.b_valid, req.b_ready, 1024'(rsp.b)))
  else failed("B dropped or changed before BREADY");
  assert property (hold_p(rsp.r_valid, req.r_ready, 1024'(rsp.r)))
  else failed("R dropped or changed before RREADY");

  // Nothing offered in reset, nothing accepted in reset or the cycle after
  if (DutIsManager) begin : g_manager_checks
    assert property (@(posedge clk_i) !rst_ni |-> !req.aw_valid && !req.w_valid && !req.ar_valid)
    else failed("request valid during reset");
    assert property (@(posedge clk_i) !rst_ni || $rose(rst_ni) |-> !req.b_ready && !req.r_ready)
    else failed("response ready during reset or the first cycle after");
  end else begin : g_subordinate_checks
    assert property (@(posedge clk_i) !rst_ni || $rose(rst_ni) |->
        !rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready)
    else failed("request ready during reset or the first cycle after");
    assert property (@(posedge clk_i) !rst_ni |-> !rsp.b_valid && !rsp.r_valid)
    else failed("response valid during reset");
  end

  // Known handshakes outside reset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({req.aw_valid, req.w_valid, req.ar_valid, req.b_ready, req.r_ready,
                   rsp.aw_ready, rsp.w_ready, rsp.ar_ready, rsp.b_valid, rsp.r_valid}))
  else failed("X on a handshake signal");

endinterface
