// Global register block: identification, interrupts, scratch, TAP status
// and the log
//
// The block answers every access one cycle after valid. Interrupt status
// bits are set by link-down events, by any logged event and by register-bus
// time-outs, and are cleared by writing ones. A set in the same cycle as
// the clear wins, so no event is lost.

module lny_cfg_global #(
    parameter type                reg_req_t  = lny_pkg::reg_req_t,
    parameter type                reg_rsp_t  = lny_pkg::reg_rsp_t,
    parameter int                 EventCount = 1,
    parameter lny_pkg::reg_data_t IdCode     = 32'h0000_0001
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  reg_req_t                             reg_req_i,
    output reg_rsp_t                             reg_rsp_o,
    input  lny_pkg::tile_xy_t                    tile_xy_i,
    input  lny_pkg::tile_xy_t                    mesh_max_i,
    input  logic                [          31:0] time_i,
    input  lny_pkg::log_event_t [EventCount-1:0] event_i,
    input  logic                                 timeout_i,
    input  logic                                 tap_fault_i,
    output logic                                 irq_o
);

  import lny_pkg::*;

  // Word offsets in the block
  localparam logic [7:0] AddrIdCode = 8'h00;
  localparam logic [7:0] AddrTileXy = 8'h01;
  localparam logic [7:0] AddrMeshMax = 8'h02;
  localparam logic [7:0] AddrScratch = 8'h03;
  localparam logic [7:0] AddrIrqStatus = 8'h04;
  localparam logic [7:0] AddrIrqEnable = 8'h05;
  localparam logic [7:0] AddrBusTimeouts = 8'h06;
  localparam logic [7:0] AddrLogStatus = 8'h08;
  localparam logic [7:0] AddrLogClear = 8'h09;
  localparam logic [7:0] AddrTapStatus = 8'h0A;
  localparam logic [1:0] AddrLogWindow = 2'b01;

  // Interrupt bits
  localparam int IrqBits = 6;
  localparam int IrqLog = 4;
  localparam int IrqTimeout = 5;

  localparam int TimeoutBits = 16;
  localparam int LogSlotBits = 4;
  localparam int LogEntryBits = 5;
  localparam int LogLostBits = 16;

  logic                         access;
  logic                         write;
  logic      [             7:0] offset;
  logic                         log_window;
  logic                         readable;
  logic                         writable;
  logic                         refused;
  reg_data_t                    read_data;
  reg_data_t                    log_data;
  logic      [LogEntryBits-1:0] log_entries;
  logic      [ LogSlotBits-1:0] log_next_slot;
  logic      [ LogLostBits-1:0] log_lost;
  logic                         log_logged;
  logic      [   MeshPorts-1:0] log_link_down;
  logic                         log_clear;
  logic      [     IrqBits-1:0] irq_set;
  logic      [     IrqBits-1:0] irq_clear;
  reg_data_t                    scratch_q;
  logic      [     IrqBits-1:0] irq_status_q;
  logic      [     IrqBits-1:0] irq_enable_q;
  logic      [ TimeoutBits-1:0] timeouts_q;

  assign write      = access && reg_req_i.write;
  assign offset     = reg_req_i.addr[7:0];
  assign log_window = (offset[7:6] == AddrLogWindow);

  function automatic reg_data_t coordinates(tile_xy_t xy);
    reg_data_t value;
    value = '0;
    value[7:0] = 8'(xy.x);
    value[15:8] = 8'(xy.y);
    return value;
  endfunction

  // Read decode, also used to refuse writes to read-only words
  always_comb begin
    read_data = '0;
    readable  = 1'b1;
    writable  = 1'b0;
    if (log_window) begin
      read_data = log_data;
    end else begin
      case (offset)
        AddrIdCode:      read_data = IdCode;
        AddrTileXy:      read_data = coordinates(tile_xy_i);
        AddrMeshMax:     read_data = coordinates(mesh_max_i);
        AddrScratch: begin
          read_data = scratch_q;
          writable  = 1'b1;
        end
        AddrIrqStatus: begin
          read_data = reg_data_t'(irq_status_q);
          writable  = 1'b1;
        end
        AddrIrqEnable: begin
          read_data = reg_data_t'(irq_enable_q);
          writable  = 1'b1;
        end
        AddrBusTimeouts: read_data = reg_data_t'(timeouts_q);
        AddrLogStatus: begin
          read_data[4:0]   = log_entries;
          read_data[11:8]  = log_next_slot;
          read_data[31:16] = log_lost;
        end
        AddrLogClear:    writable = 1'b1;
        // Only a TAP write clears FAULT, and the TAP's core side sees it
        AddrTapStatus: begin
          read_data[0] = tap_fault_i;
          writable     = 1'b1;
        end
        default:         readable = 1'b0;
      endcase
    end
  end

  // Answer
  assign refused = reg_req_i.write ? !writable : !readable;

  lny_cfg_answer #(
      .reg_rsp_t(reg_rsp_t)
  ) u_answer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (reg_req_i.valid),
      .write_i  (reg_req_i.write),
      .error_i  (refused),
      .rdata_i  (read_data),
      .access_o (access),
      .reg_rsp_o(reg_rsp_o)
  );

  // Registers
  assign log_clear = write && writable && (offset == AddrLogClear) && reg_req_i.wdata[0];
  assign irq_clear = (write && writable && offset == AddrIrqStatus) ?
      reg_req_i.wdata[IrqBits-1:0] : '0;

  always_comb begin
    irq_set = '0;
    irq_set[MeshPorts-1:0] = log_link_down;
    irq_set[IrqLog] = log_logged;
    irq_set[IrqTimeout] = timeout_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q    <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      timeouts_q   <= '0;
    end else begin
      if (write && writable && offset == AddrScratch) scratch_q <= reg_req_i.wdata;
      if (write && writable && offset == AddrIrqEnable) begin
        irq_enable_q <= reg_req_i.wdata[IrqBits-1:0];
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (timeout_i && timeouts_q != '1) timeouts_q <= timeouts_q + 1'b1;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Error log
  lny_cfg_log #(
      .EventCount(EventCount)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_i),
      .event_i     (event_i),
      .clear_i     (log_clear),
      .read_slot_i (offset[5:2]),
      .read_field_i(offset[1:0]),
      .read_data_o (log_data),
      .entries_o   (log_entries),
      .next_slot_o (log_next_slot),
      .lost_o      (log_lost),
      .logged_o    (log_logged),
      .link_down_o (log_link_down)
  );

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ))
  else $error("lny_cfg_global: an interrupt set was lost");

endmodule
