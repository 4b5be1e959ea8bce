// Router side of one NI

interface ni_net_if #(
    parameter type flit_t = lny_pkg::flit_t,
    parameter type head_t = lny_pkg::head_t
) (
    input logic clk_i,
    input logic rst_ni
);

  logic             inject_valid;
  flit_t            inject_flit;
  lny_pkg::credit_t inject_credit;
  logic             eject_valid;
  flit_t            eject_flit;
  lny_pkg::credit_t eject_credit;
  logic             guard_error_valid;
  head_t            guard_error_head;
  logic             guard_error_ready;
  lny_pkg::vc_occupancy_t reservation;
  logic             epoch;
  logic [lny_pkg::TimeBits-1:0] time_value;
  bit               responses_keep_epoch;

  function automatic void failed(string message);
    $error("%m: %s", message);
    ni_tb_status_pkg::note_failure();
  endfunction

  assert property (@(posedge clk_i) !rst_ni |-> !inject_valid)
  else failed("inject_valid during reset");

  assert property (@(posedge clk_i) !rst_ni || $rose(rst_ni) |-> !guard_error_ready)
  else failed("guard_error_ready during reset or the first cycle after");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({inject_valid, eject_credit.valid, guard_error_ready}))
  else failed("X on a network handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_valid |-> !$isunknown(inject_flit) && inject_flit.vc < lny_pkg::VcCount)
  else failed($sformatf("injected flit on VC %0d or with X", inject_flit.vc));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eject_credit.valid |-> eject_credit.vc < lny_pkg::VcCount)
  else failed($sformatf("eject credit for VC %0d", eject_credit.vc));

endinterface
