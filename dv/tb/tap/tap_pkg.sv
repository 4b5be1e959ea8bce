// Reference TAP model, CFGACC word layout and the register-bus access log

package tap_pkg;

  import lny_pkg::*;

  localparam int Taps = 4;
  localparam int IrBits = 5;
  localparam int CfgaccBits = 48;
  localparam int IdcodeBits = 32;
  localparam int ChainIrBits = Taps * IrBits;

  localparam logic [IrBits-1:0] IrIdcode = 5'b00001;
  localparam logic [IrBits-1:0] IrCfgacc = 5'b01000;
  localparam logic [IrBits-1:0] IrBypass = 5'b11111;
  localparam logic [IrBits-1:0] IrCaptureValue = 5'b00001;

  localparam logic [2:0] AckOk = 3'b001;
  localparam logic [2:0] AckWait = 3'b010;
  localparam logic [2:0] AckFault = 3'b100;

  localparam int TckHalfPs = 10000;
  localparam int CoreHalfPs = 1302;
  localparam int CorePeriodPs = 2 * CoreHalfPs;

  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  localparam int TapStates = 16;

  // Controller transitions on the rising edge of TCK
  function automatic tap_state_e tap_next(tap_state_e state, bit tms);
    case (state)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        return tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms ? UPDATE_IR : SHIFT_IR;
      default:          return tms ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  // Shortest TMS sequence from one state to another, by breadth-first search
  function automatic void tms_path(tap_state_e from, tap_state_e to, ref bit path[$]);
    int         previous[TapStates];
    bit         previous_tms[TapStates];
    tap_state_e frontier[$];
    path.delete();
    foreach (previous[s]) previous[s] = -1;
    previous[int'(from)] = int'(from);
    frontier.push_back(from);
    while (frontier.size() > 0 && previous[int'(to)] < 0) begin
      tap_state_e state;
      state = frontier.pop_front();
      for (int tms = 0; tms < 2; tms++) begin
        tap_state_e next;
        next = tap_next(state, 1'(tms));
        if (previous[int'(next)] < 0) begin
          previous[int'(next)] = int'(state);
          previous_tms[int'(next)] = 1'(tms);
          frontier.push_back(next);
        end
      end
    end
    for (int state = int'(to); state != int'(from); state = previous[state]) begin
      path.push_front(previous_tms[state]);
    end
  endfunction

  // CFGACC word: data, word address, RnW and odd parity over the rest
  function automatic logic [CfgaccBits-1:0] cfgacc_word(logic read, logic [13:0] addr,
                                                        logic [31:0] data);
    logic [CfgaccBits-2:0] body;
    body = {read, addr, data};
    return {~^body, body};
  endfunction

  function automatic logic parity_good(logic [CfgaccBits-1:0] word);
    return ^word == 1'b1;
  endfunction

  // One TAP, bit by bit. CFGACC captures are checked at transaction level,
  // so their bits are marked unknown and carried along the chain with a
  // mask, because the simulator has no x.
  class tap_model;
    tap_state_e             state;
    logic [     IrBits-1:0] ir;
    logic [     IrBits-1:0] ir_shift;
    logic [ CfgaccBits-1:0] dr_shift;
    logic [ CfgaccBits-1:0] dr_known;
    logic [IdcodeBits-1:0] idcode;
    int                     cfgacc_updates;
    logic [ CfgaccBits-1:0] update_word;
    bit                     updated;

    function new(logic [IdcodeBits-1:0] idcode_value);
      idcode = idcode_value;
      cfgacc_updates = 0;
      reset();
    endfunction

    function void reset();
      state = TEST_LOGIC_RESET;
      ir = IrIdcode;
      ir_shift = IrCaptureValue;
      dr_shift = '0;
      dr_known = '0;
      updated = 1'b0;
    endfunction

    function int data_length();
      if (ir == IrIdcode) return IdcodeBits;
      if (ir == IrCfgacc) return CfgaccBits;
      return 1;
    endfunction

    // TDO is low outside the shift states
    function logic tdo();
      if (state == SHIFT_IR) return ir_shift[0];
      if (state == SHIFT_DR) return dr_shift[0];
      return 1'b0;
    endfunction

    function bit tdo_known();
      return state != SHIFT_DR || dr_known[0];
    endfunction

    function void clock(bit tms, logic tdi, bit tdi_known);
      tap_state_e next;
      int length;
      length = data_length();
      case (state)
        CAPTURE_IR: ir_shift = IrCaptureValue;
        SHIFT_IR:   ir_shift = {tdi, ir_shift[IrBits-1:1]};
        CAPTURE_DR: begin
          dr_shift = '0;
          dr_known = '0;
          if (ir == IrIdcode) begin
            dr_shift[IdcodeBits-1:0] = idcode;
            dr_known[IdcodeBits-1:0] = '1;
          end else if (ir != IrCfgacc) begin
            dr_known[0] = 1'b1;
          end
        end
        SHIFT_DR: begin
          dr_shift = dr_shift >> 1;
          dr_known = dr_known >> 1;
          dr_shift[length-1] = tdi;
          dr_known[length-1] = tdi_known;
        end
        default: ;
      endcase
      next = tap_next(state, tms);
      updated = 1'b0;
      if (next == UPDATE_IR) ir = ir_shift;
      if (next == UPDATE_DR && ir == IrCfgacc) begin
        cfgacc_updates++;
        update_word = dr_shift;
        updated = 1'b1;
      end
      if (next == TEST_LOGIC_RESET) ir = IrIdcode;
      state = next;
    endfunction
  endclass

  // The row chain: TDI enters TAP 0, TDO leaves the last TAP
  class tap_chain_model;
    tap_model taps[Taps];

    function new(logic [IdcodeBits-1:0] idcodes[Taps]);
      foreach (taps[t]) taps[t] = new(idcodes[t]);
    endfunction

    function void reset();
      foreach (taps[t]) taps[t].reset();
    endfunction

    function tap_state_e state();
      return taps[0].state;
    endfunction

    // Returns the TDO expected before this rising edge
    function logic clock(bit tms, logic tdi, output bit known);
      logic outputs[Taps];
      bit   output_known[Taps];
      foreach (taps[t]) begin
        outputs[t] = taps[t].tdo();
        output_known[t] = taps[t].tdo_known();
      end
      foreach (taps[t]) begin
        taps[t].clock(tms, (t == 0) ? tdi : outputs[t-1], (t == 0) ? 1'b1 : output_known[t-1]);
      end
      known = output_known[Taps-1];
      return outputs[Taps-1];
    endfunction

    // Bit offset of a TAP's register in a scan, counted from the TDO end
    function int dr_offset(int tap);
      int offset = 0;
      for (int t = tap + 1; t < Taps; t++) offset += taps[t].data_length();
      return offset;
    endfunction

    function int dr_length();
      int length = 0;
      foreach (taps[t]) length += taps[t].data_length();
      return length;
    endfunction
  endclass

  // Register-bus access log, written by the target models
  typedef struct {
    int          tile;
    int          target;
    realtime     start_time;
    realtime     end_time;
    logic        answered;
    logic        write;
    logic [13:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    logic        error;
  } bus_access_t;

  bus_access_t bus_log[$];
  int          forced_latency[Taps];
  realtime     tck_rises[$];

endpackage
