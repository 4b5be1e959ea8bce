// lny_cfg_count against a model of the counter register map

`timescale 1ns / 1ps

module tb_cfg_count
  import lny_pkg::*;
#(
    parameter int CountBits = 32
);

  localparam int EventCount = MeshPorts + PortCount + 1;
  localparam int Counters = 30;
  localparam int Accesses = 4000;
  localparam int CycleLimit = 200000;
  localparam logic [CountBits-1:0] AllOnes = '1;

  logic                        clk;
  logic                        rst_n;
  reg_req_t                    reg_req;
  reg_rsp_t                    reg_rsp;
  log_event_t [EventCount-1:0] events;
  logic       [ PortCount-1:0] flit_valid;
  vc_t        [ PortCount-1:0] flit_vc;

  // Model: counters, the previous cycle's increments and the decode
  longint                      model        [Counters];
  int                          pending      [Counters];
  int                          errors;
  int                          cycles;
  int                          traffic_percent;
  int                          saturated;
  int                          wrapped;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  lny_cfg_count #(
      .EventCount(EventCount),
      .CountBits (CountBits)
  ) u_count (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .event_i     (events),
      .flit_valid_i(flit_valid),
      .flit_vc_i   (flit_vc)
  );

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Counter index of a word offset in the block, or -1
  function automatic int counter_of(int offset);
    if (offset < 'h14) return (offset % 4 == 3) ? -1 : (offset / 4) * 3 + offset % 4;
    if (offset >= 'h20 && offset <= 'h2E) return 15 + offset - 'h20;
    return -1;
  endfunction

  function automatic logic is_flit_counter(int index);
    return index < 15;
  endfunction

  // Increments that the current inputs call for
  function automatic void count_inputs(ref int step[Counters]);
    foreach (step[index]) step[index] = 0;
    for (int port = 0; port < PortCount; port++) begin
      if (flit_valid[port]) begin
        int flit_class = (flit_vc[port] == VcSched) ? 2 : (flit_vc[port] >= VcRspBase ? 1 : 0);
        step[port*3+flit_class]++;
      end
    end
    for (int index = 0; index < EventCount; index++) begin
      log_event_t value = events[index];
      if (!value.valid) continue;
      if (value.port != PORT_L) begin
        case (value.reason)
          EVENT_CRC_ERROR: step[15+int'(value.port)]++;
          EVENT_REWIND: step[19+int'(value.port)]++;
          EVENT_RETRAIN: step[23+int'(value.port)]++;
          default: ;
        endcase
      end
      case (value.reason)
        EVENT_TURN_DENIED, EVENT_DEAD_OUTPUT, EVENT_EMPTY_SET, EVENT_RELEASED_BANK: step[27]++;
        EVENT_TIMEOUT: step[28]++;
        EVENT_DEMOTION: step[29]++;
        default: ;
      endcase
    end
  endfunction

  // Model update at each edge: clears of this edge first, then the
  // increments registered at the previous edge
  function automatic void model_edge(int clear_index, logic clear_all);
    int step[Counters];
    count_inputs(step);
    for (int index = 0; index < Counters; index++) begin
      longint value = (clear_all || clear_index == index) ? 0 : model[index];
      value += pending[index];
      if (value > longint'(AllOnes)) begin
        if (is_flit_counter(index)) begin
          value -= longint'(AllOnes) + 1;
          wrapped++;
        end else begin
          value = longint'(AllOnes);
          saturated++;
        end
      end
      model[index]   = value;
      pending[index] = step[index];
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  // Random inputs after every edge
  always @(posedge clk) begin
    #0.2;
    for (int port = 0; port < PortCount; port++) begin
      flit_valid[port] = ($urandom_range(99) < traffic_percent);
      flit_vc[port] = vc_t'($urandom_range(VcCount - 1));
    end
    for (int index = 0; index < EventCount; index++) begin
      events[index] = '0;
      if ($urandom_range(99) < traffic_percent / 2) begin
        events[index].valid = 1'b1;
        events[index].reason = event_reason_e'($urandom_range(12));
        events[index].port = port_e'($urandom_range(4));
        events[index].vc = vc_t'($urandom_range(VcCount - 1));
      end
    end
  end

  // One register access. The block answers one cycle after valid, and a
  // write takes effect at the edge that ends the first valid cycle.
  task automatic access(input logic write, input int offset, input reg_data_t wdata);
    int        index;
    logic      mapped;
    logic      clear_all;
    reg_data_t expected;
    index = counter_of(offset);
    mapped = (index >= 0) || offset == 'h30;
    clear_all = write && offset == 'h30 && wdata[0];
    reg_req = '{valid: 1'b1, write: write, addr: reg_addr_t'(RegCountBase + offset), wdata: wdata};
    @(posedge clk);
    expected = (!write && index >= 0) ? reg_data_t'(model[index]) : '0;
    model_edge((write && index >= 0) ? index : -1, clear_all);
    #0.1;
    if (!reg_rsp.ready) fail($sformatf("offset %h: no answer", offset));
    if (reg_rsp.error !== !mapped) fail($sformatf("offset %h: error %b", offset, reg_rsp.error));
    if (!write && reg_rsp.rdata !== expected) begin
      fail($sformatf("offset %h: read %h, expected %h", offset, reg_rsp.rdata, expected));
    end
    @(posedge clk);
    model_edge(-1, 1'b0);
    #0.1;
    reg_req.valid = 1'b0;
  endtask

  task automatic idle(int count);
    repeat (count) begin
      @(posedge clk);
      model_edge(-1, 1'b0);
      #0.1;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    saturated = 0;
    wrapped = 0;
    traffic_percent = 0;
    reg_req = '0;
    events = '0;
    flit_valid = '0;
    flit_vc = '0;
    foreach (model[index]) model[index] = 0;
    foreach (pending[index]) pending[index] = 0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // An access in the first cycle after reset, then every word
    access(1'b0, 'h00, '0);
    for (int offset = 0; offset < 'h40; offset++) access(1'b0, offset, '0);

    // Traffic with reads, clears and COUNT_CLEAR
    traffic_percent = 30;
    for (int count = 0; count < Accesses; count++) begin
      int offset = ($urandom_range(9) == 0) ? $urandom_range('h3F) : $urandom_range('h2E);
      case ($urandom_range(19))
        0: access(1'b1, offset, $urandom());
        1: access(1'b1, 'h30, reg_data_t'($urandom_range(1)));
        default: access(1'b0, offset, '0);
      endcase
      if ($urandom_range(3) == 0) idle($urandom_range(1, 40));
      if (count == Accesses / 2) traffic_percent = 90;
    end

    // Reset in mid-traffic clears every counter
    #0.3 rst_n = 1'b0;
    foreach (model[index]) model[index] = 0;
    foreach (pending[index]) pending[index] = 0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    traffic_percent = 0;
    #0.1;
    @(posedge clk);
    model_edge(-1, 1'b0);
    #0.1;
    for (int offset = 0; offset < 'h30; offset++) access(1'b0, offset, '0);

    $display("cfg_count: %0d cycles, %0d wraps and %0d saturations in the model", cycles, wrapped,
             saturated);
    if (CountBits < 16 && (wrapped == 0 || saturated == 0)) fail("no wrap or saturation reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
