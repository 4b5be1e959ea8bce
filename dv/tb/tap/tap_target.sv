// Register-bus target that logs every access it answers or loses

module tap_target
  import lny_pkg::*;
  import cfg_apb_pkg::*;
  import tap_pkg::*;
#(
    parameter int Tile  = 0,
    parameter int Index = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t req_i,
    output reg_rsp_t rsp_o
);

  logic [31:0] storage[int];
  int          count_q;
  int          latency_q;
  int          held_latency_q;
  logic        answered_q;
  logic        active_q;
  realtime     start_time_q;
  reg_req_t    held_q;
  logic [31:0] junk_q;

  function automatic logic [31:0] stored(int addr);
    return storage.exists(addr) ? storage[addr] : target_default(addr);
  endfunction

  // The latency is fixed when the access starts, so a test may change
  // forced_latency at any time
  function automatic int latency_now();
    if (active_q) return held_latency_q;
    return forced_latency[Tile] >= 0 ? forced_latency[Tile] : latency_q;
  endfunction

  always_comb begin
    rsp_o = '0;
    if (req_i.valid && !answered_q && !target_hangs(int'(req_i.addr)) &&
        count_q == target_latency(int'(req_i.addr), latency_now())) begin
      rsp_o.ready = 1'b1;
      rsp_o.error = target_errors(int'(req_i.addr));
      rsp_o.rdata = req_i.write ? junk_q : stored(int'(req_i.addr));
    end
  end

  initial begin
    active_q = 1'b0;
    answered_q = 1'b0;
    junk_q = $urandom();
    latency_q = draw_latency();
  end

  function automatic void log_access(logic answered, logic error, logic [31:0] rdata);
    bus_access_t entry;
    entry.tile = Tile;
    entry.target = Index;
    entry.start_time = start_time_q;
    entry.end_time = $realtime;
    entry.answered = answered;
    entry.write = held_q.write;
    entry.addr = held_q.addr;
    entry.wdata = held_q.wdata;
    entry.rdata = rdata;
    entry.error = error;
    bus_log.push_back(entry);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (active_q && !answered_q) log_access(1'b0, 1'b1, '0);
      count_q    <= 0;
      answered_q <= 1'b0;
      active_q   <= 1'b0;
    end else if (req_i.valid && !answered_q) begin
      if (!active_q) begin
        if (expected_target(int'(req_i.addr)) != Index) begin
          $error("tile %0d target %0d: request for word %h", Tile, Index, req_i.addr);
        end
        start_time_q = $realtime;
        held_latency_q = latency_now();
      end else if (req_i != held_q) begin
        $error("tile %0d target %0d: request changed before ready", Tile, Index);
      end
      active_q <= 1'b1;
      held_q = req_i;
      if (rsp_o.ready) begin
        log_access(1'b1, rsp_o.error, rsp_o.rdata);
        if (req_i.write && !rsp_o.error) storage[int'(req_i.addr)] = req_i.wdata;
        answered_q <= 1'b1;
        count_q    <= 0;
        junk_q     <= $urandom();
        latency_q  <= draw_latency();
      end else begin
        count_q <= count_q + 1;
      end
    end else if (!req_i.valid) begin
      if (active_q && !answered_q) log_access(1'b0, 1'b1, '0);
      answered_q <= 1'b0;
      active_q   <= 1'b0;
      count_q    <= 0;
    end
  end

endmodule
