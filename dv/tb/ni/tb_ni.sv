// Two NIs joined by a network model, each with a core and an SRAM

module tb_ni;
  import lny_pkg::*;
  import ni_tb_pkg::*;

  localparam tile_xy_t TileA = '{y: CoordBits'(2), x: CoordBits'(1)};
  localparam tile_xy_t TileB = '{y: CoordBits'(1), x: CoordBits'(3)};
  localparam tile_xy_t MeshMax = '{y: CoordBits'(4), x: CoordBits'(5)};
  localparam tile_xy_t TileC = '{y: CoordBits'(4), x: CoordBits'(5)};
  localparam tile_xy_t TileD = '{y: CoordBits'(0), x: CoordBits'(0)};
  localparam tile_xy_t TileE = '{y: CoordBits'(3), x: CoordBits'(2)};

  localparam reg_addr_t RegTimeout = RegNiBase + 14'h0;
  localparam reg_addr_t RegSettle = RegNiBase + 14'h1;
  localparam reg_addr_t RegInjectShared = RegNiBase + 14'h2;
  localparam reg_addr_t RegTags = RegNiBase + 14'h3;
  localparam reg_addr_t RegHold = RegNiBase + 14'h4;
  localparam reg_addr_t RegTimeouts = RegNiBase + 14'h5;
  localparam reg_addr_t RegErrorsIn = RegNiBase + 14'h6;
  localparam reg_addr_t RegErrorsOut = RegNiBase + 14'h7;
  localparam reg_addr_t RegControl = RegNiBase + 14'h8;
  localparam reg_addr_t RegStaleRequests = RegNiBase + 14'h9;
  localparam reg_addr_t RegStaleResponses = RegNiBase + 14'hA;
  localparam int TimeoutReset = 32'h1_0000;

  logic       clk;
  logic       rst_n;
  logic       epoch;
  logic       old_bank_released;
  reg_req_t   reg_req          [2];
  reg_rsp_t   reg_rsp          [2];
  log_event_t events           [2];
  int         timeout_events   [2];
  int         poisoned_events  [2];
  int         other_events     [2];
  int         stale_request_events [2];
  int         stale_response_events[2];
  log_event_t last_event       [2];
  longint     cycle;
  longint     cycle_limit;
  int         seed;
  string      test_name;
  int         local_failures;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ni_axi_if #(.DutIsManager(1'b0)) core_a_if (.clk_i(clk), .rst_ni(rst_n));
  ni_axi_if #(.DutIsManager(1'b1)) mem_a_if (.clk_i(clk), .rst_ni(rst_n));
  ni_net_if net_a_if (.clk_i(clk), .rst_ni(rst_n));
  ni_axi_if #(.DutIsManager(1'b0)) core_b_if (.clk_i(clk), .rst_ni(rst_n));
  ni_axi_if #(.DutIsManager(1'b1)) mem_b_if (.clk_i(clk), .rst_ni(rst_n));
  ni_net_if net_b_if (.clk_i(clk), .rst_ni(rst_n));

  assign net_a_if.epoch = epoch;
  assign net_b_if.epoch = epoch;

  // Time base of each NI. The low 32 bits wrap early in every run, and B
  // may run a cycle apart from A, as two synced routers can.
  logic [TimeBits-1:0] time_value[2];
  logic                time_valid[2];
  int                  time_skew;

  initial begin
    time_skew = 0;
    void'($value$plusargs("time_skew=%d", time_skew));
    time_value[0] = {32'h0000_0001, 32'hFFFF_F000} + TimeBits'($urandom_range(0, 2000));
    time_value[1] = time_value[0] + TimeBits'(time_skew);
    time_valid[0] = 1'b1;
    time_valid[1] = 1'b1;
  end

  always @(posedge clk) begin
    time_value[0] <= time_value[0] + 1'b1;
    time_value[1] <= time_value[1] + 1'b1;
  end

  assign net_a_if.time_value = time_value[0];
  assign net_b_if.time_value = time_value[1];

  lny_ni u_ni_a (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tile_xy_i          (TileA),
      .mesh_max_i         (MeshMax),
      .core_req_i         (core_a_if.req),
      .core_rsp_o         (core_a_if.rsp),
      .mem_req_o          (mem_a_if.req),
      .mem_rsp_i          (mem_a_if.rsp),
      .inject_valid_o     (net_a_if.inject_valid),
      .inject_flit_o      (net_a_if.inject_flit),
      .inject_credit_i    (net_a_if.inject_credit),
      .inject_reserve_i   (net_a_if.reservation),
      .eject_valid_i      (net_a_if.eject_valid),
      .eject_flit_i       (net_a_if.eject_flit),
      .eject_credit_o     (net_a_if.eject_credit),
      .guard_error_valid_i(net_a_if.guard_error_valid),
      .guard_error_head_i (net_a_if.guard_error_head),
      .guard_error_ready_o(net_a_if.guard_error_ready),
      .epoch_i            (epoch),
      .old_bank_released_i(old_bank_released),
      .time_i             (time_value[0]),
      .time_valid_i       (time_valid[0]),
      .time_load_i        (1'b0),
      .sched_tx_valid_i   (1'b0),
      .sched_tx_i         ('0),
      .sched_tx_ready_o   (),
      .sched_rx_valid_o   (),
      .sched_rx_o         (),
      .sched_rx_ready_i   (1'b1),
      .sched_injected_o   (),
      .sched_late_o       (),
      .sched_delivered_o  (),
      .reg_req_i          (reg_req[0]),
      .reg_rsp_o          (reg_rsp[0]),
      .event_o            (events[0])
  );

  lny_ni u_ni_b (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tile_xy_i          (TileB),
      .mesh_max_i         (MeshMax),
      .core_req_i         (core_b_if.req),
      .core_rsp_o         (core_b_if.rsp),
      .mem_req_o          (mem_b_if.req),
      .mem_rsp_i          (mem_b_if.rsp),
      .inject_valid_o     (net_b_if.inject_valid),
      .inject_flit_o      (net_b_if.inject_flit),
      .inject_credit_i    (net_b_if.inject_credit),
      .inject_reserve_i   (net_b_if.reservation),
      .eject_valid_i      (net_b_if.eject_valid),
      .eject_flit_i       (net_b_if.eject_flit),
      .eject_credit_o     (net_b_if.eject_credit),
      .guard_error_valid_i(net_b_if.guard_error_valid),
      .guard_error_head_i (net_b_if.guard_error_head),
      .guard_error_ready_o(net_b_if.guard_error_ready),
      .epoch_i            (epoch),
      .old_bank_released_i(old_bank_released),
      .time_i             (time_value[1]),
      .time_valid_i       (time_valid[1]),
      .time_load_i        (1'b0),
      .sched_tx_valid_i   (1'b0),
      .sched_tx_i         ('0),
      .sched_tx_ready_o   (),
      .sched_rx_valid_o   (),
      .sched_rx_o         (),
      .sched_rx_ready_i   (1'b1),
      .sched_injected_o   (),
      .sched_late_o       (),
      .sched_delivered_o  (),
      .reg_req_i          (reg_req[1]),
      .reg_rsp_o          (reg_rsp[1]),
      .event_o            (events[1])
  );

  // Event counts
  for (genvar tile = 0; tile < 2; tile++) begin : g_events
    always @(posedge clk) begin
      if (rst_n && events[tile].valid) begin
        last_event[tile] <= events[tile];
        case (events[tile].reason)
          EVENT_TIMEOUT:        timeout_events[tile]++;
          EVENT_POISONED_REQ:   poisoned_events[tile]++;
          EVENT_STALE_REQUEST:  stale_request_events[tile]++;
          EVENT_STALE_RESPONSE: stale_response_events[tile]++;
          default:              other_events[tile]++;
        endcase
      end
    end
  end

  // Port-level trace for debugging
  bit trace_ports;
  initial trace_ports = $test$plusargs("trace_ports");
  always @(posedge clk) begin
    if (trace_ports && net_a_if.inject_credit.valid)
      $display("%0d port A inject credit vc %0d", cycle, net_a_if.inject_credit.vc);
    if (trace_ports && net_a_if.inject_valid)
      $display("%0d port A inject vc %0d", cycle, net_a_if.inject_flit.vc);
    if (trace_ports && net_a_if.eject_credit.valid)
      $display("%0d port A eject credit vc %0d", cycle, net_a_if.eject_credit.vc);
    if (trace_ports && net_a_if.eject_valid)
      $display("%0d port A eject vc %0d", cycle, net_a_if.eject_flit.vc);
  end

  // Watchdog and the cycle count every checker reads
  assign cycle = ni_tb_status_pkg::now;
  always @(posedge clk) begin
    ni_tb_status_pkg::now <= ni_tb_status_pkg::now + 1;
    if (cycle > cycle_limit) begin
      $error("watchdog: %0d cycles in test %s", cycle, test_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    local_failures++;
    $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // The NI answers one cycle after valid
  task automatic reg_access(int tile, bit write, reg_addr_t address, reg_data_t wdata,
                            output reg_data_t rdata, output bit error);
    int waited = 0;
    reg_req[tile] <= '{valid: 1'b1, write: write, addr: address, wdata: wdata};
    @(posedge clk);
    do begin
      @(posedge clk);
      waited++;
    end while (!reg_rsp[tile].ready && waited < 20);
    check(waited == 1, $sformatf("register access %h on tile %0d answered after %0d cycles", address,
                                 tile, waited));
    rdata = reg_rsp[tile].rdata;
    error = reg_rsp[tile].error;
    reg_req[tile] <= '0;
    @(posedge clk);
  endtask

  task automatic reg_write(int tile, reg_addr_t address, reg_data_t value);
    reg_data_t rdata;
    bit        error;
    reg_access(tile, 1'b1, address, value, rdata, error);
    check(!error, $sformatf("register write %h on tile %0d answered with an error", address, tile));
  endtask

  task automatic reg_read(int tile, reg_addr_t address, output reg_data_t value);
    bit error;
    reg_access(tile, 1'b0, address, '0, value, error);
    check(!error, $sformatf("register read %h on tile %0d answered with an error", address, tile));
  endtask

  `include "ni_tests.svh"
  `include "ni_tests_lifetime.svh"
  `include "ni_tests_order.svh"

endmodule
