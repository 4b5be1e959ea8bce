// APB4 subordinate that masters the register bus
//
// An access phase is turned into one register-bus request, held until the
// bus answers, and PREADY is raised for one cycle with the captured answer.
// A write with a partial strobe is refused with PSLVERR and never reaches
// the bus, because every register is a whole word.

module lny_cfg_apb #(
    parameter type apb_req_t = lny_pkg::apb_req_t,
    parameter type apb_rsp_t = lny_pkg::apb_rsp_t,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // PPROT is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,
    output reg_req_t bus_req_o,
    input  reg_rsp_t bus_rsp_i
);

  import lny_pkg::reg_addr_t;
  import lny_pkg::reg_data_t;

  localparam logic [3:0] FullStrobe = 4'hF;

  typedef enum logic [1:0] {
    StateIdle,
    StateWait,
    StateAnswer
  } state_e;

  state_e    state_q;
  logic      access;
  logic      strobe_error;
  logic      request_valid_q;
  logic      request_write_q;
  reg_addr_t request_addr_q;
  reg_data_t request_wdata_q;
  logic      pready_q;
  logic      pslverr_q;
  reg_data_t prdata_q;

  assign access = apb_req_i.psel && apb_req_i.penable && (state_q == StateIdle);
  assign strobe_error = apb_req_i.pwrite && (apb_req_i.pstrb != FullStrobe);

  // Transfer control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StateIdle;
      request_valid_q <= 1'b0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
    end else begin
      pready_q <= 1'b0;
      case (state_q)
        StateIdle: begin
          if (access && strobe_error) begin
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
            state_q   <= StateAnswer;
          end else if (access) begin
            request_valid_q <= 1'b1;
            state_q         <= StateWait;
          end
        end
        StateWait: begin
          if (bus_rsp_i.ready) begin
            request_valid_q <= 1'b0;
            pready_q        <= 1'b1;
            pslverr_q       <= bus_rsp_i.error;
            state_q         <= StateAnswer;
          end
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase
    end
  end

  // Request and answer data
  always_ff @(posedge clk_i) begin
    if (access) begin
      request_write_q <= apb_req_i.pwrite;
      request_addr_q  <= apb_req_i.paddr[lny_pkg::ApbAddrBits-1:2];
      request_wdata_q <= apb_req_i.pwdata;
      prdata_q        <= '0;
    end else if (state_q == StateWait && bus_rsp_i.ready && !request_write_q) begin
      prdata_q <= bus_rsp_i.rdata;
    end
  end

  always_comb begin
    bus_req_o       = '0;
    bus_req_o.valid = request_valid_q;
    bus_req_o.write = request_write_q;
    bus_req_o.addr  = request_addr_q;
    bus_req_o.wdata = request_wdata_q;
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.pslverr = pready_q && pslverr_q;
    apb_rsp_o.prdata  = prdata_q;
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pready_q && !(apb_req_i.psel && apb_req_i.penable)))
  else $error("lny_cfg_apb: PREADY outside an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q == StateWait && !(apb_req_i.psel && apb_req_i.penable)))
  else $error("lny_cfg_apb: transfer abandoned before PREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q == StateWait && !$stable(
      apb_req_i.paddr
  )))
  else $error("lny_cfg_apb: PADDR changed during a transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bus_rsp_i.ready && !request_valid_q))
  else $error("lny_cfg_apb: bus answer without a request");

endmodule
