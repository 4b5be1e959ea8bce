// Core side of the TAP handshake: one register-bus access per request edge
//
// The request toggle arrives through a synchronizer, and the held fields are
// read directly because the TAP keeps them still until our acknowledge
// matches. Until the TCK side has left reset our acknowledge follows the
// request instead. Both are 0 then in silicon, but with TCK stopped a
// simulation may never apply the reset to the request flop, and following
// it keeps such a start from looking like a request edge. We tell the TCK
// side when we stop following, so that it makes no edge before. The answer
// (read data and FAULT after the access) is held in flops that the core
// reset never touches and changes only in the cycle the acknowledge
// toggles, so the TCK side may copy it once it has seen that toggle.

module lny_cfg_tap_core #(
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               ready_i,
    input  logic               request_i,
    input  logic               write_i,
    input  lny_pkg::reg_addr_t addr_i,
    input  lny_pkg::reg_data_t wdata_i,
    input  logic               parity_ok_i,
    output logic               core_ready_o,
    output logic               acknowledge_o,
    output lny_pkg::reg_data_t answer_data_o,
    output logic               answer_fault_o,
    output logic               fault_o,
    output reg_req_t           bus_req_o,
    input  reg_rsp_t           bus_rsp_i
);

  import lny_pkg::*;

  // TAP_STATUS in the global block; bit 0 written as 1 clears FAULT
  localparam reg_addr_t AddrTapStatus = RegGlobalBase + 14'h000A;

  logic            ready_sync;
  logic      [1:0] settle_q;
  logic            follow;
  logic            request_sync;
  logic            pending;
  logic            done;
  logic            failed;
  logic            clear;
  logic            acknowledge_q;
  logic            core_ready_q;
  logic            fault_next;
  logic            fault_q;
  reg_data_t       answer_data_q;
  logic            answer_fault_q;

  lny_sync u_request_sync (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .data_i       (request_i),
      .first_stage_o(),
      .data_o       (request_sync)
  );

  lny_sync u_ready_sync (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .data_i       (ready_i),
      .first_stage_o(),
      .data_o       (ready_sync)
  );

  // The request synchronizer needs two cycles after reset to show the TCK
  // side's value, so we follow it for three
  assign follow     = !ready_sync || (settle_q != 2'd3);
  assign pending    = !follow && (request_sync != acknowledge_q);

  // A parity error completes at once and never reaches the bus
  assign done       = pending && (!parity_ok_i || bus_rsp_i.ready);
  assign failed     = !parity_ok_i || bus_rsp_i.error;
  assign clear      = !failed && write_i && (addr_i == AddrTapStatus) && wdata_i[0];
  assign fault_next = clear ? 1'b0 : (fault_q || failed);

  always_comb begin
    bus_req_o       = '0;
    bus_req_o.valid = pending && parity_ok_i;
    bus_req_o.write = write_i;
    bus_req_o.addr  = addr_i;
    bus_req_o.wdata = wdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != 2'd3) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  // Ready for request edges, from a flop because the TCK side synchronizes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_ready_q <= 1'b0;
    end else begin
      core_ready_q <= !follow;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acknowledge_q <= 1'b0;
      fault_q       <= 1'b0;
    end else if (follow) begin
      acknowledge_q <= request_sync;
    end else if (done) begin
      acknowledge_q <= !acknowledge_q;
      fault_q       <= fault_next;
    end
  end

  // Answer for the TCK side. No reset, because the TAP copies these flops
  // at a TCK edge that a core reset may hit. A reset that starts at the
  // loading edge may leave a mix of bits, but it clears the acknowledge as
  // well, so that access is never answered OK. FAULT here is the sticky
  // flag after this access, so the access's own failure always shows.
  always_ff @(posedge clk_i) begin
    if (done) begin
      answer_data_q  <= (failed || write_i) ? '0 : bus_rsp_i.rdata;
      answer_fault_q <= fault_next;
    end
  end

  assign core_ready_o   = core_ready_q;
  assign acknowledge_o  = acknowledge_q;
  assign answer_data_o  = answer_data_q;
  assign answer_fault_o = answer_fault_q;
  assign fault_o        = fault_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_ready_q |-> !follow)
  else $error("lny_cfg_tap_core: ready reported while following the request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !done |=> $stable(
      {answer_data_q, answer_fault_q}
  ))
  else $error("lny_cfg_tap_core: answer changed without an acknowledge toggle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_rsp_i.ready |-> bus_req_o.valid)
  else $error("lny_cfg_tap_core: bus answer without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_req_o.valid && !bus_rsp_i.ready |=> $stable(
      bus_req_o
  ))
  else $error("lny_cfg_tap_core: held fields changed during an access");

endmodule
