// TAP controller of lny_cfg_tap against the state table of IEEE 1149.1
//
// The table and the Capture-IR pattern follow the reference document "JTAG
// and SWD: how microcontroller debug works", section "The TAP state
// machine". The reference below keeps its own state, so the proof compares
// the controller with the table in every cycle. The codes match the
// controller's encoding, which is the only thing taken from the RTL.

module tap_check (
    input logic       tck_i,
    input logic       trst_ni,
    input logic       tms_i,
    input logic [3:0] state_q,
    input logic [4:0] ir_shift_q,
    input logic [4:0] ir_q
);

  typedef enum logic [3:0] {
    TestLogicReset = 4'd0,
    RunTestIdle    = 4'd1,
    SelectDrScan   = 4'd2,
    CaptureDr      = 4'd3,
    ShiftDr        = 4'd4,
    Exit1Dr        = 4'd5,
    PauseDr        = 4'd6,
    Exit2Dr        = 4'd7,
    UpdateDr       = 4'd8,
    SelectIrScan   = 4'd9,
    CaptureIr      = 4'd10,
    ShiftIr        = 4'd11,
    Exit1Ir        = 4'd12,
    PauseIr        = 4'd13,
    Exit2Ir        = 4'd14,
    UpdateIr       = 4'd15
  } tap_state_e;

  localparam logic [4:0] IdCode = 5'b00001;

  // Next state with TMS low and with TMS high
  localparam tap_state_e NextLow[16] = '{
      RunTestIdle,
      RunTestIdle,
      CaptureDr,
      ShiftDr,
      ShiftDr,
      PauseDr,
      PauseDr,
      ShiftDr,
      RunTestIdle,
      CaptureIr,
      ShiftIr,
      ShiftIr,
      PauseIr,
      PauseIr,
      ShiftIr,
      RunTestIdle
  };

  localparam tap_state_e NextHigh[16] = '{
      TestLogicReset,
      SelectDrScan,
      SelectIrScan,
      Exit1Dr,
      Exit1Dr,
      UpdateDr,
      Exit2Dr,
      UpdateDr,
      SelectDrScan,
      TestLogicReset,
      Exit1Ir,
      Exit1Ir,
      UpdateIr,
      Exit2Ir,
      UpdateIr,
      SelectDrScan
  };

  tap_state_e       reference_q;
  tap_state_e       previous_q;
  logic       [2:0] tms_high_q;
  logic             table_ok;
  logic             capture_ir_ok;
  logic             five_high_ok;
  logic             reset_ir_ok;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      reference_q <= TestLogicReset;
      previous_q  <= TestLogicReset;
      tms_high_q  <= '0;
    end else begin
      reference_q <= tms_i ? NextHigh[reference_q] : NextLow[reference_q];
      previous_q  <= reference_q;
      if (!tms_i) tms_high_q <= '0;
      else if (tms_high_q != 3'd5) tms_high_q <= tms_high_q + 1'b1;
    end
  end

  assign table_ok = state_q == reference_q;

  // Capture-IR loads 01 into the two bits nearest TDO
  assign capture_ir_ok = (previous_q != CaptureIr) || (ir_shift_q[1:0] == 2'b01);

  // Five TCK cycles with TMS high reach Test-Logic-Reset from any state
  assign five_high_ok = (tms_high_q != 3'd5) || (state_q == TestLogicReset);

  // Test-Logic-Reset selects IDCODE
  assign reset_ir_ok = (previous_q != TestLogicReset) || (ir_q == IdCode);

`ifdef FORMAL
  always_comb begin
    if (trst_ni) begin
      assert (table_ok);
      assert (capture_ir_ok);
      assert (five_high_ok);
      assert (reset_ir_ok);
    end
  end
`else
  assert property (@(posedge tck_i) disable iff (!trst_ni) table_ok)
  else $error("tap_check: state %0d, the table gives %s", state_q, reference_q.name());

  assert property (@(posedge tck_i) disable iff (!trst_ni) capture_ir_ok)
  else $error("tap_check: Capture-IR loaded %b", ir_shift_q);

  assert property (@(posedge tck_i) disable iff (!trst_ni) five_high_ok)
  else $error("tap_check: five TMS-high cycles did not reach Test-Logic-Reset");

  assert property (@(posedge tck_i) disable iff (!trst_ni) reset_ir_ok)
  else $error("tap_check: Test-Logic-Reset left instruction %b", ir_q);
`endif

endmodule
