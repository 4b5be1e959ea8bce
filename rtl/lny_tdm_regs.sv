// Slot register block: lengths and offsets, status, check control, counts

module lny_tdm_regs
  import lny_pkg::*;
#(
    parameter  type reg_req_t    = lny_pkg::reg_req_t,
    parameter  type reg_rsp_t    = lny_pkg::reg_rsp_t,
    localparam int  Banks        = 2,
    localparam int  LengthBits   = SlotBits + 1,
    localparam int  EntryBits    = 3,
    localparam int  WindowBits   = 6,
    localparam int  PeakBits     = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    input logic [Banks-1:0] bank_live_i,

    // Lengths and offsets
    output logic [Banks-1:0][PortCount-1:0][LengthBits-1:0] length_o,
    output logic [Banks-1:0][PortCount-1:0][LengthBits-1:0] offset_o,
    output logic [Banks-1:0][PortCount-1:0]                 length_write_o,
    input  logic [Banks-1:0][PortCount-1:0]                 ready_i,

    // Tables
    output logic                 table_read_bank_o,
    output port_e                table_read_port_o,
    output logic [ SlotBits-1:0] table_read_entry_o,
    input  logic [EntryBits-1:0] table_rdata_i,
    output logic                 table_write_o,
    output logic                 table_write_bank_o,
    output port_e                table_write_port_o,
    output logic [ SlotBits-1:0] table_write_entry_o,
    output logic [EntryBits-1:0] table_wdata_o,

    // Reservation check
    output logic                                 check_start_o,
    output logic                                 check_bank_o,
    output logic [WindowBits-1:0]                check_window_o,
    input  logic                                 check_busy_i,
    input  logic                                 check_done_i,
    input  logic [ MeshPorts-1:0]                check_fail_i,
    input  logic [ MeshPorts-1:0][PeakBits-1:0]  check_peak_i,

    // Scheduled flit counts from the NI
    input logic injected_i,
    input logic late_i,
    input logic delivered_i
);

  localparam int CtrlBits = 9;
  localparam int TableAddrBits = 13;
  localparam logic [LengthBits-1:0] LengthMax = LengthBits'(SlotEntries);
  localparam logic [EntryBits-1:0] EntryNone = '1;
  localparam logic [7:0] EntryLimit = 8'(SlotEntries);
  localparam logic [EntryBits-1:0] InputLimit = EntryBits'(PortCount);

  localparam int AddrReady = 'h10;
  localparam int AddrCheck = 'h11;
  localparam int AddrPeak = 'h12;
  localparam int AddrInjected = 'h13;
  localparam int AddrLate = 'h14;
  localparam int AddrDelivered = 'h15;

  reg_addr_t                                      address;
  logic                                           request;
  logic                                           ctrl_hit;
  logic                                           table_hit;
  logic      [                  CtrlBits-1:0]     offset;
  logic                                           length_hit;
  logic                                           length_bank;
  port_e                                          length_port;
  logic      [                         7:0]     length_field;
  logic      [                         7:0]     offset_field;
  logic      [                LengthBits-1:0]     new_length;
  logic      [                LengthBits-1:0]     new_offset;
  logic                                           table_mapped;

  logic      [Banks-1:0][PortCount-1:0][LengthBits-1:0] length_q;
  logic      [Banks-1:0][PortCount-1:0][LengthBits-1:0] offset_q;
  logic      [Banks-1:0][PortCount-1:0]                 length_write_q;
  logic                                           check_bank_q;
  logic      [                WindowBits-1:0]     check_window_q;
  logic                                           check_start_q;
  reg_data_t                                      injected_q;
  reg_data_t                                      late_q;
  reg_data_t                                      delivered_q;

  logic                                           table_write_q;
  logic                                           table_write_bank_q;
  port_e                                          table_write_port_q;
  logic      [                  SlotBits-1:0]     table_write_entry_q;
  logic      [                 EntryBits-1:0]     table_wdata_q;

  logic                                           ready_q;
  logic                                           error_q;
  reg_data_t                                      rdata_q;
  logic                                           error;
  reg_data_t                                      rdata;
  logic                                           length_ok;
  logic                                           check_ok;
  logic                                           table_ok;
  logic      [                LengthBits-1:0]     length_read;
  logic      [                LengthBits-1:0]     offset_read;

  assign address = reg_req_i.addr;
  assign request = reg_req_i.valid && !ready_q;
  assign ctrl_hit = address[RegAddrBits-1:CtrlBits] == RegSlotCtrlBase[RegAddrBits-1:CtrlBits];
  assign table_hit = address[RegAddrBits-1:TableAddrBits] ==
      RegSlotBase[RegAddrBits-1:TableAddrBits];
  assign offset = address[CtrlBits-1:0];

  // SLOT_LENGTH at 8 * bank + port
  assign length_bank = offset[3];
  assign length_port = port_e'(offset[2:0]);
  assign length_hit = (offset[CtrlBits-1:4] == '0) && (int'(offset[2:0]) < PortCount);
  assign length_field = reg_req_i.wdata[7:0];
  assign offset_field = reg_req_i.wdata[23:16];
  assign new_length = length_field[LengthBits-1:0];
  assign new_offset = offset_field[LengthBits-1:0];
  assign length_ok = (length_field != '0) && (length_field <= EntryLimit) &&
      (offset_field < length_field) && !bank_live_i[length_bank];

  assign check_ok = reg_req_i.wdata[8+:WindowBits] != '0;

  // Table word at bank * 0x1000 + port * 0x100 + entry
  assign table_read_bank_o = address[12];
  assign table_read_port_o = port_e'(address[10:8]);
  assign table_read_entry_o = address[SlotBits-1:0];
  assign table_mapped = (address[11] == 1'b0) && (int'(address[10:8]) < PortCount) &&
      (address[7:0] < EntryLimit);
  assign table_ok = !bank_live_i[address[12]] && (reg_req_i.wdata[EntryBits-1:0] < InputLimit ||
      reg_req_i.wdata[EntryBits-1:0] == EntryNone);

  // Length and offset of the addressed port. The port field has three bits
  // for five ports, so the read is done as a compare per port to keep it
  // inside the arrays.
  always_comb begin
    length_read = '0;
    offset_read = '0;
    for (int port = 0; port < PortCount; port++) begin
      if (length_port == port_e'(port)) begin
        length_read = length_q[length_bank][port];
        offset_read = offset_q[length_bank][port];
      end
    end
  end

  // Decode
  always_comb begin
    error = 1'b0;
    rdata = '0;
    if (ctrl_hit && length_hit) begin
      rdata[LengthBits-1:0] = length_read;
      rdata[16+:LengthBits] = offset_read;
      error = reg_req_i.write && !length_ok;
    end else if (ctrl_hit && int'(offset) == AddrReady) begin
      rdata[PortCount-1:0] = ready_i[0];
      rdata[8+:PortCount] = ready_i[1];
      error = reg_req_i.write;
    end else if (ctrl_hit && int'(offset) == AddrCheck) begin
      rdata[0] = check_bank_q;
      rdata[8+:WindowBits] = check_window_q;
      rdata[16] = check_busy_i || check_start_q;
      rdata[17] = check_done_i && !check_start_q;
      rdata[20+:MeshPorts] = check_fail_i;
      error = reg_req_i.write && !check_ok;
    end else if (ctrl_hit && int'(offset) == AddrPeak) begin
      rdata = reg_data_t'(check_peak_i);
      error = reg_req_i.write;
    end else if (ctrl_hit && int'(offset) == AddrInjected) begin
      rdata = injected_q;
      error = reg_req_i.write;
    end else if (ctrl_hit && int'(offset) == AddrLate) begin
      rdata = late_q;
      error = reg_req_i.write;
    end else if (ctrl_hit && int'(offset) == AddrDelivered) begin
      rdata = delivered_q;
      error = reg_req_i.write;
    end else if (table_hit && table_mapped) begin
      rdata[EntryBits-1:0] = table_rdata_i;
      error = reg_req_i.write && !table_ok;
    end else begin
      error = 1'b1;
    end
  end

  // Answer and register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q             <= 1'b0;
      error_q             <= 1'b0;
      rdata_q             <= '0;
      offset_q            <= '0;
      length_write_q      <= '0;
      check_bank_q        <= 1'b0;
      check_window_q      <= '0;
      check_start_q       <= 1'b0;
      table_write_q       <= 1'b0;
      table_write_bank_q  <= 1'b0;
      table_write_port_q  <= PORT_N;
      table_write_entry_q <= '0;
      table_wdata_q       <= '0;
      for (int bank = 0; bank < Banks; bank++) begin
        for (int port = 0; port < PortCount; port++) begin
          length_q[bank][port] <= LengthMax;
        end
      end
    end else begin
      ready_q        <= request;
      error_q        <= request && error;
      rdata_q        <= (request && !reg_req_i.write) ? rdata : '0;
      length_write_q <= '0;
      check_start_q  <= 1'b0;
      table_write_q  <= 1'b0;
      if (request && reg_req_i.write && !error) begin
        if (ctrl_hit && length_hit) begin
          length_q[length_bank][length_port]       <= new_length;
          offset_q[length_bank][length_port]       <= new_offset;
          length_write_q[length_bank][length_port] <= 1'b1;
        end
        if (ctrl_hit && int'(offset) == AddrCheck) begin
          check_bank_q   <= reg_req_i.wdata[0];
          check_window_q <= reg_req_i.wdata[8+:WindowBits];
          check_start_q  <= 1'b1;
        end
        if (table_hit) begin
          table_write_q       <= 1'b1;
          table_write_bank_q  <= table_read_bank_o;
          table_write_port_q  <= table_read_port_o;
          table_write_entry_q <= table_read_entry_o;
          table_wdata_q       <= reg_req_i.wdata[EntryBits-1:0];
        end
      end
    end
  end

  // Counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      injected_q  <= '0;
      late_q      <= '0;
      delivered_q <= '0;
    end else begin
      if (injected_i) injected_q <= injected_q + 1'b1;
      if (late_i) late_q <= late_q + 1'b1;
      if (delivered_i) delivered_q <= delivered_q + 1'b1;
    end
  end

  assign reg_rsp_o           = '{ready: ready_q, error: error_q, rdata: rdata_q};
  assign length_o            = length_q;
  assign offset_o            = offset_q;
  assign length_write_o      = length_write_q;
  assign check_start_o       = check_start_q;
  assign check_bank_o        = check_bank_q;
  assign check_window_o      = check_window_q;
  assign table_write_o       = table_write_q;
  assign table_write_bank_o  = table_write_bank_q;
  assign table_write_port_o  = table_write_port_q;
  assign table_write_entry_o = table_write_entry_q;
  assign table_wdata_o       = table_wdata_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |=> !ready_q)
  else $error("lny_tdm_regs: answer held for two cycles");

  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(table_write_q && table_write_bank_q == bank && bank_live_i[bank] &&
        $past(bank_live_i[bank])))
    else $error("lny_tdm_regs: table write to live bank %0d", bank);
  end

endmodule
