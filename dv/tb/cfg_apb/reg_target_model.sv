// Register-bus target with random latency, error and hang addresses

module reg_target_model
  import lny_pkg::*;
  import cfg_apb_pkg::*;
#(
    parameter int Index = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t req_i,
    output reg_rsp_t rsp_o,
    output int       accesses_o,
    output int       abandoned_o,
    output int       errors_o,
    output reg_req_t last_o
);

  logic     [31:0] storage    [int];
  int              count_q;
  int              latency_q;
  logic            answered_q;
  logic            active_q;
  reg_req_t        held_q;
  logic     [31:0] junk;

  function automatic logic [31:0] stored(int addr);
    return storage.exists(addr) ? storage[addr] : target_default(addr);
  endfunction

  always_comb begin
    rsp_o = '0;
    if (req_i.valid && !answered_q && !target_hangs(
            int'(req_i.addr)
        ) && count_q == target_latency(
            int'(req_i.addr), latency_q
        )) begin
      rsp_o.ready = 1'b1;
      rsp_o.error = target_errors(int'(req_i.addr));
      rsp_o.rdata = req_i.write ? junk : stored(int'(req_i.addr));
    end
  end

  initial begin
    accesses_o  = 0;
    abandoned_o = 0;
    errors_o    = 0;
    junk        = $urandom();
    latency_q   = draw_latency();
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (active_q && !answered_q) abandoned_o++;
      count_q    <= 0;
      answered_q <= 1'b0;
      active_q   <= 1'b0;
    end else begin
      if (req_i.valid && !answered_q) begin
        if (!active_q) begin
          if (expected_target(int'(req_i.addr)) != Index) begin
            errors_o++;
            $error("target %0d: request for word %h", Index, req_i.addr);
          end
        end else if (req_i != held_q) begin
          errors_o++;
          $error("target %0d: request changed before ready", Index);
        end
        active_q <= 1'b1;
        held_q   <= req_i;
        if (rsp_o.ready) begin
          answered_q <= 1'b1;
          count_q    <= 0;
          accesses_o++;
          last_o = req_i;
          if (req_i.write && !rsp_o.error) storage[int'(req_i.addr)] = req_i.wdata;
          junk <= $urandom();
          latency_q <= draw_latency();
        end else begin
          count_q <= count_q + 1;
        end
      end else if (!req_i.valid) begin
        if (active_q && !answered_q) abandoned_o++;
        answered_q <= 1'b0;
        active_q   <= 1'b0;
        count_q    <= 0;
      end
    end
  end

endmodule
