// Network interface registers

module lny_ni_regs
  import lny_pkg::*;
#(
    parameter  type reg_req_t   = lny_pkg::reg_req_t,
    parameter  type reg_rsp_t   = lny_pkg::reg_rsp_t,
    parameter  int  TimeoutBits = 24,
    parameter  int  SettleBits  = 16,
    parameter  int  SharedBits  = 7,
    localparam int  CountBits   = 7
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    // Settings
    output logic     [TimeoutBits-1:0] timeout_o,
    output logic     [ SettleBits-1:0] settle_o,
    output logic     [ SharedBits-1:0] inject_shared_o,
    output logic                       quiet_o,
    // Status
    input  logic     [  CountBits-1:0] read_tags_i,
    input  logic     [  CountBits-1:0] write_tags_i,
    input  logic     [            6:0] hold_i,
    input  logic     [  CountBits-1:0] ordered_epoch0_i,
    input  logic     [  CountBits-1:0] ordered_epoch1_i,
    input  logic                       timeout_event_i,
    input  logic                       error_in_i,
    input  logic                       error_out_i,
    input  logic                       stale_request_i,
    input  logic                       stale_response_i
);

  localparam logic [TimeoutBits-1:0] TimeoutReset = TimeoutBits'('h1_0000);
  localparam logic [SettleBits-1:0] SettleReset = SettleBits'('h100);
  localparam logic [SharedBits-1:0] SharedReset =
      SharedBits'(BufferFlits - VcCount * CFG.reserved_flits);

  // Word offsets in the block
  localparam logic [7:0] AddrTimeout = 8'h00;
  localparam logic [7:0] AddrSettle = 8'h01;
  localparam logic [7:0] AddrShared = 8'h02;
  localparam logic [7:0] AddrTags = 8'h03;
  localparam logic [7:0] AddrHold = 8'h04;
  localparam logic [7:0] AddrTimeouts = 8'h05;
  localparam logic [7:0] AddrErrorsIn = 8'h06;
  localparam logic [7:0] AddrErrorsOut = 8'h07;
  localparam logic [7:0] AddrControl = 8'h08;
  localparam logic [7:0] AddrStaleRequests = 8'h09;
  localparam logic [7:0] AddrStaleResponses = 8'h0A;

  logic [TimeoutBits-1:0] timeout_q;
  logic [SettleBits-1:0] settle_q;
  logic [SharedBits-1:0] shared_q;
  logic quiet_q;
  reg_data_t stale_requests_q;
  reg_data_t stale_responses_q;
  logic stale_request_seen_q;
  logic stale_response_seen_q;
  reg_data_t timeouts_q;
  reg_data_t errors_in_q;
  reg_data_t errors_out_q;
  reg_rsp_t rsp_q;
  logic timeout_event_seen_q;
  logic error_in_seen_q;
  logic error_out_seen_q;

  logic access;
  logic [7:0] offset;
  logic in_block;
  logic writable;
  logic known;
  reg_data_t read_data;

  assign access   = reg_req_i.valid && !rsp_q.ready;
  assign offset   = reg_req_i.addr[7:0];
  assign in_block = reg_req_i.addr[RegAddrBits-1:8] == RegNiBase[RegAddrBits-1:8];

  always_comb begin
    read_data = '0;
    writable  = 1'b0;
    known     = in_block;
    case (offset)
      AddrTimeout: begin
        read_data = reg_data_t'(timeout_q);
        writable  = 1'b1;
      end
      AddrSettle: begin
        read_data = reg_data_t'(settle_q);
        writable  = 1'b1;
      end
      AddrShared: begin
        read_data = reg_data_t'(shared_q);
        writable  = 1'b1;
      end
      AddrTags: begin
        read_data[CountBits-1:0] = read_tags_i;
        read_data[16+:CountBits] = write_tags_i;
      end
      AddrHold: begin
        read_data[6:0]           = hold_i;
        read_data[8+:CountBits]  = ordered_epoch0_i;
        read_data[16+:CountBits] = ordered_epoch1_i;
      end
      AddrTimeouts:  read_data = timeouts_q;
      AddrErrorsIn:  read_data = errors_in_q;
      AddrErrorsOut: read_data = errors_out_q;
      AddrControl: begin
        read_data[0] = quiet_q;
        writable     = 1'b1;
      end
      AddrStaleRequests:  read_data = stale_requests_q;
      AddrStaleResponses: read_data = stale_responses_q;
      default:            known = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= TimeoutReset;
      settle_q  <= SettleReset;
      shared_q  <= SharedReset;
      quiet_q   <= 1'b0;
      rsp_q     <= '0;
    end else begin
      rsp_q <= '0;
      if (access) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= !known || (reg_req_i.write && !writable);
        rsp_q.rdata <= (known && !reg_req_i.write) ? read_data : '0;
        if (known && reg_req_i.write && writable) begin
          case (offset)
            AddrTimeout: timeout_q <= reg_req_i.wdata[TimeoutBits-1:0];
            AddrSettle:  settle_q <= reg_req_i.wdata[SettleBits-1:0];
            AddrControl: quiet_q <= reg_req_i.wdata[0];
            default:     shared_q <= reg_req_i.wdata[SharedBits-1:0];
          endcase
        end
      end
    end
  end

  // Counters. The events are registered first, because they come from
  // deep completion logic and a 32-bit increment would not fit behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_event_seen_q <= 1'b0;
      error_in_seen_q      <= 1'b0;
      error_out_seen_q     <= 1'b0;
      timeouts_q           <= '0;
      errors_in_q          <= '0;
      errors_out_q         <= '0;
      stale_request_seen_q <= 1'b0;
      stale_response_seen_q <= 1'b0;
      stale_requests_q     <= '0;
      stale_responses_q    <= '0;
    end else begin
      timeout_event_seen_q <= timeout_event_i;
      error_in_seen_q      <= error_in_i;
      error_out_seen_q     <= error_out_i;
      timeouts_q           <= timeouts_q + reg_data_t'(timeout_event_seen_q);
      errors_in_q          <= errors_in_q + reg_data_t'(error_in_seen_q);
      errors_out_q         <= errors_out_q + reg_data_t'(error_out_seen_q);
      stale_request_seen_q <= stale_request_i;
      stale_response_seen_q <= stale_response_i;
      stale_requests_q     <= stale_requests_q + reg_data_t'(stale_request_seen_q);
      stale_responses_q    <= stale_responses_q + reg_data_t'(stale_response_seen_q);
    end
  end

  assign reg_rsp_o       = rsp_q;
  assign timeout_o       = timeout_q;
  assign settle_o        = settle_q;
  assign inject_shared_o = shared_q;
  assign quiet_o         = quiet_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q.ready |-> $past(reg_req_i.valid))
  else $error("lny_ni_regs: answer without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid && !rsp_q.ready |=>
      rsp_q.ready)
  else $error("lny_ni_regs: request not answered next cycle");

endmodule
