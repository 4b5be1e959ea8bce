// AXI4 manager standing in for a tile's core, one burst at a time

`timescale 1ps / 1ps

module tb_gls_core
  import lny_pkg::*;
(
    input  logic     clk_i,
    output axi_req_t req_o,
    input  axi_rsp_t rsp_i
);

  // Outputs change 400 ps after the rising edge, inputs are sampled at it
  localparam int Skew = 400;

  initial req_o = '0;

  task automatic write(input axi_addr_t address, input data_t beats[$], input axi_id_t id,
                       output axi_resp_e resp);
    axi_req_t next;
    int       sent;
    next = req_o;
    next.aw = '{id: id, addr: address, len: 8'(beats.size() - 1), size: SizeFull,
                burst: BurstIncr, user: ATOMIC_NONE};
    next.aw_valid = 1'b1;
    next.w = '{data: beats[0], strb: '1, last: beats.size() == 1};
    next.w_valid = 1'b1;
    req_o <= #Skew next;
    sent = 0;

    // Address and data handshakes are independent
    while (next.aw_valid || next.w_valid) begin
      @(posedge clk_i);
      if (next.aw_valid && rsp_i.aw_ready) next.aw_valid = 1'b0;
      if (next.w_valid && rsp_i.w_ready) begin
        sent++;
        if (sent == beats.size()) begin
          next.w_valid = 1'b0;
        end else begin
          next.w = '{data: beats[sent], strb: '1, last: sent == beats.size() - 1};
        end
      end
      req_o <= #Skew next;
    end

    next.b_ready = 1'b1;
    req_o <= #Skew next;
    do @(posedge clk_i); while (!rsp_i.b_valid);
    if (rsp_i.b.id !== id) $error("tb_gls_core: B with ID %h for a write with ID %h", rsp_i.b.id, id);
    resp = rsp_i.b.resp;
    next.b_ready = 1'b0;
    req_o <= #Skew next;
  endtask

  task automatic read(input axi_addr_t address, input int length, input axi_id_t id,
                      output data_t beats[$], output axi_resp_e resp);
    axi_req_t next;
    next = req_o;
    next.ar = '{id: id, addr: address, len: 8'(length - 1), size: SizeFull, burst: BurstIncr};
    next.ar_valid = 1'b1;
    req_o <= #Skew next;
    do @(posedge clk_i); while (!rsp_i.ar_ready);
    next.ar_valid = 1'b0;
    next.r_ready = 1'b1;
    req_o <= #Skew next;
    beats.delete();
    resp = RESP_OKAY;
    forever begin
      do @(posedge clk_i); while (!rsp_i.r_valid);
      if (rsp_i.r.id !== id) $error("tb_gls_core: R with ID %h for a read with ID %h", rsp_i.r.id, id);
      if (rsp_i.r.resp != RESP_OKAY) resp = rsp_i.r.resp;
      beats.push_back(rsp_i.r.data);
      if (rsp_i.r.last) break;
    end
    next.r_ready = 1'b0;
    req_o <= #Skew next;
  endtask

endmodule
