// Switch register block and routing-table access
//
// Table writes are registered and land one cycle after the request, in the
// cycle the answer is given, which keeps the wide write decode off the bus
// inputs. The shared-pool size is registered too, because it feeds the
// credit check at the start of the allocate stage.

module lny_switch_regs
  import lny_pkg::*;
#(
    parameter  type reg_req_t = lny_pkg::reg_req_t,
    parameter  type reg_rsp_t = lny_pkg::reg_rsp_t,
    localparam int  TurnBits  = MeshPorts * MeshPorts,
    localparam int  TableBits = 3
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    input logic [          1:0] bank_live_i,
    input logic [MeshPorts-1:0] dead_status_i,

    output occupancy_t [  VcCount-1:0]               reservation_o,
    output occupancy_t                               shared_size_o,
    output logic       [          1:0][TurnBits-1:0] turn_mask_request_o,
    output logic       [          1:0][TurnBits-1:0] turn_mask_response_o,
    output logic       [MeshPorts-1:0]               dead_mask_o,
    output logic       [          7:0]               age_limit_o,
    output logic       [          7:0]               escape_wait_o,

    // Table read address, in the request cycle
    output logic                      table_bank_o,
    output logic      [TableBits-1:0] table_select_o,
    output logic      [ RectBits-1:0] table_entry_o,
    output logic                      table_word_o,
    input  reg_data_t                 table_rdata_i,

    // Table write, one cycle later
    output logic                      table_write_o,
    output logic                      table_write_bank_o,
    output logic      [TableBits-1:0] table_write_select_o,
    output logic      [ RectBits-1:0] table_write_entry_o,
    output logic                      table_write_word_o,
    output reg_data_t                 table_wdata_o
);

  // Word offsets in the router block
  // Reservations take offsets 0 to VcCount-1
  localparam logic [7:0] OffsetTurnRequest = 8'h08;
  localparam logic [7:0] OffsetTurnResponse = 8'h09;
  localparam logic [7:0] OffsetDeadMask = 8'h0A;
  localparam logic [7:0] OffsetAgeLimit = 8'h0B;
  localparam logic [7:0] OffsetPortStatus = 8'h0C;
  localparam logic [7:0] OffsetSharedSize = 8'h0D;
  localparam logic [7:0] OffsetTurnRequestBank1 = 8'h0E;
  localparam logic [7:0] OffsetTurnResponseBank1 = 8'h0F;
  localparam logic [7:0] OffsetEscapeWait = 8'h10;

  localparam logic [TurnBits-1:0] TurnMaskReset = 16'h0A0A;
  localparam logic [7:0] AgeLimitReset = 8'd32;
  localparam occupancy_t ReserveReset = occupancy_t'(CFG.reserved_flits);
  localparam int TableGroups = 2 * PortCount;
  localparam int TableWords = TableGroups * RectCount * 2;
  localparam int TableGroupBits = 4;
  localparam logic [TableGroupBits-1:0] BankGroups = TableGroupBits'(PortCount);

  reg_addr_t                                     address;
  logic                                          request;
  logic                                          router_hit;
  logic                                          table_hit;
  logic       [               7:0]               offset;
  logic       [              11:0]               table_offset;
  logic       [TableGroupBits-1:0]               table_group;
  logic                                          table_mapped;

  occupancy_t [       VcCount-1:0]               reservation_q;
  logic       [               1:0][TurnBits-1:0] turn_request_q;
  logic       [               1:0][TurnBits-1:0] turn_response_q;
  logic                                          turn_hit;
  logic                                          turn_bank;
  logic                                          turn_response;
  logic       [     MeshPorts-1:0]               dead_mask_q;
  logic       [               7:0]               age_limit_q;
  logic       [               7:0]               escape_wait_q;
  occupancy_t                                    shared_size;
  occupancy_t                                    shared_size_q;
  logic                                          table_write;
  logic                                          table_write_q;
  logic                                          table_write_bank_q;
  logic       [     TableBits-1:0]               table_write_select_q;
  logic       [      RectBits-1:0]               table_write_entry_q;
  logic                                          table_write_word_q;
  reg_data_t                                     table_wdata_q;
  occupancy_t                                    reserve_data;
  logic                                          reserve_fits;

  logic                                          ready_q;
  logic                                          error_q;
  reg_data_t                                     rdata_q;
  logic                                          write_ok;
  logic                                          error;
  reg_data_t                                     rdata;

  assign address = reg_req_i.addr;
  assign request = reg_req_i.valid && !ready_q;
  assign router_hit = address[RegAddrBits-1:8] == RegRouterBase[RegAddrBits-1:8];
  assign table_hit = address[RegAddrBits-1:12] == RegTableBase[RegAddrBits-1:12];
  assign offset = address[7:0];

  // Table address: ((bank * 5 + table) * RectCount + entry) * 2 + word
  assign table_offset = address[11:0];
  assign table_word_o = table_offset[0];
  assign table_entry_o = table_offset[1+:RectBits];
  assign table_group = table_offset[1+RectBits+:TableGroupBits];
  assign table_mapped = int'(table_offset) < TableWords;
  assign table_bank_o = int'(table_group) >= PortCount;
  assign table_select_o = TableBits'(table_bank_o ? table_group - BankGroups : table_group);

  // Turn masks, banked with the tables
  assign turn_hit = offset inside {OffsetTurnRequest, OffsetTurnResponse, OffsetTurnRequestBank1,
                                   OffsetTurnResponseBank1};
  assign turn_bank = offset inside {OffsetTurnRequestBank1, OffsetTurnResponseBank1};
  assign turn_response = offset inside {OffsetTurnResponse, OffsetTurnResponseBank1};

  // Reservations must fit in the buffer. Every VC but the scheduled one
  // also keeps at least one flit, because request and response packets that
  // live on the shared pools alone can hold the slots that each other needs.
  // A zero on such a VC counts as a sum past the buffer, so one compare
  // refuses both.
  assign reserve_data = reg_req_i.wdata[OccBits-1:0];

  always_comb begin
    int total;
    int changed;
    total   = 0;
    changed = 0;
    for (int vc = 0; vc < VcCount; vc++) begin
      total += int'(reservation_q[vc]);
      if (int'(offset) == vc) begin
        changed += (reserve_data == '0 && vc != int'(VcSched)) ?
            BufferFlits + 1 : int'(reserve_data);
      end else begin
        changed += int'(reservation_q[vc]);
      end
    end
    shared_size  = occupancy_t'(BufferFlits - total);
    reserve_fits = changed <= BufferFlits;
  end

  // Decode
  always_comb begin
    error    = 1'b0;
    write_ok = 1'b0;
    rdata    = '0;
    if (router_hit) begin
      if (int'(offset) < VcCount) begin
        rdata[OccBits-1:0] = (offset[VcBits-1:0] < vc_t'(VcCount)) ?
            reservation_q[offset[VcBits-1:0]] : '0;
        write_ok = reserve_fits;
        error = reg_req_i.write && !reserve_fits;
      end else if (turn_hit) begin
        rdata[TurnBits-1:0] = turn_response ? turn_response_q[turn_bank] :
            turn_request_q[turn_bank];
        write_ok = !bank_live_i[turn_bank];
        error = reg_req_i.write && bank_live_i[turn_bank];
      end else if (offset == OffsetDeadMask) begin
        rdata[MeshPorts-1:0] = dead_mask_q;
        write_ok = 1'b1;
      end else if (offset == OffsetAgeLimit) begin
        rdata[7:0] = age_limit_q;
        write_ok   = 1'b1;
      end else if (offset == OffsetEscapeWait) begin
        rdata[7:0] = escape_wait_q;
        write_ok   = 1'b1;
      end else if (offset == OffsetPortStatus) begin
        rdata[MeshPorts-1:0] = dead_status_i;
        rdata[MeshPorts+:2] = bank_live_i;
        error = reg_req_i.write;
      end else if (offset == OffsetSharedSize) begin
        rdata[OccBits-1:0] = shared_size_q;
        error = reg_req_i.write;
      end else begin
        error = 1'b1;
      end
    end else if (table_hit && table_mapped) begin
      rdata = table_rdata_i;
      write_ok = !bank_live_i[table_bank_o];
      error = reg_req_i.write && bank_live_i[table_bank_o];
    end else begin
      error = 1'b1;
    end
  end

  assign table_write = request && reg_req_i.write && table_hit && table_mapped && write_ok;

  // Table write and shared-pool size, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_write_q        <= 1'b0;
      table_write_bank_q   <= 1'b0;
      table_write_select_q <= '0;
      table_write_entry_q  <= '0;
      table_write_word_q   <= 1'b0;
      table_wdata_q        <= '0;
      shared_size_q        <= occupancy_t'(BufferFlits - VcCount * CFG.reserved_flits);
    end else begin
      table_write_q <= table_write;
      if (table_write) begin
        table_write_bank_q   <= table_bank_o;
        table_write_select_q <= table_select_o;
        table_write_entry_q  <= table_entry_o;
        table_write_word_q   <= table_word_o;
        table_wdata_q        <= reg_req_i.wdata;
      end
      shared_size_q <= shared_size;
    end
  end

  assign table_write_o        = table_write_q;
  assign table_write_bank_o   = table_write_bank_q;
  assign table_write_select_o = table_write_select_q;
  assign table_write_entry_o  = table_write_entry_q;
  assign table_write_word_o   = table_write_word_q;
  assign table_wdata_o        = table_wdata_q;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int vc = 0; vc < VcCount; vc++) reservation_q[vc] <= ReserveReset;
      turn_request_q  <= '{default: TurnMaskReset};
      turn_response_q <= '{default: TurnMaskReset};
      dead_mask_q     <= '0;
      age_limit_q     <= AgeLimitReset;
      escape_wait_q   <= '0;
    end else if (request && reg_req_i.write && router_hit && write_ok) begin
      if (int'(offset) < VcCount) begin
        reservation_q[offset[VcBits-1:0]] <= reserve_data;
      end
      if (turn_hit && !turn_response) turn_request_q[turn_bank] <= reg_req_i.wdata[TurnBits-1:0];
      if (turn_hit && turn_response) turn_response_q[turn_bank] <= reg_req_i.wdata[TurnBits-1:0];
      if (offset == OffsetDeadMask) dead_mask_q <= reg_req_i.wdata[MeshPorts-1:0];
      if (offset == OffsetAgeLimit) age_limit_q <= reg_req_i.wdata[7:0];
      if (offset == OffsetEscapeWait) escape_wait_q <= reg_req_i.wdata[7:0];
    end
  end

  // Response, one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= request;
      if (request) begin
        error_q <= error;
        rdata_q <= reg_req_i.write ? '0 : rdata;
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = ready_q;
    reg_rsp_o.error = error_q;
    reg_rsp_o.rdata = rdata_q;
  end

  assign reservation_o        = reservation_q;
  assign shared_size_o        = shared_size_q;
  assign turn_mask_request_o  = turn_request_q;
  assign turn_mask_response_o = turn_response_q;
  assign dead_mask_o          = dead_mask_q;
  assign age_limit_o          = age_limit_q;
  assign escape_wait_o        = escape_wait_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> reg_req_i.valid)
  else $error("lny_switch_regs: request dropped before its answer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(table_write && bank_live_i[table_bank_o]))
  else $error("lny_switch_regs: write to a live bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(request && reg_req_i.write && router_hit && turn_hit && write_ok && bank_live_i[turn_bank]))
  else $error("lny_switch_regs: turn mask write to a live bank");

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_check_floor
    if (vc != int'(VcSched)) begin : g_check_vc
      assert property (@(posedge clk_i) disable iff (!rst_ni) reservation_q[vc] != '0)
      else $error("lny_switch_regs: VC %0d left without a reserved flit", vc);
    end
  end

endmodule
