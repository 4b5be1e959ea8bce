// Time base registers: word addresses 0x0400 to 0x05FF

module lny_time_regs
  import lny_pkg::*;
#(
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  reg_req_t                                            reg_req_i,
    output reg_rsp_t                                            reg_rsp_o,
    input  reg_req_t                                            ni_reg_req_i,
    // Only ready and error of the NI's answer are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_rsp_t                                            ni_reg_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [      TimeBits-1:0]                    time_i,
    input  logic                                                time_valid_i,
    input  logic                                                epoch_i,
    input  logic                                                armed_i,
    input  logic                                                draining_i,
    input  logic                                                released_i,
    input  logic                                                locked_i,
    input  logic                                                commit_near_i,
    input  logic                                                old_heads_i,
    input  logic signed [ PhaseFineBits-1:0]                    phase_i,
    input  logic        [               2:0]                    parent_i,
    input  logic        [GenerationBits-1:0]                    generation_i,
    input  logic        [               1:0][HeadCountBits-1:0] heads_i,
    input  logic                                                received_i,
    input  logic                                                lost_i,
    input  logic                                                stepped_i,
    output logic                                                root_o,
    output logic                                                flood_o,
    output logic        [ PhaseFineBits-1:0]                    cut_o,
    output logic                                                load_o,
    output logic        [      TimeBits-1:0]                    load_value_o,
    output logic                                                disarm_o,
    output logic                                                epoch_write_o,
    output logic                                                epoch_value_o,
    output logic                                                arm_o,
    output logic        [      TimeBits-1:0]                    commit_last_o,
    output logic        [   RegDataBits-1:0]                    drain_o
);

  localparam int WordOffsetBits = 9;
  localparam int SectionBits = 16;
  localparam int Sections = TimeBits / SectionBits;
  localparam int LeadLowBits = $clog2(CommitLead);
  localparam logic [RegDataBits-1:0] DrainReset = 32'h0002_0000;
  localparam logic [23:0] NiTimeoutReset = 24'h01_0000;
  localparam logic [PhaseFineBits-1:0] CutReset = PhaseFineBits'(128);
  localparam logic [PhaseFineBits-1:0] CutHigh = PhaseFineBits'(256);

  typedef enum logic [WordOffsetBits-1:0] {
    ADDR_ROOT       = 9'h000,
    ADDR_CUT        = 9'h001,
    ADDR_TIME_LO    = 9'h002,
    ADDR_TIME_HI    = 9'h003,
    ADDR_LOAD_LO    = 9'h004,
    ADDR_LOAD_HI    = 9'h005,
    ADDR_COMMAND    = 9'h006,
    ADDR_STATUS     = 9'h007,
    ADDR_PHASE      = 9'h008,
    ADDR_EPOCH      = 9'h009,
    ADDR_COMMIT_LO  = 9'h00A,
    ADDR_COMMIT_HI  = 9'h00B,
    ADDR_COMMIT_ARM = 9'h00C,
    ADDR_DRAIN      = 9'h00D,
    ADDR_HEADS      = 9'h00E,
    ADDR_SYNCS      = 9'h00F
  } register_e;

  logic                                          in_block;
  logic                                          access;
  logic      [WordOffsetBits-1:0]                offset;
  reg_data_t                                     read_data;
  logic                                          error;
  logic                                          write_ok;
  logic                                          write;
  logic      [      TimeBits-1:0]                commit_time;
  logic      [      Sections-1:0][SectionBits:0] lead;
  logic      [      Sections-1:0]                lead_zero;
  logic      [      Sections-1:1]                lead_one;
  logic      [      Sections-1:0]                borrow_in;
  logic      [      Sections-1:1]                joined_zero;
  logic      [   SectionBits-1:0]                lead_top;
  logic                                          lead_negative;
  logic                                          lead_ok;
  logic      [      TimeBits-1:0]                lead_value;
  logic                                          ni_timeout_write;

  logic                                          root_q;
  logic      [ PhaseFineBits-1:0]                cut_q;
  logic      [   RegDataBits-1:0]                time_high_q;
  logic      [      TimeBits-1:0]                load_value_q;
  logic                                          load_q;
  logic      [      TimeBits-1:0]                commit_time_q;
  logic      [   RegDataBits-1:0]                last_low_q;
  logic                                          low_zero_q;
  logic      [   RegDataBits-1:0]                high_q;
  logic      [   RegDataBits-1:0]                high_less_q;
  logic      [   RegDataBits-1:0]                drain_q;
  logic      [              23:0]                ni_timeout_q;
  logic      [              15:0]                received_q;
  logic      [               7:0]                lost_q;
  logic      [               7:0]                stepped_q;
  reg_rsp_t                                      rsp_q;

  assign in_block = reg_req_i.addr[RegAddrBits-1:WordOffsetBits] ==
      RegTimeBase[RegAddrBits-1:WordOffsetBits];
  assign access = reg_req_i.valid && in_block && !rsp_q.ready;
  assign offset = reg_req_i.addr[WordOffsetBits-1:0];
  assign write = access && write_ok && reg_req_i.write;

  // A commit must leave CommitLead cycles after the arm. The lead is taken
  // by sections of 16 bits, whose borrows are joined by equality tests,
  // because synthesis makes one slow ripple chain of a 64-bit subtract.
  assign commit_time = {reg_req_i.wdata, commit_time_q[RegDataBits-1:0]};

  for (genvar section = 0; section < Sections; section++) begin : g_lead
    assign lead[section] = {1'b0, commit_time_q[section*SectionBits+:SectionBits]} -
        {1'b0, time_i[section*SectionBits+:SectionBits]};
    assign lead_zero[section] = lead[section][SectionBits-1:0] == '0;
  end

  assign borrow_in[0] = 1'b0;

  for (genvar section = 1; section < Sections; section++) begin : g_join
    assign lead_one[section] = lead[section][SectionBits-1:0] == SectionBits'(1'b1);
    assign borrow_in[section] = lead[section-1][SectionBits] ||
        (borrow_in[section-1] && lead_zero[section-1]);
    assign joined_zero[section] = borrow_in[section] ? lead_one[section] : lead_zero[section];
  end

  assign lead_top = lead[Sections-1][SectionBits-1:0];
  assign lead_negative = lead_top[SectionBits-1] ^
      (borrow_in[Sections-1] && lead_top[SectionBits-2:0] == '0);
  assign lead_ok = !lead_negative && !(lead[0][SectionBits-1:LeadLowBits] == '0 && &joined_zero);

  // Read data and errors
  always_comb begin
    read_data = '0;
    error     = 1'b0;
    write_ok  = 1'b0;
    case (register_e'(offset))
      ADDR_ROOT: begin
        read_data[0] = root_q;
        write_ok     = reg_req_i.write;
      end
      ADDR_CUT: begin
        read_data[8:0] = cut_q[8:0];
        write_ok = reg_req_i.write && reg_req_i.wdata != '0 &&
            reg_req_i.wdata <= reg_data_t'(CutHigh);
        error = reg_req_i.write && !write_ok;
      end
      ADDR_TIME_LO: begin
        read_data = time_i[RegDataBits-1:0];
        error     = reg_req_i.write;
      end
      ADDR_TIME_HI: begin
        read_data = time_high_q;
        error     = reg_req_i.write;
      end
      ADDR_LOAD_LO: begin
        read_data = load_value_q[RegDataBits-1:0];
        write_ok  = reg_req_i.write;
      end
      ADDR_LOAD_HI: begin
        read_data = load_value_q[TimeBits-1:RegDataBits];
        write_ok  = reg_req_i.write;
      end
      ADDR_COMMAND: begin
        write_ok = reg_req_i.write && (!reg_req_i.wdata[0] || root_q) &&
            (!reg_req_i.wdata[2] || (armed_i && !commit_near_i));
        error = reg_req_i.write && !write_ok;
      end
      ADDR_STATUS: begin
        read_data[0]     = time_valid_i;
        read_data[1]     = armed_i;
        read_data[2]     = draining_i;
        read_data[3]     = released_i;
        read_data[4]     = epoch_i;
        read_data[5]     = locked_i;
        read_data[10:8]  = parent_i;
        read_data[23:16] = generation_i;
        error            = reg_req_i.write;
      end
      ADDR_PHASE: begin
        read_data = reg_data_t'(phase_i);
        error     = reg_req_i.write;
      end
      ADDR_EPOCH: begin
        read_data[0] = epoch_i;
        write_ok     = reg_req_i.write && !locked_i;
        error        = reg_req_i.write && !write_ok;
      end
      ADDR_COMMIT_LO: begin
        read_data = commit_time_q[RegDataBits-1:0];
        write_ok  = reg_req_i.write && !armed_i;
        error     = reg_req_i.write && !write_ok;
      end
      ADDR_COMMIT_HI: begin
        read_data = commit_time_q[TimeBits-1:RegDataBits];
        write_ok  = reg_req_i.write && !armed_i;
        error     = reg_req_i.write && !write_ok;
      end
      ADDR_COMMIT_ARM: begin
        write_ok = reg_req_i.write && reg_req_i.wdata[0] && !armed_i && !draining_i &&
            !old_heads_i && lead_ok;
        error = reg_req_i.write && !write_ok;
      end
      ADDR_DRAIN: begin
        read_data = drain_q;
        write_ok = reg_req_i.write && !draining_i && reg_req_i.wdata != '0 &&
            reg_req_i.wdata >= reg_data_t'(ni_timeout_q);
        error = reg_req_i.write && !write_ok;
      end
      ADDR_HEADS: begin
        read_data[HeadCountBits-1:0] = heads_i[0];
        read_data[16+:HeadCountBits] = heads_i[1];
        error                        = reg_req_i.write;
      end
      ADDR_SYNCS: begin
        read_data[15:0]  = received_q;
        read_data[23:16] = lost_q;
        read_data[31:24] = stepped_q;
        error            = reg_req_i.write;
      end
      default: error = 1'b1;
    endcase
  end

  // The network interface's TIMEOUT, kept from the writes it accepts
  assign ni_timeout_write = ni_reg_req_i.valid && ni_reg_req_i.write &&
      ni_reg_req_i.addr == RegNiBase && ni_reg_rsp_i.ready && !ni_reg_rsp_i.error;

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q        <= 1'b0;
      load_q        <= 1'b0;
      cut_q         <= CutReset;
      time_high_q   <= '0;
      load_value_q  <= '0;
      commit_time_q <= '0;
      drain_q       <= DrainReset;
      ni_timeout_q  <= NiTimeoutReset;
    end else begin
      if (write && offset == ADDR_ROOT) root_q <= reg_req_i.wdata[0];
      if (write && offset == ADDR_CUT) cut_q <= reg_req_i.wdata[PhaseFineBits-1:0];
      if (access && !reg_req_i.write && offset == ADDR_TIME_LO) begin
        time_high_q <= time_i[TimeBits-1:RegDataBits];
      end
      load_q <= write && offset == ADDR_COMMAND && reg_req_i.wdata[1];
      if (write && offset == ADDR_LOAD_LO) load_value_q[RegDataBits-1:0] <= reg_req_i.wdata;
      if (write && offset == ADDR_LOAD_HI) load_value_q[TimeBits-1:RegDataBits] <= reg_req_i.wdata;
      if (write && offset == ADDR_COMMIT_LO) commit_time_q[RegDataBits-1:0] <= reg_req_i.wdata;
      if (write && offset == ADDR_COMMIT_HI) commit_time_q <= commit_time;
      if (write && offset == ADDR_DRAIN) drain_q <= reg_req_i.wdata;
      if (ni_timeout_write) ni_timeout_q <= ni_reg_req_i.wdata[23:0];
    end
  end

  // T - 1 follows COMMIT_LO and COMMIT_HI a cycle later, in two halves with
  // the borrow chosen at the output. The arm is a later access, so it always
  // sees the settled value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_low_q  <= '1;
      low_zero_q  <= 1'b1;
      high_q      <= '0;
      high_less_q <= '1;
    end else begin
      last_low_q  <= commit_time_q[RegDataBits-1:0] - 1'b1;
      low_zero_q  <= commit_time_q[RegDataBits-1:0] == '0;
      high_q      <= commit_time_q[TimeBits-1:RegDataBits];
      high_less_q <= commit_time_q[TimeBits-1:RegDataBits] - 1'b1;
    end
  end

  // Counters, wrapping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
      lost_q     <= '0;
      stepped_q  <= '0;
    end else begin
      if (received_i) received_q <= received_q + 1'b1;
      if (lost_i) lost_q <= lost_q + 1'b1;
      if (stepped_i) stepped_q <= stepped_q + 1'b1;
    end
  end

  // Response, one cycle after valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= access;
      rsp_q.error <= access && error;
      rsp_q.rdata <= access ? read_data : '0;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign root_o = root_q;
  assign cut_o = cut_q;
  assign flood_o       = write && ((offset == ADDR_ROOT && reg_req_i.wdata[0]) ||
      (offset == ADDR_COMMAND && reg_req_i.wdata[0]));
  // The load is taken a cycle late, which keeps the register decode off the
  // sync pipeline's stall
  assign load_o = load_q;
  assign load_value_o = load_value_q;
  assign disarm_o = write && offset == ADDR_COMMAND && reg_req_i.wdata[2];
  assign epoch_write_o = write && offset == ADDR_EPOCH;
  assign epoch_value_o = reg_req_i.wdata[0];
  assign arm_o = write && offset == ADDR_COMMIT_ARM;
  assign commit_last_o = {low_zero_q ? high_less_q : high_q, last_low_q};
  assign drain_o = drain_q;

  // Assertions
  assign lead_value = commit_time_q - time_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lead_ok == (!lead_value[TimeBits-1] && lead_value >= TimeBits'(unsigned'(CommitLead))))
  else $error("lny_time_regs: lead test disagrees with the lead");

  if (CommitLead != 2 ** LeadLowBits || LeadLowBits >= SectionBits) begin : g_lead_check
    $error("lny_time_regs: the commit lead must be a power of two below one section");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q.ready |=> !rsp_q.ready)
  else $error("lny_time_regs: response longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_q != '0 && cut_q <= CutHigh)
  else $error("lny_time_regs: cut out of range");

endmodule
