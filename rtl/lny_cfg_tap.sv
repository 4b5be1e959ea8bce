// TAP controller with IDCODE, BYPASS and CFGACC, on TCK
//
// A CFGACC scan becomes one register-bus access. Update-DR toggles the
// request flop and loads the held fields, and the core side answers by
// toggling its acknowledge, which we read back through a synchronizer.
// TAP resets never touch the request side, so they cannot make an edge;
// only the core reset, synchronized to TCK, clears it. The rest of our logic
// sees the core reset through one more synchronizer, so that every flop
// takes the same view of it at an edge, and captures answer from our own
// copy of the core side's answer. A core reset that we see while an answer
// is owed to the debugger, or an Update-DR that finds the core side not
// ready after a capture that said it was, sets a sticky flag of our own,
// which the capture answers as FAULT.

module lny_cfg_tap #(
    parameter lny_pkg::reg_data_t IdCode = 32'h2000_1001
) (
    input  logic               tck_i,
    input  logic               trst_ni,
    input  logic               tms_i,
    input  logic               tdi_i,
    output logic               tdo_o,
    input  logic               core_rst_ni,
    output logic               ready_o,
    output logic               request_o,
    output logic               write_o,
    output lny_pkg::reg_addr_t addr_o,
    output lny_pkg::reg_data_t wdata_o,
    output logic               parity_ok_o,
    input  logic               core_ready_i,
    input  logic               acknowledge_i,
    input  lny_pkg::reg_data_t answer_data_i,
    input  logic               answer_fault_i,
    input  logic               fault_i
);

  import lny_pkg::*;

  localparam int IrBits = 5;
  localparam int DrBits = 48;
  localparam int IdCodeBits = 32;
  localparam int AddrLsb = RegDataBits;
  localparam int ReadBit = AddrLsb + RegAddrBits;
  localparam int AckBits = 3;
  localparam reg_addr_t AddrTapStatus = RegGlobalBase + 14'h000A;

  localparam logic [IrBits-1:0] IrIdCode = 5'b00001;
  localparam logic [IrBits-1:0] IrCfgAcc = 5'b01000;
  localparam logic [IrBits-1:0] IrCapture = 5'b00001;

  localparam logic [AckBits-1:0] AckOk = 3'b001;
  localparam logic [AckBits-1:0] AckWait = 3'b010;
  localparam logic [AckBits-1:0] AckFault = 3'b100;

  typedef enum logic [3:0] {
    StateReset,
    StateIdle,
    StateSelectDr,
    StateCaptureDr,
    StateShiftDr,
    StateExit1Dr,
    StatePauseDr,
    StateExit2Dr,
    StateUpdateDr,
    StateSelectIr,
    StateCaptureIr,
    StateShiftIr,
    StateExit1Ir,
    StatePauseIr,
    StateExit2Ir,
    StateUpdateIr
  } state_e;

  state_e                 state_q;
  state_e                 state_next;
  logic      [IrBits-1:0] ir_shift_q;
  logic      [IrBits-1:0] ir_q;
  logic      [DrBits-1:0] dr_q;
  logic      [DrBits-1:0] dr_shifted;
  logic      [DrBits-1:0] dr_capture;
  logic                   select_idcode;
  logic                   select_cfgacc;
  logic                   capture_wait_q;
  logic                   tdo_q;
  logic                   handshake_rst_n;
  logic                   live_first;
  logic                   handshake_live;
  logic                   acknowledge_sync;
  logic                   core_ready_sync;
  logic                   handshake_ready;
  logic                   request_q;
  logic                   issued_q;
  logic                   reload_q;
  logic                   busy;
  logic                   busy_q;
  logic                   answer_load;
  reg_data_t              answer_data_q;
  logic                   answer_fault_q;
  logic                   wait_answer;
  logic                   update;
  logic                   accept;
  logic                   dropped;
  logic                   accepted_q;
  logic                   delivered_q;
  logic                   answer_owed;
  logic                   deliver;
  logic                   cut_off;
  logic                   cleared;
  logic                   lost_q;

  // Controller
  always_comb begin
    state_next = state_q;
    case (state_q)
      StateReset:     state_next = tms_i ? StateReset : StateIdle;
      StateIdle:      state_next = tms_i ? StateSelectDr : StateIdle;
      StateSelectDr:  state_next = tms_i ? StateSelectIr : StateCaptureDr;
      StateCaptureDr: state_next = tms_i ? StateExit1Dr : StateShiftDr;
      StateShiftDr:   state_next = tms_i ? StateExit1Dr : StateShiftDr;
      StateExit1Dr:   state_next = tms_i ? StateUpdateDr : StatePauseDr;
      StatePauseDr:   state_next = tms_i ? StateExit2Dr : StatePauseDr;
      StateExit2Dr:   state_next = tms_i ? StateUpdateDr : StateShiftDr;
      StateUpdateDr:  state_next = tms_i ? StateSelectDr : StateIdle;
      StateSelectIr:  state_next = tms_i ? StateReset : StateCaptureIr;
      StateCaptureIr: state_next = tms_i ? StateExit1Ir : StateShiftIr;
      StateShiftIr:   state_next = tms_i ? StateExit1Ir : StateShiftIr;
      StateExit1Ir:   state_next = tms_i ? StateUpdateIr : StatePauseIr;
      StatePauseIr:   state_next = tms_i ? StateExit2Ir : StatePauseIr;
      StateExit2Ir:   state_next = tms_i ? StateUpdateIr : StateShiftIr;
      StateUpdateIr:  state_next = tms_i ? StateSelectDr : StateIdle;
      default:        state_next = StateReset;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q <= StateReset;
    end else begin
      state_q <= state_next;
    end
  end

  // Instruction register
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= '0;
    end else if (state_q == StateCaptureIr) begin
      ir_shift_q <= IrCapture;
    end else if (state_q == StateShiftIr) begin
      ir_shift_q <= {tdi_i, ir_shift_q[IrBits-1:1]};
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_q <= IrIdCode;
    end else if (state_q == StateReset) begin
      ir_q <= IrIdCode;
    end else if (state_q == StateUpdateIr) begin
      ir_q <= ir_shift_q;
    end
  end

  assign select_idcode = (ir_q == IrIdCode);
  assign select_cfgacc = (ir_q == IrCfgAcc);

  // Handshake, TCK side. The reset synchronizer clears the request flop
  // and the core side's ready input at once, even with TCK stopped. Every
  // other flop reads the core reset only through the two-stage live copy
  // below, because the reset falls at any time against TCK and flops fed
  // by it through separate paths could take different views at one edge.
  lny_rst_sync u_handshake_rst (
      .clk_i (tck_i),
      .rst_ni(core_rst_ni),
      .rst_no(handshake_rst_n)
  );

  // Live copy of the reset. TRST_N gives the live value, because the
  // request toggle below follows the live copy and TRST_N must not move it.
  lny_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_live_sync (
      .clk_i        (tck_i),
      .rst_ni       (trst_ni),
      .data_i       (handshake_rst_n),
      .first_stage_o(live_first),
      .data_o       (handshake_live)
  );

  lny_sync u_acknowledge_sync (
      .clk_i        (tck_i),
      .rst_ni       (trst_ni),
      .data_i       (acknowledge_i),
      .first_stage_o(),
      .data_o       (acknowledge_sync)
  );

  lny_sync u_core_ready_sync (
      .clk_i        (tck_i),
      .rst_ni       (trst_ni),
      .data_i       (core_ready_i),
      .first_stage_o(),
      .data_o       (core_ready_sync)
  );

  // The core side follows our request for a few cycles after its reset, so
  // an edge made then would be taken as no access at all. We answer WAIT
  // until it reports that it is ready.
  //
  // The core reset also clears the acknowledge, which for an access in
  // flight can look like its completion, and the two synchronizers may
  // resolve that edge one TCK cycle apart. A capture therefore also waits
  // on the first stage of the live copy, which shows a reset no later than
  // the acknowledge synchronizer does. It has settled for a full TCK cycle
  // when the capture reads it, as a second stage would have.
  assign handshake_ready = handshake_live && core_ready_sync;
  assign busy            = (issued_q != acknowledge_sync);
  assign wait_answer     = busy || !handshake_ready || !live_first;

  // Our copy of the core side's answer. It is loaded at every rising edge
  // while an access is in flight, the last time at the edge that sees the
  // acknowledge toggle, when the core side has held it still for a TCK
  // cycle. The core reset cannot change those flops, so the copy is whole
  // at the next capture. They have no reset either, so we copy them only
  // for an access accepted since TRST_N. Any other load (the first after
  // TRST_N, or an access in flight across it) takes the sticky FAULT
  // alone, a bit the core reset may clear at the load. Either value is
  // true, and a capture reads it a TCK cycle later at the earliest. The
  // copy is cleared while the reset is seen, as the sticky FAULT is.
  assign answer_load     = busy || busy_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      answer_data_q  <= '0;
      answer_fault_q <= 1'b0;
    end else if (!handshake_live) begin
      answer_data_q  <= '0;
      answer_fault_q <= 1'b0;
    end else if (answer_load && answer_owed) begin
      answer_data_q  <= answer_data_i;
      answer_fault_q <= answer_fault_i;
    end else if (answer_load) begin
      answer_fault_q <= fault_i;
    end
  end

  // Data registers share one shift register. TDI enters at the top bit of
  // the selected register.
  always_comb begin
    dr_capture = '0;
    if (select_idcode) begin
      dr_capture[IdCodeBits-1:0] = IdCode;
    end else if (select_cfgacc) begin
      dr_capture[AckBits-1:0] = wait_answer ? AckWait :
          ((answer_fault_q || lost_q) ? AckFault : AckOk);
      dr_capture[AckBits+:RegDataBits] = wait_answer ? '0 : answer_data_q;
    end
  end

  always_comb begin
    dr_shifted = dr_q >> 1;
    if (select_idcode) begin
      dr_shifted[IdCodeBits-1] = tdi_i;
    end else if (select_cfgacc) begin
      dr_shifted[DrBits-1] = tdi_i;
    end else begin
      dr_shifted[0] = tdi_i;
    end
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      dr_q           <= '0;
      capture_wait_q <= 1'b1;
    end else if (state_q == StateCaptureDr) begin
      dr_q           <= dr_capture;
      capture_wait_q <= wait_answer;
    end else if (state_q == StateShiftDr) begin
      dr_q <= dr_shifted;
    end
  end

  // TDO changes on the falling edge and is low outside the shift states
  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q <= 1'b0;
    end else if (state_q == StateShiftDr) begin
      tdo_q <= dr_q[0];
    end else if (state_q == StateShiftIr) begin
      tdo_q <= ir_shift_q[0];
    end else begin
      tdo_q <= 1'b0;
    end
  end

  assign tdo_o   = tdo_q;

  // Update-DR starts an access unless this scan's capture answered WAIT.
  // The request and held fields are left alone by TRST_N on purpose.
  assign update  = (state_q == StateUpdateDr) && select_cfgacc && !capture_wait_q;
  assign accept  = update && handshake_ready;
  assign dropped = update && !handshake_ready;

  always_ff @(negedge tck_i or negedge handshake_rst_n) begin
    if (!handshake_rst_n) begin
      request_q <= 1'b0;
    end else if (accept) begin
      request_q <= !request_q;
    end
  end

  // Our own copy of the request toggle, which the reset reaches only
  // through handshake_live. It takes the request flop at the first falling
  // edge after TRST_N and again while the live copy is low, both times
  // when that flop is still. The controller is then still in
  // Test-Logic-Reset or Run-Test/Idle, so no scan uses the reset value.
  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      issued_q <= 1'b0;
      reload_q <= 1'b1;
    end else begin
      reload_q <= 1'b0;
      if (reload_q || !handshake_live) begin
        issued_q <= request_q;
      end else if (accept) begin
        issued_q <= !issued_q;
      end
    end
  end

  always_ff @(negedge tck_i) begin
    if (accept) begin
      wdata_o     <= dr_q[RegDataBits-1:0];
      addr_o      <= dr_q[AddrLsb+:RegAddrBits];
      write_o     <= !dr_q[ReadBit];
      parity_ok_o <= ^dr_q;
    end
  end

  // Lost accesses. The flag is ours alone, because the core reset that
  // loses an access also clears the core side's FAULT. An
  // answer is owed from an accepted Update-DR until a Capture-DR gives it,
  // kept as two toggles so that each changes on its own TCK edge. The flag
  // clears when a CFGACC write of 1 to TAP_STATUS completes, as FAULT
  // does, and on TRST_N.
  assign deliver = (state_q == StateCaptureDr) && select_cfgacc && !wait_answer;
  assign answer_owed = accepted_q != delivered_q;
  assign cut_off = !handshake_live && answer_owed;
  assign cleared     = handshake_live && busy_q && !busy && write_o && parity_ok_o &&
      (addr_o == AddrTapStatus) && wdata_o[0];

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      delivered_q <= 1'b0;
    end else if (deliver) begin
      delivered_q <= accepted_q;
    end
  end

  // busy_q also rises at the first falling edge after TRST_N, so that the
  // copy of FAULT, which TRST_N cleared, is loaded again from a core side
  // that may be idle with FAULT set
  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      accepted_q <= 1'b0;
      busy_q     <= 1'b0;
      lost_q     <= 1'b0;
    end else begin
      if (accept) accepted_q <= !accepted_q;
      busy_q <= handshake_live && (busy || accept || reload_q);
      if (dropped || cut_off) begin
        lost_q <= 1'b1;
      end else if (cleared) begin
        lost_q <= 1'b0;
      end
    end
  end

  assign request_o = request_q;
  assign ready_o   = handshake_rst_n;

  // Assertions
  assert property (@(negedge tck_i) disable iff (!handshake_live) accept |-> !busy)
  else $error("lny_cfg_tap: access accepted while the previous one is in flight");

  assert property (@(negedge tck_i) disable iff (!trst_ni) dropped |=> lost_q)
  else $error("lny_cfg_tap: dropped Update-DR not recorded");

  assert property (@(posedge tck_i) disable iff (!trst_ni) reload_q |-> state_q == StateReset)
  else $error("lny_cfg_tap: controller left Test-Logic-Reset before the request copy was loaded");

  // TRST_N between the two edges clears the copy
  assert property (@(posedge tck_i) disable iff (!trst_ni)
      handshake_live && !answer_load |=> $stable(
      {answer_data_q, answer_fault_q}
  ) || ({answer_data_q, answer_fault_q} == '0))
  else $error("lny_cfg_tap: answer copy changed with no access in flight");

  assert property (@(posedge tck_i) disable iff (!trst_ni)
      !(handshake_live && answer_load && answer_owed) |=> $stable(
      answer_data_q
  ) || (answer_data_q == '0))
  else $error("lny_cfg_tap: read data copied for an access not accepted since TRST_N");

  assert property (@(posedge tck_i) disable iff (!trst_ni)
      deliver |-> live_first && handshake_live && core_ready_sync && !busy)
  else $error("lny_cfg_tap: capture answered while a reset or an access may be in progress");

  assert property (@(posedge tck_i) disable iff (!trst_ni)
      deliver |-> (dr_capture[AckBits+:RegDataBits] == answer_data_q) &&
      (dr_capture[AckBits-1:0] == ((answer_fault_q || lost_q) ? AckFault : AckOk)))
  else $error("lny_cfg_tap: capture answer not taken from the TCK copy");

endmodule
