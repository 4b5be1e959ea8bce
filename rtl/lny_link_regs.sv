// Link registers: 64 words at RegLinkBase + 64 * PORT

module lny_link_regs
  import lny_pkg::*;
  import lny_link_pkg::*;
#(
    parameter port_e PORT = PORT_N,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    output logic                            enable_o,
    output logic                            retrain_o,
    output logic         [             4:0] latency_o,
    output logic         [             7:0] retry_limit_o,
    input  logic                            mask_set_i,
    output logic                            mask_o,
    input  logic                            up_i,
    input  logic                            training_i,
    input  logic                            reloading_i,
    input  logic                            keep_i,
    input  logic         [             2:0] step_i,
    input  fail_reason_e                    fail_reason_i,
    input  logic         [             7:0] round_trip_i,
    input  logic         [     PadBits-1:0] pad_length_i,
    input  logic signed  [            15:0] flight_i,
    input  logic         [   PhaseBits-1:0] trained_phase_i,
    input  logic         [   PhaseBits-1:0] phase_i,
    input  logic         [   PhaseBits-1:0] neighbour_phase_i,
    input  logic         [DistanceBits-1:0] read_distance_i,
    input  logic signed  [            15:0] clock_offset_i,
    input  wire_map_t                       rx_map_i,
    input  wire_map_t                       tx_map_i,
    input  logic                            crc_error_i,
    input  logic                            rewind_i,
    input  logic                            retrain_event_i
);

  localparam int WordOffsetBits = 6;
  localparam reg_addr_t BlockBase = RegLinkBase + reg_addr_t'(64 * int'(PORT));

  typedef enum logic [WordOffsetBits-1:0] {
    ADDR_CONTROL      = 6'h00,
    ADDR_LATENCY      = 6'h01,
    ADDR_RETRY_LIMIT  = 6'h02,
    ADDR_STATUS       = 6'h03,
    ADDR_ROUND_TRIP   = 6'h04,
    ADDR_PHASE        = 6'h05,
    ADDR_CLOCK_OFFSET = 6'h06,
    ADDR_REMAP        = 6'h07,
    ADDR_CRC_ERRORS   = 6'h10,
    ADDR_REWINDS      = 6'h11,
    ADDR_RETRAINS     = 6'h12,
    ADDR_CRC_WINDOW   = 6'h13,
    ADDR_CRC_LIMIT    = 6'h14
  } register_e;

  localparam logic [4:0] LatencyReset = 5'd8;
  localparam logic [4:0] LatencyLow = 5'(LatencyMin);
  localparam logic [4:0] LatencyHigh = 5'(LatencyMax);
  localparam int RemapGroupBits = $clog2(WireGroups);
  localparam logic [7:0] RetryLimitReset = 8'd8;
  localparam logic [15:0] CrcWindowReset = 16'd1024;
  localparam logic [7:0] CrcLimitReset = 8'd0;

  padded_map_t                      rx_map;
  padded_map_t                      tx_map;
  logic                             in_block;
  logic                             remap_register;
  logic        [RemapGroupBits-1:0] remap_group;
  logic                             access;
  logic        [WordOffsetBits-1:0] offset;
  reg_data_t                        read_data;
  logic                             error;
  logic                             write_ok;
  logic                             enable_q;
  logic                             retrain_q;
  logic        [               4:0] latency_q;
  logic        [               7:0] retry_limit_q;
  logic                             mask_q;
  logic        [   RegDataBits-1:0] crc_errors_q;
  logic        [   RegDataBits-1:0] rewinds_q;
  logic        [   RegDataBits-1:0] retrains_q;
  logic        [              15:0] crc_window_q;
  logic        [               7:0] crc_limit_q;
  logic        [              15:0] window_cycles_q;
  logic        [               7:0] window_errors_q;
  logic        [               7:0] window_errors;
  logic                             window_end;
  logic                             crc_retrain;
  logic                             crc_retrain_q;
  reg_rsp_t                         rsp_q;

  assign in_block = (reg_req_i.addr[RegAddrBits-1:WordOffsetBits] == BlockBase[RegAddrBits-1:WordOffsetBits]);
  assign access = reg_req_i.valid && in_block && !rsp_q.ready;
  assign offset = reg_req_i.addr[WordOffsetBits-1:0];

  // Read data and errors
  assign remap_register  = (int'(offset) >= int'(ADDR_REMAP)) && (int'(offset) < int'(ADDR_REMAP) + WireGroups);
  assign remap_group = RemapGroupBits'(offset - 6'(ADDR_REMAP));
  assign rx_map = pad_map(rx_map_i);
  assign tx_map = pad_map(tx_map_i);

  always_comb begin
    read_data = '0;
    error     = 1'b0;
    write_ok  = 1'b0;
    if (remap_register) begin
      read_data[6:0]   = rx_map[remap_group].first;
      read_data[14:8]  = rx_map[remap_group].second;
      read_data[22:16] = tx_map[remap_group].first;
      read_data[30:24] = tx_map[remap_group].second;
      error            = reg_req_i.write;
    end else begin
      case (register_e'(offset))
        ADDR_CONTROL: begin
          read_data[0] = enable_q;
          write_ok     = reg_req_i.write;
        end
        ADDR_LATENCY: begin
          read_data[4:0] = latency_q;
          write_ok = reg_req_i.write && reg_req_i.wdata >= reg_data_t'(LatencyMin) &&
              reg_req_i.wdata <= reg_data_t'(LatencyMax);
          error = reg_req_i.write && !write_ok;
        end
        ADDR_RETRY_LIMIT: begin
          read_data[7:0] = retry_limit_q;
          write_ok       = reg_req_i.write;
        end
        ADDR_STATUS: begin
          read_data[0]    = up_i;
          read_data[1]    = training_i;
          read_data[2]    = !up_i;
          read_data[3]    = mask_q;
          read_data[5:4]  = fail_reason_i;
          read_data[10:8] = step_i;
          read_data[11]   = keep_i;
          read_data[12]   = reloading_i;
          error           = reg_req_i.write;
        end
        ADDR_ROUND_TRIP: begin
          read_data[7:0]   = round_trip_i;
          read_data[11:8]  = pad_length_i;
          read_data[31:16] = unsigned'(flight_i);
          error            = reg_req_i.write;
        end
        ADDR_PHASE: begin
          read_data[5:0]   = trained_phase_i;
          read_data[13:8]  = phase_i;
          read_data[21:16] = neighbour_phase_i;
          read_data[31:24] = read_distance_i;
          error            = reg_req_i.write;
        end
        ADDR_CLOCK_OFFSET: begin
          read_data = reg_data_t'(signed'(clock_offset_i));
          error     = reg_req_i.write;
        end
        ADDR_CRC_ERRORS: begin
          read_data = crc_errors_q;
          write_ok  = reg_req_i.write;
        end
        ADDR_REWINDS: begin
          read_data = rewinds_q;
          write_ok  = reg_req_i.write;
        end
        ADDR_RETRAINS: begin
          read_data = retrains_q;
          write_ok  = reg_req_i.write;
        end
        ADDR_CRC_WINDOW: begin
          read_data[15:0] = crc_window_q;
          write_ok        = reg_req_i.write && reg_req_i.wdata[15:0] != '0;
          error           = reg_req_i.write && !write_ok;
        end
        ADDR_CRC_LIMIT: begin
          read_data[7:0] = crc_limit_q;
          write_ok       = reg_req_i.write;
        end
        default: error = 1'b1;
      endcase
    end
  end

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b1;
      retrain_q     <= 1'b0;
      latency_q     <= LatencyReset;
      retry_limit_q <= RetryLimitReset;
      mask_q        <= 1'b0;
    end else begin
      retrain_q <= 1'b0;
      if (access && write_ok && offset == ADDR_CONTROL) begin
        enable_q  <= reg_req_i.wdata[0];
        retrain_q <= reg_req_i.wdata[1];
      end
      if (access && write_ok && offset == ADDR_LATENCY) latency_q <= reg_req_i.wdata[4:0];
      if (access && write_ok && offset == ADDR_RETRY_LIMIT) retry_limit_q <= reg_req_i.wdata[7:0];
      if (mask_set_i) begin
        mask_q <= 1'b1;
      end else if (access && write_ok && offset == ADDR_CONTROL && reg_req_i.wdata[2]) begin
        mask_q <= 1'b0;
      end
    end
  end

  assign mask_o = mask_q;

  // CRC errors per window. A stuck wire on a running link shows only as CRC
  // errors, so past the limit we ask for a keep retrain, which finds the
  // wire and moves it to a spare without losing a word. Every window counts,
  // even one in which no word passed, because a data wire stuck at 1 fails
  // every idle word and a quiet link would otherwise go down by the
  // 64-in-a-row rule. A dead direction stalls that keep retrain, which then
  // takes the link down.
  assign window_errors = (crc_error_i && window_errors_q != '1) ? window_errors_q + 1'b1 :
      window_errors_q;
  assign window_end = (window_cycles_q >= crc_window_q - 1'b1);
  assign crc_retrain = up_i && !training_i && (crc_limit_q != '0) && (window_errors >= crc_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_window_q    <= CrcWindowReset;
      crc_limit_q     <= CrcLimitReset;
      window_cycles_q <= '0;
      window_errors_q <= '0;
      crc_retrain_q   <= 1'b0;
    end else begin
      if (access && write_ok && offset == ADDR_CRC_WINDOW) crc_window_q <= reg_req_i.wdata[15:0];
      if (access && write_ok && offset == ADDR_CRC_LIMIT) crc_limit_q <= reg_req_i.wdata[7:0];
      crc_retrain_q <= crc_retrain;
      if (!up_i || training_i || crc_retrain || window_end) begin
        window_cycles_q <= '0;
        window_errors_q <= '0;
      end else begin
        window_cycles_q <= window_cycles_q + 1'b1;
        window_errors_q <= window_errors;
      end
    end
  end

  // Counters: saturating, any write clears. The arms assign rather than
  // return, because the coverage tool never counts an if arm that returns.
  function automatic reg_data_t count(reg_data_t value, logic increment, logic clear);
    reg_data_t result;
    result = value;
    if (clear) result = '0;
    else if (increment && value != '1) result = value + 1'b1;
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_errors_q <= '0;
      rewinds_q    <= '0;
      retrains_q   <= '0;
    end else begin
      crc_errors_q <= count(
          crc_errors_q, crc_error_i, access && write_ok && offset == ADDR_CRC_ERRORS
      );
      rewinds_q <= count(rewinds_q, rewind_i, access && write_ok && offset == ADDR_REWINDS);
      retrains_q <= count(
          retrains_q, retrain_event_i, access && write_ok && offset == ADDR_RETRAINS
      );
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

  assign reg_rsp_o     = rsp_q;
  assign enable_o      = enable_q;
  assign retrain_o     = retrain_q || crc_retrain_q;
  assign latency_o     = latency_q;
  assign retry_limit_o = retry_limit_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q.ready |=> !rsp_q.ready)
  else $error("lny_link_regs: response longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latency_q >= LatencyLow && latency_q <= LatencyHigh)
  else $error("lny_link_regs: latency out of range");

endmodule
