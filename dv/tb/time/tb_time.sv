// lny_time: sync arithmetic, flood, pad steps, commit, drain, release, reset

module tb_time;

  import lny_pkg::*;
  import tb_time_model::*;

  localparam int CycleLimit = 200000;
  localparam int GridSide = 3;
  localparam int GridCount = GridSide * GridSide;

  // Register word addresses
  localparam reg_addr_t AddrRoot = RegTimeBase + 'h0;
  localparam reg_addr_t AddrCut = RegTimeBase + 'h1;
  localparam reg_addr_t AddrTimeLo = RegTimeBase + 'h2;
  localparam reg_addr_t AddrTimeHi = RegTimeBase + 'h3;
  localparam reg_addr_t AddrLoadLo = RegTimeBase + 'h4;
  localparam reg_addr_t AddrLoadHi = RegTimeBase + 'h5;
  localparam reg_addr_t AddrCommand = RegTimeBase + 'h6;
  localparam reg_addr_t AddrStatus = RegTimeBase + 'h7;
  localparam reg_addr_t AddrPhase = RegTimeBase + 'h8;
  localparam reg_addr_t AddrEpoch = RegTimeBase + 'h9;
  localparam reg_addr_t AddrCommitLo = RegTimeBase + 'hA;
  localparam reg_addr_t AddrCommitHi = RegTimeBase + 'hB;
  localparam reg_addr_t AddrCommitArm = RegTimeBase + 'hC;
  localparam reg_addr_t AddrDrain = RegTimeBase + 'hD;
  localparam reg_addr_t AddrHeads = RegTimeBase + 'hE;
  localparam reg_addr_t AddrSyncs = RegTimeBase + 'hF;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int seed;
  string test_name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // What the run exercised
  int loads_seen;
  int commits_seen;
  int releases_seen;
  int steps_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (time_load) loads_seen++;
      if (commit) commits_seen++;
      if ($rose(bank_released[0]) || $rose(bank_released[1])) releases_seen++;
      if (pad_adjust != '0) steps_seen++;
    end
  end

  // Single unit under test, its neighbours played by the testbench
  logic          [ TimeBits-1:0]      time_value;
  logic                               time_valid;
  logic                               time_load;
  logic                               epoch;
  logic                               commit;
  logic          [          1:0]      bank_live;
  logic          [          1:0]      bank_released;
  logic                               old_bank_released;
  logic          [MeshPorts-1:0]      link_up;
  logic          [MeshPorts-1:0]      link_trained;
  clock_offset_t [MeshPorts-1:0]      clock_offset;
  pad_step_t     [MeshPorts-1:0]      pad_step;
  logic          [MeshPorts-1:0][4:0] latency;
  logic          [MeshPorts-1:0]      sync_tx_valid;
  sync_msg_t     [MeshPorts-1:0]      sync_tx_msg;
  logic          [MeshPorts-1:0]      sync_tx_ready;
  logic          [MeshPorts-1:0]      sync_rx_valid;
  sync_msg_t     [MeshPorts-1:0]      sync_rx_msg;
  logic          [MeshPorts-1:0][1:0] pad_adjust;
  logic          [PortCount-1:0]      arrive_valid;
  logic          [PortCount-1:0]      arrive_epoch;
  logic          [PortCount-1:0]      leave_valid;
  logic          [PortCount-1:0]      leave_epoch;
  logic          [PortCount-1:0]      drop_valid;
  logic          [PortCount-1:0]      drop_epoch;
  reg_req_t                           ni_req;
  reg_rsp_t                           ni_rsp;
  reg_req_t                           reg_req;
  reg_rsp_t                           reg_rsp;

  lny_time u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .time_o             (time_value),
      .time_valid_o       (time_valid),
      .time_load_o        (time_load),
      .epoch_o            (epoch),
      .commit_o           (commit),
      .bank_live_o        (bank_live),
      .bank_released_o    (bank_released),
      .old_bank_released_o(old_bank_released),
      .link_up_i          (link_up),
      .link_trained_i     (link_trained),
      .clock_offset_i     (clock_offset),
      .pad_step_i         (pad_step),
      .latency_i          (latency),
      .sync_tx_valid_o    (sync_tx_valid),
      .sync_tx_msg_o      (sync_tx_msg),
      .sync_tx_ready_i    (sync_tx_ready),
      .sync_rx_valid_i    (sync_rx_valid),
      .sync_rx_msg_i      (sync_rx_msg),
      .pad_adjust_o       (pad_adjust),
      .arrive_valid_i     (arrive_valid),
      .arrive_epoch_i     (arrive_epoch),
      .leave_valid_i      (leave_valid),
      .leave_epoch_i      (leave_epoch),
      .drop_valid_i       (drop_valid),
      .drop_epoch_i       (drop_epoch),
      .ni_reg_req_i       (ni_req),
      .ni_reg_rsp_i       (ni_rsp),
      .reg_req_i          (reg_req),
      .reg_rsp_o          (reg_rsp)
  );

  // Switch register block on the unit's bank state, for the table-write race
  reg_req_t table_req;
  reg_rsp_t table_rsp;
  logic     table_write;
  logic     table_write_bank;
  int       table_writes_seen;

  lny_switch_regs u_switch_regs (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .reg_req_i           (table_req),
      .reg_rsp_o           (table_rsp),
      .bank_live_i         (bank_live),
      .dead_status_i       ('0),
      .reservation_o       (),
      .shared_size_o       (),
      .turn_mask_request_o (),
      .turn_mask_response_o(),
      .dead_mask_o         (),
      .age_limit_o         (),
      .table_bank_o        (),
      .table_select_o      (),
      .table_entry_o       (),
      .table_word_o        (),
      .table_rdata_i       ('0),
      .table_write_o       (table_write),
      .table_write_bank_o  (table_write_bank),
      .table_write_select_o(),
      .table_write_entry_o (),
      .table_write_word_o  (),
      .table_wdata_o       ()
  );

  always @(posedge clk) if (rst_n && table_write) table_writes_seen++;

  // Parent and query state of the unit as the rules give it. A sync that
  // arrives alone is taken in the second cycle after its arrival, and a
  // register write counts once it has been answered.
  parent_model unit_rules = new();
  sync_msg_t   rules_message [$];
  int          rules_port    [$];
  int          rules_due     [$];
  reg_req_t    rules_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_rules.reset(link_up);
      rules_message.delete();
      rules_port.delete();
      rules_due.delete();
      rules_request = '0;
    end else begin
      if (link_up != unit_rules.up) unit_rules.links(link_up);
      if (rules_due.size() > 0 && rules_due[0] <= cycle) begin
        unit_rules.take(rules_port.pop_front(), rules_message.pop_front());
        void'(rules_due.pop_front());
      end
      for (int port = 0; port < MeshPorts; port++) begin
        if (sync_rx_valid[port]) begin
          rules_message.push_back(sync_rx_msg[port]);
          rules_port.push_back(port);
          rules_due.push_back(cycle + 2);
        end
      end
      if (reg_rsp.ready && !reg_rsp.error && rules_request.write) begin
        if (rules_request.addr == AddrRoot) begin
          unit_rules.root = rules_request.wdata[0];
          if (rules_request.wdata[0]) unit_rules.flood();
        end
        if (rules_request.addr == AddrCommand && rules_request.wdata[0]) unit_rules.flood();
        if (rules_request.addr == AddrCommand && rules_request.wdata[1]) unit_rules.valid = 1;
      end
      if (reg_req.valid) rules_request = reg_req;
    end
  end

  // Query number and echo of a sync the unit sends on a port
  function automatic bit query_fields_ok(int port);
    return int'(sync_tx_msg[port].query) == unit_rules.query &&
        int'(sync_tx_msg[port].echo) == unit_rules.seen[port] &&
        sync_tx_msg[port].echo_valid == unit_rules.seen_valid[port];
  endfunction

  function automatic string query_fields(int port);
    return $sformatf("query %0d echo %0d valid %b, expected query %0d echo %0d valid %b",
                     sync_tx_msg[port].query, sync_tx_msg[port].echo,
                     sync_tx_msg[port].echo_valid, unit_rules.query, unit_rules.seen[port],
                     unit_rules.seen_valid[port]);
  endfunction

  // Grid of units on one clock, each tile with its own clock phase
  logic      [GridCount-1:0][ TimeBits-1:0]      grid_time;
  logic      [GridCount-1:0]                     grid_valid;
  logic      [GridCount-1:0]                     grid_commit;
  logic      [GridCount-1:0]                     grid_epoch;
  logic      [GridCount-1:0][MeshPorts-1:0]      grid_up;
  logic      [GridCount-1:0][MeshPorts-1:0]      grid_trained;
  logic      [GridCount-1:0][MeshPorts-1:0]      grid_tx_valid;
  sync_msg_t [GridCount-1:0][MeshPorts-1:0]      grid_tx_msg;
  logic      [GridCount-1:0][MeshPorts-1:0]      grid_rx_valid;
  sync_msg_t [GridCount-1:0][MeshPorts-1:0]      grid_rx_msg;
  logic      [GridCount-1:0][MeshPorts-1:0][1:0] grid_adjust;
  reg_req_t  [GridCount-1:0]                     grid_req;
  reg_rsp_t  [GridCount-1:0]                     grid_rsp;
  int                                            grid_latency;
  clock_offset_t [GridCount-1:0][MeshPorts-1:0]  grid_offset;
  pad_step_t [GridCount-1:0][MeshPorts-1:0]      grid_pad;
  logic      [GridCount-1:0][MeshPorts-1:0]      grid_training;
  logic      [GridCount-1:0][MeshPorts-1:0]      grid_ready;
  int                                            grid_clock      [GridCount];
  int                                            grid_idle       [GridCount][MeshPorts];
  int                                            grid_pad_cycles [GridCount][MeshPorts];
  bit                                            grid_exact;
  logic      [GridCount-1:0]                     grid_reset;
  logic      [GridCount-1:0]                     grid_load;
  int                                            grid_loads;

  // Pad steps in cycles, and links that follow each sync with eight idle
  // words
  always_comb begin
    for (int node = 0; node < GridCount; node++) begin
      for (int port = 0; port < MeshPorts; port++) begin
        grid_pad[node][port] = pad_step_t'(grid_pad_cycles[node][port]);
        grid_ready[node][port] = grid_up[node][port] && !grid_training[node][port] &&
            grid_idle[node][port] == 0;
      end
    end
  end

  for (genvar node = 0; node < GridCount; node++) begin : g_grid
    lny_time u_node (
        .clk_i              (clk),
        .rst_ni             (rst_n && !grid_reset[node]),
        .time_o             (grid_time[node]),
        .time_valid_o       (grid_valid[node]),
        .time_load_o        (grid_load[node]),
        .epoch_o            (grid_epoch[node]),
        .commit_o           (grid_commit[node]),
        .bank_live_o        (),
        .bank_released_o    (),
        .old_bank_released_o(),
        .link_up_i          (grid_up[node]),
        .link_trained_i     (grid_trained[node]),
        .clock_offset_i     (grid_offset[node]),
        .pad_step_i         (grid_pad[node]),
        .latency_i          ({MeshPorts{5'(grid_latency)}}),
        .sync_tx_valid_o    (grid_tx_valid[node]),
        .sync_tx_msg_o      (grid_tx_msg[node]),
        .sync_tx_ready_i    (grid_ready[node]),
        .sync_rx_valid_i    (grid_rx_valid[node]),
        .sync_rx_msg_i      (grid_rx_msg[node]),
        .pad_adjust_o       (grid_adjust[node]),
        .arrive_valid_i     ('0),
        .arrive_epoch_i     ('0),
        .leave_valid_i      ('0),
        .leave_epoch_i      ('0),
        .drop_valid_i       ('0),
        .drop_epoch_i       ('0),
        .ni_reg_req_i       ('0),
        .ni_reg_rsp_i       ('0),
        .reg_req_i          (grid_req[node]),
        .reg_rsp_o          (grid_rsp[node])
    );
  end

  // Links: a sync taken in cycle k reaches the receiver's first edge at or
  // after the sender's edge k + L, which is one cycle later when the sender's
  // clock phase is the larger. The receiver's pad moves that by its steps, as
  // they stand when the word leaves the pad.
  function automatic int neighbour(int node, int port);
    int x, y;
    x = node % GridSide;
    y = node / GridSide;
    case (port)
      0: return (y == 0) ? -1 : node - GridSide;
      1: return (x == GridSide - 1) ? -1 : node + 1;
      2: return (y == GridSide - 1) ? -1 : node + GridSide;
      default: return (x == 0) ? -1 : node - 1;
    endcase
  endfunction

  function automatic int edge_wait(int sender, int receiver);
    return (grid_clock[sender] > grid_clock[receiver]) ? 1 : 0;
  endfunction

  // Trained clock offset of a receiver against a sender, -128 to 127
  function automatic int trained_offset(int receiver, int sender);
    return ((grid_clock[receiver] - grid_clock[sender] + 384) % 256) - 128;
  endfunction

  sync_msg_t flight_msg[GridCount][MeshPorts][$];
  int        flight_due[GridCount][MeshPorts][$];

  always @(posedge clk) if (rst_n) grid_loads <= grid_loads + $countones(grid_load);

  always @(negedge clk) begin
    for (int node = 0; node < GridCount; node++) begin
      for (int port = 0; port < MeshPorts; port++) begin
        if (rst_n && grid_adjust[node][port] == 2'b10) grid_pad_cycles[node][port]--;
        if (rst_n && grid_adjust[node][port] == 2'b01) grid_pad_cycles[node][port]++;
        grid_rx_valid[node][port] = 1'b0;
        grid_rx_msg[node][port]   = '0;
        if (flight_due[node][port].size() > 0 &&
            flight_due[node][port][0] + grid_pad_cycles[node][port] <= cycle) begin
          grid_rx_valid[node][port] = 1'b1;
          grid_rx_msg[node][port]   = flight_msg[node][port].pop_front();
          void'(flight_due[node][port].pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int node = 0; node < GridCount; node++) begin
      for (int port = 0; port < MeshPorts; port++) begin
        int far;
        far = neighbour(node, port);
        if (rst_n && grid_tx_valid[node][port] && grid_ready[node][port] && far >= 0) begin
          flight_msg[far][(port+2)%4].push_back(grid_tx_msg[node][port]);
          flight_due[far][(port+2)%4].push_back(cycle + grid_latency + edge_wait(node, far));
          grid_idle[node][port] <= 8;
        end else if (!rst_n) begin
          grid_idle[node][port] <= 0;
        end else if (grid_idle[node][port] > 0) begin
          grid_idle[node][port] <= grid_idle[node][port] - 1;
        end
        if (rst_n && grid_exact && grid_adjust[node][port] != 2'b00) begin
          $error("grid node %0d port %0d: pad step %b on an exact link", node, port,
                 grid_adjust[node][port]);
          errors++;
        end
      end
    end
  end

  // Checks and helpers
  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic bus_access(input reg_addr_t addr, input bit write, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(negedge clk); while (!reg_rsp.ready);
    rdata   = reg_rsp.rdata;
    error   = reg_rsp.error;
    reg_req = '0;
  endtask

  task automatic write_ok(reg_addr_t addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    bus_access(addr, 1'b1, wdata, rdata, error);
    if (error) fail($sformatf("write of %h to %h refused", wdata, addr));
  endtask

  task automatic write_refused(reg_addr_t addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    bus_access(addr, 1'b1, wdata, rdata, error);
    if (!error) fail($sformatf("write of %h to %h accepted, expected a refusal", wdata, addr));
  endtask

  task automatic read(reg_addr_t addr, output logic [31:0] rdata);
    bit error;
    bus_access(addr, 1'b0, '0, rdata, error);
    if (error) fail($sformatf("read of %h refused", addr));
  endtask

  task automatic grid_write(int node, reg_addr_t addr, logic [31:0] wdata);
    @(negedge clk);
    grid_req[node] = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: wdata};
    do @(negedge clk); while (!grid_rsp[node].ready);
    if (grid_rsp[node].error) fail($sformatf("grid node %0d: write to %h refused", node, addr));
    grid_req[node] = '0;
  endtask

  task automatic ni_timeout_write(logic [23:0] value);
    @(negedge clk);
    ni_req = '{valid: 1'b1, write: 1'b1, addr: RegNiBase, wdata: 32'(value)};
    @(negedge clk);
    ni_rsp = '{ready: 1'b1, error: 1'b0, rdata: '0};
    @(negedge clk);
    ni_req = '0;
    ni_rsp = '0;
  endtask

  task automatic reset_all();
    rst_n         = 1'b0;
    link_up       = '1;
    link_trained  = '0;
    clock_offset  = '0;
    pad_step      = '0;
    latency       = '{default: 5'd8};
    sync_tx_ready = '1;
    sync_rx_valid = '0;
    sync_rx_msg   = '0;
    arrive_valid  = '0;
    arrive_epoch  = '0;
    leave_valid   = '0;
    leave_epoch   = '0;
    drop_valid    = '0;
    drop_epoch    = '0;
    ni_req        = '0;
    ni_rsp        = '0;
    reg_req       = '0;
    grid_req      = '0;
    table_req     = '0;
    grid_up       = '0;
    grid_trained  = '0;
    grid_training = '0;
    grid_offset   = '0;
    grid_clock    = '{default: 0};
    grid_exact    = 1'b1;
    grid_reset    = '0;
    grid_pad_cycles = '{default: 0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Sync arithmetic: one sync at a time, so every load lands three cycles
  // after the arrival
  task automatic expect_sync_result(int port, sync_msg_t message, int offset, int step,
                                    int link_latency, bit expect_load, int measured,
                                    int expect_generation);
    placement_t        placed;
    time_t             expected;
    logic       [ 1:0] adjust;
    logic       [31:0] rdata;
    int                arrival;

    placed  = place(int'(message.phase), offset, int'(message.cut));
    arrival = cycle;
    @(negedge clk);
    sync_rx_valid[port] = 1'b0;
    wait_cycles(2);

    // Cycle arrival + 3
    if (time_load !== expect_load) begin
      fail($sformatf("port %0d: time_load %b, expected %b", port, time_load, expect_load));
    end
    if (expect_load) begin
      expected = arrival_time(message.time_value, link_latency, placed.wrap, step) + 3;
      if (time_value !== expected) begin
        fail($sformatf("port %0d: time %0d after the load, expected %0d", port, time_value, expected
             ));
      end
      adjust = pad_request(placed.wrap + step);
    end else begin
      bit answer;
      bit reply;
      adjust = pad_request(measured);
      // A sync of our generation one or two cycles off is answered on its
      // link, and so is a new query number or the first sync since the link
      // came up
      answer = link_up[port] && int'(message.generation) == expect_generation &&
          measured != 0 && measured >= -2 && measured <= 2;
      reply = unit_rules.reply;
      if (sync_tx_valid !== (MeshPorts'(answer || reply) << port)) begin
        fail($sformatf(
             "port %0d: syncs sent %b after a sync %0d cycles off, pad answer %b, query answer %b",
             port, sync_tx_valid, measured, answer, reply));
      end else if ((answer || reply) && (int'(sync_tx_msg[port].echo) != int'(message.query) ||
                                         !sync_tx_msg[port].echo_valid || !query_fields_ok(port))) begin
        fail($sformatf("port %0d: answer with %s, sync sent with query %0d", port,
                       query_fields(port), message.query));
      end
    end
    if (pad_adjust[port] !== adjust) begin
      fail($sformatf(
           "port %0d: pad request %b, expected %b (wrap %0d step %0d measured %0d)",
           port,
           pad_adjust[port],
           adjust,
           placed.wrap,
           step,
           measured
           ));
    end
    for (int other = 0; other < MeshPorts; other++) begin
      if (other != port && pad_adjust[other] !== 2'b00) begin
        fail($sformatf("port %0d: pad request on port %0d", port, other));
      end
    end

    if (expect_load) begin
      check_forward(placed.phase, int'(message.cut), expect_generation, hops_after(message.hops));
      read(AddrPhase, rdata);
      if (int'(signed'(rdata)) != placed.phase) begin
        fail($sformatf("PHASE %0d, expected %0d", int'(signed'(rdata)), placed.phase));
      end
      read(AddrStatus, rdata);
      if (rdata[10:8] != ((message.hops < 8'd254) ? 3'(port) : 3'd7) ||
          rdata[23:16] != 8'(expect_generation) || !rdata[0]) begin
        fail($sformatf("STATUS %h after a load from port %0d, generation %0d, hops %0d", rdata, port,
                       expect_generation, message.hops));
      end
    end
  endtask

  // A router one hop further from the root than the sender, or 255 when the
  // sender offers no hops
  function automatic int hops_after(int hops);
    return (hops >= 254) ? 255 : hops + 1;
  endfunction

  // The forwarded syncs carry our time in the cycle the link takes them
  task automatic check_forward(int phase, int cut, int generation, int hops);
    bit [MeshPorts-1:0] seen;
    int waited;
    seen   = '0;
    waited = 0;
    while ((seen | ~link_up) != '1 && waited < 40) begin
      sync_tx_ready = $urandom_range(0, 3) != 0 ? '1 : '0;
      for (int port = 0; port < MeshPorts; port++) begin
        if (sync_tx_valid[port] && sync_tx_ready[port] && link_up[port]) begin
          if (sync_tx_msg[port].time_value !== time_value ||
              int'(sync_tx_msg[port].phase) != phase || int'(sync_tx_msg[port].cut) != cut ||
              int'(sync_tx_msg[port].generation) != generation ||
              int'(sync_tx_msg[port].hops) != hops || sync_tx_msg[port].kind != CTRL_SYNC ||
              sync_tx_msg[port].reserved != '0) begin
            fail($sformatf(
                 {
                   "port %0d: forwarded sync time %0d phase %0d cut %0d gen %0d hops %0d, ",
                   "expected time %0d phase %0d cut %0d gen %0d hops %0d"
                 },
                 port,
                 sync_tx_msg[port].time_value,
                 sync_tx_msg[port].phase,
                 sync_tx_msg[port].cut,
                 sync_tx_msg[port].generation,
                 sync_tx_msg[port].hops,
                 time_value,
                 phase,
                 cut,
                 generation,
                 hops
                 ));
          end
          if (!query_fields_ok(port)) begin
            fail($sformatf("port %0d: forwarded sync with %s", port, query_fields(port)));
          end
          seen[port] = 1'b1;
        end
      end
      @(negedge clk);
      waited++;
    end
    sync_tx_ready = '1;
    if ((seen | ~link_up) != '1) fail($sformatf("syncs forwarded on %b only", seen));
  endtask

  task automatic send_sync(int port, sync_msg_t message);
    sync_rx_valid[port] = 1'b1;
    sync_rx_msg[port]   = message;
  endtask

  function automatic sync_msg_t make_sync(time_t launch, int phase, int cut, int generation);
    sync_msg_t message;
    message            = '0;
    message.time_value = launch;
    message.phase      = 16'(phase);
    message.cut        = 16'(cut);
    message.generation = 8'(generation);
    message.kind       = CTRL_SYNC;
    return message;
  endfunction

  task automatic randomize_links();
    for (int port = 0; port < MeshPorts; port++) begin
      clock_offset[port] = 16'($urandom_range(0, 255) - 128);
      pad_step[port]     = PadStepBits'($urandom_range(0, 2) - 1);
      latency[port]      = 5'($urandom_range(LatencyMin, LatencyMax));
    end
  endtask

  // Query number of a neighbour's sync: its last one or a new one, with an
  // echo that answers nothing unless the unit waits for it
  function automatic void randomize_query(ref sync_msg_t message, input int port);
    if ($urandom_range(0, 1) != 0) message.query = 4'($urandom_range(0, 15));
    else message.query = 4'(unit_rules.seen[port]);
    message.echo       = 4'($urandom_range(0, 15));
    message.echo_valid = 1'($urandom_range(0, 1));
  endfunction

  // Test: new floods, same-generation syncs and stale ones
  task automatic test_sync(int rounds);
    int generation;
    int cut;
    int parent;
    int parent_hops;

    generation = $urandom_range(0, 255);
    for (int round = 0; round < rounds; round++) begin
      sync_msg_t message;
      int port;
      int sender_phase;
      int measured;
      time_t launch;

      randomize_links();
      link_up = 4'($urandom_range(1, 15));
      cut = $urandom_range(1, 256);
      sender_phase = cut - $urandom_range(1, 256);
      port = $urandom_range(0, MeshPorts - 1);
      link_up[port] = 1'b1;
      generation = (generation + $urandom_range(1, 127)) % 256;
      launch = {$urandom, $urandom};
      if (round % 7 == 3) launch = 64'hFFFF_FFFF_FFFF_FFF0 + time_t'($urandom_range(0, 15));
      message = make_sync(launch, sender_phase, cut, generation);
      parent_hops = (round % 5 == 2) ? $urandom_range(254, 255) : $urandom_range(0, 255);
      message.hops = 8'(parent_hops);
      // The rules leave open whether a new generation that also brings the
      // last answer queries again, so a new generation brings no answer
      randomize_query(message, port);
      message.echo_valid = 1'b0;
      @(negedge clk);
      send_sync(port, message);
      expect_sync_result(port, message, int'(clock_offset[port]), int'(pad_step[port]),
                         int'(latency[port]), 1'b1, 0, generation);
      parent = port;
      wait_cycles(4);

      // Syncs of the same generation on the other links, from routers no
      // nearer the root than the parent, move only the pad
      for (int other = 0; other < MeshPorts; other++) begin
        if (other == parent) continue;
        measured = $urandom_range(0, 4) - 2;
        @(negedge clk);
        launch  = time_value - time_t'(latency[other]) - time_t'(measured);
        message = make_sync(launch, cut - $urandom_range(1, 256), cut, generation);
        message.hops = 8'($urandom_range(parent_hops, 255));
        randomize_query(message, other);
        send_sync(other, message);
        expect_sync_result(other, message, int'(clock_offset[other]), int'(pad_step[other]),
                           int'(latency[other]), 1'b0, measured, generation);
        wait_cycles(4);
      end

      // A stale generation moves only the pad too
      measured = $urandom_range(0, 2) - 1;
      port = (parent + 1) % MeshPorts;
      @(negedge clk);
      launch  = time_value - time_t'(latency[port]) - time_t'(measured);
      message = make_sync(launch, 0, cut, (generation + 256 - $urandom_range(1, 100)) % 256);
      message.hops = 8'($urandom_range(0, 255));
      randomize_query(message, port);
      send_sync(port, message);
      expect_sync_result(port, message, int'(clock_offset[port]), int'(pad_step[port]),
                         int'(latency[port]), 1'b0, measured, generation);
      wait_cycles(4);
    end
    link_up = '1;
  endtask

  // Test: a sync from the parent of our own generation is worked out again on
  // every arrival, and taken when it moves our time or phase, without a new
  // generation. After the parent link has gone down it is not.
  task automatic test_rederive();
    sync_msg_t message;
    int generation;
    int measured;
    time_t launch;
    logic [31:0] rdata;
    placement_t placed;

    randomize_links();
    generation = 40;
    message = make_sync(64'd5000, 20, 128, generation);
    @(negedge clk);
    send_sync(1, message);
    expect_sync_result(1, message, int'(clock_offset[1]), int'(pad_step[1]), int'(latency[1]), 1'b1,
                       0, generation);
    wait_cycles(10);

    // The parent's time moved by two cycles
    @(negedge clk);
    placed  = place(20, int'(clock_offset[1]), 128);
    launch  = time_value - time_t'(int'(latency[1]) + placed.wrap + int'(pad_step[1])) + 2;
    message = make_sync(launch, 20, 128, generation);
    send_sync(1, message);
    expect_sync_result(1, message, int'(clock_offset[1]), int'(pad_step[1]), int'(latency[1]), 1'b1,
                       0, generation);
    wait_cycles(10);

    // Only the parent's phase moved: no load, but PHASE and the syncs follow
    @(negedge clk);
    placed  = place(-90, int'(clock_offset[1]), 128);
    launch  = time_value - time_t'(int'(latency[1]) + placed.wrap + int'(pad_step[1]));
    message = make_sync(launch, -90, 128, generation);
    send_sync(1, message);
    @(negedge clk);
    sync_rx_valid[1] = 1'b0;
    wait_cycles(2);
    if (time_load) fail("load on a sync that moves only the phase");
    check_forward(placed.phase, 128, generation, 1);
    read(AddrPhase, rdata);
    if (int'(signed'(rdata)) != placed.phase) begin
      fail($sformatf("PHASE %0d after a phase change of the parent, expected %0d",
                     int'(signed'(rdata)), placed.phase));
    end
    wait_cycles(10);

    // The same sync again changes nothing and moves only the pad
    @(negedge clk);
    measured = placed.wrap + int'(pad_step[1]);
    launch   = time_value - time_t'(int'(latency[1]) + measured);
    message  = make_sync(launch, -90, 128, generation);
    send_sync(1, message);
    expect_sync_result(1, message, int'(clock_offset[1]), int'(pad_step[1]), int'(latency[1]), 1'b0,
                       measured, generation);
    wait_cycles(10);

    // Retrain of the parent link: a fresh sync goes out on it
    @(negedge clk);
    link_trained[1] = 1'b1;
    @(negedge clk);
    link_trained[1] = 1'b0;
    begin
      int waited;
      waited = 0;
      while (!(sync_tx_valid[1] && sync_tx_ready[1]) && waited < 10) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 10) fail("no fresh sync after a retrain");
      else if (sync_tx_msg[1].time_value !== time_value) fail("fresh sync with a wrong time");
      else if (!query_fields_ok(1)) fail($sformatf("fresh sync with %s", query_fields(1)));
    end
    wait_cycles(10);

    // A new clock offset and a parent time five cycles on: reload
    clock_offset[1] = 16'($urandom_range(0, 255) - 128);
    pad_step[1] = '0;
    @(negedge clk);
    placed  = place(20, int'(clock_offset[1]), 128);
    launch  = time_value - time_t'(latency[1]) - time_t'(placed.wrap) + 5;
    message = make_sync(launch, 20, 128, generation);
    send_sync(1, message);
    expect_sync_result(1, message, int'(clock_offset[1]), 0, int'(latency[1]), 1'b1, 0, generation);
    wait_cycles(10);

    // The parent link goes down: no parent and no hops on the other links,
    // and its syncs move only the pad
    link_up[1] = 1'b0;
    check_forward(placed.phase, 128, generation, 255);
    read(AddrStatus, rdata);
    if (rdata[10:8] != 3'd7 || !rdata[0]) fail($sformatf("STATUS %h after the parent link went down",
                                                          rdata));
    @(negedge clk);
    launch  = time_value - time_t'(latency[1]) + 9;
    message = make_sync(launch, 20, 128, generation);
    send_sync(1, message);
    expect_sync_result(1, message, int'(clock_offset[1]), 0, int'(latency[1]), 1'b0, -9, generation);
    link_up[1] = 1'b1;
    read(AddrSyncs, rdata);
    if (rdata[15:0] != 16'd6) fail($sformatf("SYNCS received %0d, expected 6", rdata[15:0]));
  endtask

  // A sync of our generation on a link other than the parent's, placed
  // measured cycles late, that must move only the pad
  task automatic expect_pad_only(int port, int generation, int hops, int measured);
    sync_msg_t message;
    time_t launch;
    @(negedge clk);
    launch  = time_value - time_t'(latency[port]) - time_t'(measured);
    message = make_sync(launch, 128 - $urandom_range(1, 256), 128, generation);
    message.hops = 8'(hops);
    send_sync(port, message);
    expect_sync_result(port, message, int'(clock_offset[port]), int'(pad_step[port]),
                       int'(latency[port]), 1'b0, measured, generation);
    wait_cycles(10);
  endtask

  task automatic expect_parent(int port, string label);
    logic [31:0] rdata;
    read(AddrStatus, rdata);
    if (int'(rdata[10:8]) != port) fail($sformatf("%s: parent %0d, expected %0d", label, rdata[10:8],
                                                  port));
  endtask

  // One sync from a neighbour, held for a cycle
  task automatic offer(int port, sync_msg_t message);
    @(negedge clk);
    send_sync(port, message);
    @(negedge clk);
    sync_rx_valid[port] = 1'b0;
  endtask

  // A sync of our generation that arrives exactly on time and needs no whole
  // cycle, so that it moves no pad and agrees with our time. The pad of its
  // link must be as trained.
  task automatic offer_exact(int port, int generation, int hops, int query, int echo,
                             bit echo_valid, output sync_msg_t message);
    int delta;
    delta = ((int'(clock_offset[port]) % 256) + 256) % 256;
    @(negedge clk);
    message = make_sync(time_value - time_t'(latency[port]),
                        127 - delta - $urandom_range(0, 255 - delta), 128, generation);
    message.hops       = 8'(hops);
    message.query      = 4'(query);
    message.echo       = 4'(echo);
    message.echo_valid = echo_valid;
    send_sync(port, message);
    @(negedge clk);
    sync_rx_valid[port] = 1'b0;
  endtask

  // The syncs the unit sends over the next cycles: exactly one on each port
  // of expected, with the given hops and query number, and none elsewhere.
  // The time does not load.
  task automatic expect_sends(logic [MeshPorts-1:0] expected, int hops, int query, string label);
    logic [MeshPorts-1:0] sent;
    sent = '0;
    repeat (30) begin
      if (time_load) fail($sformatf("%s: load", label));
      for (int port = 0; port < MeshPorts; port++) begin
        if (!(sync_tx_valid[port] && sync_tx_ready[port])) continue;
        if (!expected[port] || sent[port]) begin
          fail($sformatf("%s: %s sync on port %0d", label, sent[port] ? "second" : "unexpected",
                         port));
        end else if (int'(sync_tx_msg[port].hops) != hops ||
                     int'(sync_tx_msg[port].query) != query ||
                     int'(sync_tx_msg[port].echo) != unit_rules.seen[port] ||
                     sync_tx_msg[port].echo_valid != unit_rules.seen_valid[port]) begin
          fail($sformatf("%s: port %0d sync with hops %0d %s, expected hops %0d query %0d", label,
                         port, sync_tx_msg[port].hops, query_fields(port), hops, query));
        end
        sent[port] = 1'b1;
      end
      @(negedge clk);
    end
    if (sent != expected) fail($sformatf("%s: syncs on %b, expected %b", label, sent, expected));
  endtask

  // Test: the parent is chosen by hops from the root. A router leaves its
  // parent for a neighbour nearer than the parent. A router that loses its
  // parent offers no hops, queries every link that is up, and takes the
  // first neighbour with hops once every link has answered, whatever its
  // hops. Neighbours answer every new query number once.
  task automatic test_hops();
    sync_msg_t message;
    int generation;
    int query;
    int asked [MeshPorts];
    int order [$];
    time_t launch;
    logic [31:0] rdata;
    placement_t placed;

    randomize_links();
    generation = 90;
    asked = '{default: 0};
    message = make_sync(64'd9000, 20, 128, generation);
    message.hops = 8'd3;
    @(negedge clk);
    send_sync(0, message);
    expect_sync_result(0, message, int'(clock_offset[0]), int'(pad_step[0]), int'(latency[0]), 1'b1,
                       0, generation);
    wait_cycles(10);

    // As near as the parent: only the pad, and an answer to the first sync
    // on the link
    expect_pad_only(2, generation, 3, $urandom_range(0, 4) - 2);
    expect_parent(0, "sync as near as the parent");

    // Nearer than the parent, with our time two cycles off: the new parent
    @(negedge clk);
    placed  = place(-40, int'(clock_offset[2]), 128);
    launch  = time_value - time_t'(int'(latency[2]) + placed.wrap + int'(pad_step[2])) + 2;
    message = make_sync(launch, -40, 128, generation);
    message.hops = 8'd1;
    send_sync(2, message);
    expect_sync_result(2, message, int'(clock_offset[2]), int'(pad_step[2]), int'(latency[2]), 1'b1,
                       0, generation);
    wait_cycles(10);

    // From here on every sync arrives exactly on time
    pad_step = '0;
    query = 0;

    // The first sync since the link came up is answered, and a new query
    // number once
    asked[3] = $urandom_range(0, 15);
    offer_exact(3, generation, 2, asked[3], 0, 0, message);
    expect_sends(4'b1000, 2, query, "first sync on link 3");
    offer_exact(3, generation, 3, asked[3], 0, 0, message);
    expect_sends(4'b0000, 2, query, "same query number");
    asked[3] = (asked[3] + $urandom_range(1, 15)) % 16;
    offer_exact(3, generation, 2, asked[3], 0, 0, message);
    expect_sends(4'b1000, 2, query, "new query number");
    offer_exact(3, generation, 3, asked[3], 0, 0, message);
    expect_sends(4'b0000, 2, query, "new query number again");
    expect_parent(2, "syncs as far as our own");

    // The parent offers no hops: we lose it and query every link
    offer_exact(2, generation, $urandom_range(254, 255), asked[2], 0, 0, message);
    query++;
    expect_sends(4'b1111, 255, query, "parent without hops");
    expect_parent(7, "parent without hops");

    // An offer before the answers is not taken, and neither an echo that is
    // not marked valid nor the echo of our last query number answers
    offer_exact(3, generation, 4, asked[3], query, 1'b0, message);
    expect_sends(4'b0000, 255, query, "offer before the answers");
    offer_exact(0, generation, 255, asked[0], (query + 15) % 16, 1'b1, message);
    expect_sends(4'b0000, 255, query, "echo of the last query number");
    expect_parent(7, "offer before the answers");

    // The answers in any order, the one on link 3 with hops. The last one,
    // on link 1, offers none, so we only query again.
    order = '{0, 2, 3};
    order.shuffle();
    foreach (order[index]) begin
      offer_exact(order[index], generation, (order[index] == 3) ? 4 : 255, asked[order[index]],
                  query, 1'b1, message);
      expect_sends(4'b0000, 255, query, $sformatf("answer on link %0d", order[index]));
    end
    expect_parent(7, "all answers but one");
    offer_exact(1, generation, 255, asked[1], query, 1'b1, message);
    query++;
    expect_sends(4'b1111, 255, query, "last answer");
    expect_parent(7, "last answer without hops");

    // The next offer is taken, with more hops than we had, and its time
    // agrees
    offer_exact(3, generation, 4, asked[3], query, 1'b1, message);
    expect_sends(4'b1111, 5, query, "offer after the answers");
    expect_parent(3, "offer after the answers");
    placed = place(int'(message.phase), int'(clock_offset[3]), 128);
    read(AddrPhase, rdata);
    if (int'(signed'(rdata)) != placed.phase) begin
      fail($sformatf("PHASE %0d from the new parent, expected %0d", int'(signed'(rdata)),
                     placed.phase));
    end

    // The parent link goes down. Link 2 goes down as well, which answers
    // for its neighbour, and the last answer, on link 1, offers hops and is
    // taken at once.
    @(negedge clk);
    link_up[3] = 1'b0;
    query++;
    expect_sends(4'b0111, 255, query, "parent link down");
    offer_exact(0, generation, 255, asked[0], query, 1'b1, message);
    expect_sends(4'b0000, 255, query, "answer on link 0");
    @(negedge clk);
    link_up[2] = 1'b0;
    expect_sends(4'b0000, 255, query, "link 2 down");
    expect_parent(7, "one answer left");
    offer_exact(1, generation, 8, asked[1], query, 1'b1, message);
    query++;
    expect_sends(4'b0011, 9, query, "last answer with hops");
    expect_parent(1, "last answer with hops");

    // A neighbour nearer than the parent still takes over
    @(negedge clk);
    link_up = '1;
    offer_exact(0, generation, 0, asked[0], query, 1'b1, message);
    expect_sends(4'b1111, 1, query, "nearer neighbour");
    expect_parent(0, "nearer neighbour");
  endtask

  // Test: the root floods, never loads, and adopts a newer generation
  task automatic test_root();
    logic [31:0] rdata;
    sync_msg_t message;
    int generation;

    write_ok(AddrCut, 32'd200);
    write_refused(AddrCut, 32'd0);
    write_refused(AddrCut, 32'd257);
    write_refused(AddrCommand, 32'h1);
    write_ok(AddrRoot, 32'h1);
    read(AddrStatus, rdata);
    if (!rdata[0] || rdata[23:16] != 8'd1 || rdata[10:8] != 3'd7) begin
      fail($sformatf("STATUS %h after ROOT", rdata));
    end
    generation = 1;

    // The flood started with the write: look at the syncs that follow
    write_ok(AddrCommand, 32'h1);
    generation = 2;
    check_forward(0, 200, generation, 0);

    // A newer generation from elsewhere is adopted, not loaded
    @(negedge clk);
    message = make_sync(time_value + 1000, 50, 128, 9);
    send_sync(2, message);
    @(negedge clk);
    sync_rx_valid[2] = 1'b0;
    wait_cycles(4);
    if (time_load) fail("root loaded from a sync");
    read(AddrStatus, rdata);
    if (rdata[23:16] != 8'd9) fail($sformatf("root generation %0d, expected 9", rdata[23:16]));

    // The root answers the first sync on a link and each new query number
    // once, and takes no parent from hops
    message = make_sync(time_value + 1000, 50, 128, 9);
    message.hops  = 8'($urandom_range(0, 255));
    message.query = 4'($urandom_range(0, 15));
    offer(1, message);
    expect_sends(4'b0010, 0, 0, "root, first sync on link 1");
    offer(1, message);
    expect_sends(4'b0000, 0, 0, "root, same query number");
    message.query = message.query + 4'($urandom_range(1, 15));
    offer(1, message);
    expect_sends(4'b0010, 0, 0, "root, new query number");
    read(AddrStatus, rdata);
    if (rdata[10:8] != 3'd7) fail($sformatf("root takes parent %0d", rdata[10:8]));

    // A CUT write waits for the next flood: a retrain sync still carries
    // the cut of the last one
    write_ok(AddrCut, 32'd100);
    @(negedge clk);
    link_trained[3] = 1'b1;
    @(negedge clk);
    link_trained[3] = 1'b0;
    if (!sync_tx_valid[3] || int'(sync_tx_msg[3].cut) != 200 || int'(sync_tx_msg[3].phase) != 0 ||
        !query_fields_ok(3)) begin
      fail($sformatf("root sync after a retrain: valid %b cut %0d phase %0d %s", sync_tx_valid[3],
                     sync_tx_msg[3].cut, sync_tx_msg[3].phase, query_fields(3)));
    end
    write_ok(AddrCommand, 32'h1);
    check_forward(0, 100, 10, 0);
    write_ok(AddrRoot, 32'h0);
  endtask

  // Test: software load and the 64-bit read
  task automatic test_load();
    logic [31:0] low;
    logic [31:0] high;
    time_t earlier;

    write_ok(AddrLoadLo, 32'hFFFF_FF00);
    write_ok(AddrLoadHi, 32'h1234_5678);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: AddrCommand, wdata: 32'h2};
    do @(negedge clk); while (!reg_rsp.ready);
    reg_req = '0;
    if (time_load) fail("load: time_load in the cycle of the answer");
    @(negedge clk);
    if (!time_load || time_value !== 64'h1234_5678_FFFF_FF00) begin
      fail($sformatf("load: time %h load %b in the cycle after the answer", time_value, time_load));
    end
    wait_cycles(300);
    earlier = time_value;
    read(AddrTimeLo, low);
    read(AddrTimeHi, high);
    if ({high, low} < earlier || {high, low} > earlier + 4) begin
      fail($sformatf("TIME %h:%h, time before the read %h", high, low, earlier));
    end
    if (high != 32'h1234_5679) fail($sformatf("TIME_HI %h after the carry", high));
  endtask

  // Head events for the drain: random epochs, never below zero, and one
  // old-epoch head kept in the router until well past the drain interval
  commit_model model;
  time_t       commit_at;
  int          drain;
  bit          commit_checking;
  bit          heads_quiet;
  bit          one_old_arrival;
  bit          one_old_drop;
  int          heads_model     [2];
  int          next_arrive     [2];
  int          next_depart     [2];

  always @(negedge clk) begin
    if (commit_checking) begin
      bit keep_old;
      bit only_new;
      keep_old = model.draining && time_value < model.commit_cycle + time_t'(drain) + 100;
      only_new = !keep_old || heads_quiet;
      arrive_valid = '0;
      leave_valid = '0;
      drop_valid = '0;
      next_arrive = '{0, 0};
      next_depart = '{0, 0};
      if (one_old_arrival) begin
        arrive_valid[0] = 1'b1;
        arrive_epoch[0] = !epoch;
        next_arrive[!epoch]++;
        one_old_arrival = 1'b0;
      end
      if (one_old_drop) begin
        drop_valid[0] = 1'b1;
        drop_epoch[0] = !epoch;
        next_depart[!epoch]++;
        one_old_drop = 1'b0;
      end
      for (int port = 0; port < PortCount; port++) begin
        bit e;
        e = only_new ? epoch : 1'($urandom_range(0, 1));
        if (!heads_quiet && $urandom_range(0, 99) < 15) begin
          arrive_valid[port] = 1'b1;
          arrive_epoch[port] = e;
          next_arrive[e]++;
        end
        e = 1'($urandom_range(0, 1));
        if (heads_model[e] - next_depart[e] > ((keep_old && e == !epoch) ? 1 : 0) && $urandom_range(
                0, 99
            ) < (heads_quiet ? 0 : 25)) begin
          if ($urandom_range(0, 3) == 0) begin
            drop_valid[port] = 1'b1;
            drop_epoch[port] = e;
          end else begin
            leave_valid[port] = 1'b1;
            leave_epoch[port] = e;
          end
          next_depart[e]++;
        end
      end
    end
  end

  // Outputs of the ending cycle against the model
  always @(posedge clk) begin
    if (commit_checking && rst_n) begin
      if (commit !== (model.commit_cycle == commit_at && time_value == commit_at)) begin
        fail($sformatf("commit %b at time %0d, T %0d", commit, time_value, commit_at));
      end
      if (epoch !== model.epoch) begin
        fail($sformatf("epoch %b at time %0d, T %0d", epoch, time_value, commit_at));
      end
      if (bank_live !== model.live()) begin
        fail($sformatf("bank_live %b, expected %b at time %0d", bank_live, model.live(), time_value
             ));
      end
      if (bank_released !== model.released_banks()) begin
        fail($sformatf(
             "bank_released %b, expected %b at time %0d",
             bank_released,
             model.released_banks(),
             time_value
             ));
      end
      if (old_bank_released !== !model.draining) fail("old_bank_released");
      if (model.armed && time_value >= commit_at - 2 && time_value <= commit_at + 2 &&
          bank_live !== 2'b11) begin
        fail($sformatf("bank_live %b at time %0d next to the commit", bank_live, time_value));
      end
      model.step(time_value, next_arrive, next_depart);
      for (int e = 0; e < 2; e++) heads_model[e] += next_arrive[e] - next_depart[e];
    end
  end

  // Test: commit at T, drain, release, and the one-bit epoch meeting a bank
  // written and armed again
  task automatic test_commit(int rounds);
    logic [31:0] rdata;

    model = new();
    heads_model = '{0, 0};
    commit_at = '1;

    if (bank_live !== 2'b00 || bank_released !== 2'b00 || epoch !== 1'b0 ||
        !old_bank_released) begin
      fail("state after reset");
    end
    write_ok(AddrEpoch, 32'h0);

    ni_timeout_write(24'h000100);
    write_refused(AddrDrain, 32'h0FF);
    write_refused(AddrDrain, 32'h0);
    drain = $urandom_range(256, 400);
    write_ok(AddrDrain, 32'(drain));
    model.drain = time_t'(drain);
    commit_checking = 1'b1;

    for (int round = 0; round < rounds; round++) begin
      @(negedge clk);
      commit_at = time_value + 40;
      write_ok(AddrCommitLo, commit_at[31:0]);
      write_ok(AddrCommitHi, commit_at[63:32]);
      write_refused(AddrCommitArm, 32'h1);

      @(negedge clk);
      commit_at = time_value + time_t'($urandom_range(300, 600));
      write_ok(AddrCommitLo, commit_at[31:0]);
      write_ok(AddrCommitHi, commit_at[63:32]);
      write_ok(AddrCommitArm, 32'h1);
      model.arm(commit_at);
      write_refused(AddrCommitLo, 32'h0);
      write_refused(AddrEpoch, 32'h1);
      write_ok(AddrCommand, 32'h4);
      model.armed = 0;
      write_refused(AddrCommand, 32'h4);
      write_ok(AddrCommitArm, 32'h1);
      model.arm(commit_at);
      write_refused(AddrCommitArm, 32'h1);

      wait_until_draining();
      write_refused(AddrCommitArm, 32'h1);
      write_refused(AddrDrain, 32'(drain));
      wait_until_released();

      heads_quiet = 1'b1;
      wait_cycles(3);
      read(AddrHeads, rdata);
      if (rdata[9:0] != 10'(heads_model[0]) || rdata[25:16] != 10'(heads_model[1])) begin
        fail($sformatf("HEADS %h, expected %0d and %0d", rdata, heads_model[0], heads_model[1]));
      end
      // A head of the released epoch in the router holds the next arm off
      one_old_arrival = 1'b1;
      wait_cycles(3);
      @(negedge clk);
      commit_at = time_value + 1000;
      write_ok(AddrCommitLo, commit_at[31:0]);
      write_ok(AddrCommitHi, commit_at[63:32]);
      write_refused(AddrCommitArm, 32'h1);
      if (bank_released[!epoch] !== 1'b1) fail("released bank lost its release");
      one_old_drop = 1'b1;
      wait_cycles(3);
      heads_quiet = 1'b0;
    end
    commit_checking = 1'b0;
  endtask

  task automatic wait_until_draining();
    int waited;
    waited = 0;
    while (!model.draining && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!model.draining) fail("no commit");
  endtask

  task automatic wait_until_released();
    int waited;
    waited = 0;
    while (!model.released && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!model.released) fail("no release");
    if (model.commit_cycle + time_t'(drain) + 100 > time_value) begin
      fail("released with an old head still in the router");
    end
  endtask

  // Test: a reset in mid-operation and an access in its first cycle after
  task automatic test_reset();
    logic [31:0] rdata;
    sync_msg_t message;

    message = make_sync(64'd777, 0, 128, 3);
    @(negedge clk);
    send_sync(0, message);
    @(negedge clk);
    sync_rx_valid[0] = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    if (time_value !== '0 || time_valid || time_load || epoch || commit || bank_live !== '0 ||
        bank_released !== '0 || sync_tx_valid !== '0 || pad_adjust !== '0 ||
        reg_rsp.ready) begin
      fail("outputs in reset");
    end
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: AddrStatus, wdata: '0};
    rst_n   = 1'b1;
    @(negedge clk);
    if (!reg_rsp.ready || reg_rsp.error || reg_rsp.rdata !== 32'h0000_0700) begin
      fail($sformatf("first access after reset: %p", reg_rsp));
    end
    reg_req = '0;
    wait_cycles(5);
    if (time_valid) fail("time valid after reset without a sync");

    // The first sync of any generation sets the time
    message = make_sync(64'd100000, 0, 128, 0);
    @(negedge clk);
    send_sync(3, message);
    expect_sync_result(3, message, int'(clock_offset[3]), int'(pad_step[3]), int'(latency[3]), 1'b1,
                       0, 0);
  endtask

  // Test: flood and commit over a grid of units
  task automatic test_grid();
    time_t commit_at;
    int root;
    int spread;
    int commit_times[GridCount];

    grid_latency = $urandom_range(LatencyMin, LatencyMax);
    grid_up = '1;
    for (int node = 0; node < GridCount; node++) begin
      for (int port = 0; port < MeshPorts; port++) begin
        if (neighbour(node, port) < 0) grid_up[node][port] = 1'b0;
      end
    end
    wait_cycles($urandom_range(10, 300));
    root = GridCount / 2;
    grid_write(root, AddrRoot, 32'h1);
    wait_cycles(200);
    for (int node = 0; node < GridCount; node++) begin
      if (!grid_valid[node]) fail($sformatf("grid node %0d: time not valid", node));
      if (grid_time[node] !== grid_time[root]) begin
        fail($sformatf("grid node %0d: time %0d, root %0d", node, grid_time[node], grid_time[root]
             ));
      end
    end

    // Every node commits on the same time value
    commit_at = grid_time[root] + 2000;
    for (int node = 0; node < GridCount; node++) begin
      grid_write(node, AddrCommitLo, commit_at[31:0]);
      grid_write(node, AddrCommitHi, commit_at[63:32]);
      grid_write(node, AddrCommitArm, 32'h1);
    end
    commit_times = '{default: -1};
    spread = 0;
    while (grid_time[root] < commit_at + 10) begin
      for (int node = 0; node < GridCount; node++) begin
        if (grid_commit[node]) begin
          commit_times[node] = cycle;
          if (grid_time[node] !== commit_at) begin
            fail($sformatf(
                 "grid node %0d: commit at time %0d, T %0d", node, grid_time[node], commit_at));
          end
        end
      end
      @(negedge clk);
    end
    for (int node = 0; node < GridCount; node++) begin
      if (commit_times[node] != commit_times[root]) begin
        fail($sformatf(
             "grid node %0d committed in cycle %0d, root in %0d",
             node,
             commit_times[node],
             commit_times[root]
             ));
      end
      if (grid_epoch[node] !== 1'b1) fail($sformatf("grid node %0d: epoch not flipped", node));
    end
  endtask

  // Drift: tiles with their own clock phases, one of which moves, and the
  // retrains of its links in a chosen order
  task automatic grid_read(int node, reg_addr_t addr, output logic [31:0] rdata);
    @(negedge clk);
    grid_req[node] = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    do @(negedge clk); while (!grid_rsp[node].ready);
    if (grid_rsp[node].error) fail($sformatf("grid node %0d: read of %h refused", node, addr));
    rdata = grid_rsp[node].rdata;
    grid_req[node] = '0;
  endtask

  // φ of a node relative to the root, in the window [cut - 256, cut)
  function automatic int true_phase(int node, int root, int cut);
    int ahead;
    ahead = (grid_clock[node] - grid_clock[root] + 256) % 256;
    return (ahead >= cut) ? ahead - 256 : ahead;
  endfunction

  // Whole cycles by which a node's counter leads the root's
  function automatic int counter_lead(int node, int root, int cut);
    return (grid_clock[node] - grid_clock[root] - true_phase(node, root, cut)) / 256;
  endfunction

  task automatic grid_offsets();
    for (int node = 0; node < GridCount; node++) begin
      for (int port = 0; port < MeshPorts; port++) begin
        if (neighbour(node, port) >= 0) begin
          grid_offset[node][port] = 16'(trained_offset(node, neighbour(node, port)));
        end
      end
    end
  endtask

  // A keep retrain of one link: the syncs in it are lost, and both ends
  // resume with the new clock offset and the trained pad
  task automatic grid_retrain(int node, int port, int length);
    int far;
    int back;
    far  = neighbour(node, port);
    back = (port + 2) % 4;
    grid_training[node][port] = 1'b1;
    grid_training[far][back] = 1'b1;
    grid_drop_flights(node, port);
    wait_cycles(length);
    grid_training[node][port] = 1'b0;
    grid_training[far][back]  = 1'b0;
    grid_trained_pulse(node, port);
  endtask

  // Both directions of a link lose the syncs in flight
  task automatic grid_drop_flights(int node, int port);
    int far;
    int back;
    far  = neighbour(node, port);
    back = (port + 2) % 4;
    flight_msg[node][port].delete();
    flight_due[node][port].delete();
    flight_msg[far][back].delete();
    flight_due[far][back].delete();
  endtask

  // End of a training: both ends take the new offset and pad and pulse
  // trained for a cycle
  task automatic grid_trained_pulse(int node, int port);
    int far;
    int back;
    far  = neighbour(node, port);
    back = (port + 2) % 4;
    grid_offset[node][port]     = 16'(trained_offset(node, far));
    grid_offset[far][back]      = 16'(trained_offset(far, node));
    grid_pad_cycles[node][port] = 0;
    grid_pad_cycles[far][back]  = 0;
    grid_trained[node][port]    = 1'b1;
    grid_trained[far][back]     = 1'b1;
    @(negedge clk);
    grid_trained[node][port] = 1'b0;
    grid_trained[far][back]  = 1'b0;
  endtask

  // Wait until no sync is waiting or in flight for 50 cycles
  task automatic grid_settle(string label);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 50 && waited < 5000) begin
      bit busy;
      @(negedge clk);
      waited++;
      busy = (grid_tx_valid & grid_up) != '0;
      for (int node = 0; node < GridCount; node++) begin
        for (int port = 0; port < MeshPorts; port++) begin
          if (flight_due[node][port].size() > 0) busy = 1'b1;
        end
      end
      quiet = busy ? 0 : quiet + 1;
    end
    if (quiet < 50) fail($sformatf("%s: syncs still flowing after %0d cycles", label, waited));
  endtask

  // Every time, PHASE and pad against the tile clocks, leaving out the
  // node skip
  task automatic grid_check(int root, int cut, string label, int skip = -1);
    time_t       times[GridCount];
    logic [31:0] rdata;
    @(negedge clk);
    for (int node = 0; node < GridCount; node++) times[node] = grid_time[node];
    for (int node = 0; node < GridCount; node++) begin
      longint lead;
      if (node == skip) continue;
      lead = longint'(times[node] - times[root]);
      if (!grid_valid[node]) fail($sformatf("%s: node %0d time not valid", label, node));
      if (lead != longint'(counter_lead(node, root, cut))) begin
        fail($sformatf("%s: node %0d counter leads the root's by %0d, expected %0d", label, node,
                       lead, counter_lead(node, root, cut)));
      end
      for (int port = 0; port < MeshPorts; port++) begin
        int far;
        longint late;
        far = neighbour(node, port);
        if (far < 0 || !grid_up[node][port]) continue;
        // A sync from far would show this much late
        late = longint'(times[node] - times[far]) + longint'(edge_wait(far, node)) +
            longint'(grid_pad_cycles[node][port]);
        if (late != 0) begin
          fail($sformatf("%s: node %0d port %0d: a sync would arrive %0d cycles late", label, node,
                         port, late));
        end
      end
    end
    for (int node = 0; node < GridCount; node++) begin
      if (node == skip) continue;
      grid_read(node, AddrPhase, rdata);
      if (int'(signed'(rdata)) != true_phase(node, root, cut)) begin
        fail($sformatf("%s: node %0d PHASE %0d, expected %0d", label, node, int'(signed'(rdata)),
                       true_phase(node, root, cut)));
      end
    end
    grid_tree_check(root, label, skip);
  endtask

  // Parent of every node as a node number, -1 for none
  task automatic grid_parents(output int parents[GridCount]);
    logic [31:0] rdata;
    for (int node = 0; node < GridCount; node++) begin
      grid_read(node, AddrStatus, rdata);
      parents[node] = (rdata[10:8] < 3'(MeshPorts)) ? neighbour(node, int'(rdata[10:8])) : -1;
    end
  endtask

  // Every parent chain ends at the root, and no parent sits across a link
  // that is down
  task automatic grid_tree_check(int root, string label, int skip = -1);
    int parents[GridCount];
    grid_parents(parents);
    for (int node = 0; node < GridCount; node++) begin
      int at;
      int steps;
      if (node == skip) continue;
      if (parents[node] >= 0 && !grid_up[node][port_to(node, parents[node])]) begin
        fail($sformatf("%s: node %0d follows node %0d across a link that is down", label, node,
                       parents[node]));
      end
      at    = node;
      steps = 0;
      while (at != root && at >= 0 && steps <= GridCount) begin
        at = parents[at];
        steps++;
      end
      if (at != root) begin
        fail($sformatf("%s: node %0d parent chain %s (parents %p)", label, node,
                       (at < 0) ? "ends without a parent" : "loops", parents));
      end
    end
  endtask

  // One drift of a tile's clock by least to 192 in 1/256 cycle. The parent
  // link of the tile retrains first or last, and the retrains of its links
  // that are up overlap at random.
  task automatic grid_drift(int root, int cut, int node, bit parent_last, int shift_class,
                            string label, int least = 64);
    int          old_lead;
    int          old_clock;
    int          shift;
    int          tries;
    int          parent;
    int          order    [$];
    int          start    [MeshPorts];
    int          length   [MeshPorts];
    logic [31:0] rdata;

    // shift_class 0: the tile's counter keeps its value, 1: it moves, 2: any
    old_clock = grid_clock[node];
    old_lead  = counter_lead(node, root, cut);
    tries     = 0;
    do begin
      shift = $urandom_range(least, 192) * ($urandom_range(0, 1) ? 1 : -1);
      grid_clock[node] = (old_clock + shift + 256) % 256;
      tries++;
    end while (shift_class != 2 && tries < 200 &&
               (counter_lead(node, root, cut) != old_lead) != (shift_class == 1));

    grid_read(node, AddrStatus, rdata);
    parent = int'(rdata[10:8]);
    for (int port = 0; port < MeshPorts; port++) begin
      if (neighbour(node, port) >= 0 && grid_up[node][port] && port != parent) begin
        order.push_back(port);
      end
    end
    order.shuffle();
    if (parent < MeshPorts) begin
      if (parent_last) order.push_back(parent);
      else order.push_front(parent);
    end
    $display("%s: node %0d clock %0d -> %0d, lead %0d -> %0d, retrains on %p (parent %0d)", label,
             node, old_clock, grid_clock[node], old_lead, counter_lead(node, root, cut), order,
             parent);

    start[0] = $urandom_range(0, 20);
    for (int index = 1; index < MeshPorts; index++) begin
      start[index] = start[index-1] + $urandom_range(0, 80);
    end
    foreach (length[index]) length[index] = $urandom_range(8, 40);
    // One retrain per link, each from its own start, all waited for here
    fork
      begin
        foreach (order[index]) begin
          automatic int link = index;
          fork
            begin
              wait_cycles(start[link]);
              grid_retrain(node, order[link], length[link]);
            end
          join_none
        end
        wait fork;
      end
    join
    grid_settle(label);
    grid_check(root, cut, label);
  endtask

  // A flood over tiles with their own clock phases, from the given root or
  // a random one
  task automatic grid_flood(int chosen, output int root, output int cut);
    grid_exact   = 1'b0;
    grid_latency = $urandom_range(LatencyMin, LatencyMax);
    grid_up      = '1;
    for (int node = 0; node < GridCount; node++) begin
      grid_clock[node] = $urandom_range(0, 255);
      for (int port = 0; port < MeshPorts; port++) begin
        if (neighbour(node, port) < 0) grid_up[node][port] = 1'b0;
      end
    end
    grid_offsets();
    wait_cycles($urandom_range(10, 100));
    root = $urandom_range(0, GridCount - 1);
    if (chosen >= 0) root = chosen;
    cut = $urandom_range(1, 256);
    grid_write(root, AddrCut, 32'(cut));
    grid_write(root, AddrRoot, 32'h1);
    grid_settle("flood");
    grid_check(root, cut, "flood");
  endtask

  function automatic int port_to(int node, int far);
    for (int port = 0; port < MeshPorts; port++) begin
      if (neighbour(node, port) == far) return port;
    end
    return -1;
  endfunction

  // A link that goes down: the syncs in it are lost, and the parent link
  // of a router is forgotten. It comes back through a full training.
  task automatic grid_link_down(int node, int port);
    int far;
    int back;
    far  = neighbour(node, port);
    back = (port + 2) % 4;
    grid_up[node][port] = 1'b0;
    grid_up[far][back]  = 1'b0;
    grid_drop_flights(node, port);
  endtask

  task automatic grid_link_back(int node, int port);
    int far;
    int back;
    far  = neighbour(node, port);
    back = (port + 2) % 4;
    grid_up[node][port] = 1'b1;
    grid_up[far][back]  = 1'b1;
    grid_trained_pulse(node, port);
  endtask

  // Test: a router's parent link goes down and comes back, and then the
  // router's clock or its parent's drifts and their links retrain
  task automatic test_reattach();
    int root;
    int cut;
    int node;
    int port;
    int above;
    int tries;
    int parents  [GridCount];
    int children [GridCount];

    grid_flood(-1, root, cut);
    for (int episode = 0; episode < 4; episode++) begin
      string label;
      label = $sformatf("reattach %0d", episode);
      grid_parents(parents);
      children = '{default: 0};
      foreach (parents[index]) if (parents[index] >= 0) children[parents[index]]++;
      tries = 0;
      do begin
        node = $urandom_range(0, GridCount - 1);
        tries++;
      end while ((node == root || parents[node] < 0 || (children[node] == 0 && tries < 50)) &&
                 tries < 100);
      port = port_to(node, parents[node]);
      $display("%s: node %0d loses its parent link %0d to node %0d", label, node, port,
               parents[node]);

      grid_link_down(node, port);
      wait_cycles($urandom_range(20, 200));
      grid_link_back(node, port);
      grid_settle({label, ", link back"});
      grid_check(root, cut, {label, ", link back"});

      // The drift at the router itself, or at its parent
      grid_parents(parents);
      above = node;
      if (episode % 2 == 1 && parents[node] >= 0 && parents[node] != root) above = parents[node];
      grid_drift(root, cut, above, episode % 2 == 0, 2, label);
    end
  endtask

  // Test: a router with children is reset and its links come back one by
  // one, the link to a child first, so that it takes its time from that
  // child. The first episode places the root in a corner and resets the
  // next tile along an edge, whose child in the far corner has no other
  // neighbour nearer the root.
  task automatic test_parent_reset();
    int root;
    int cut;
    int node;
    int child;
    int tries;
    int loads;
    int parents  [GridCount];
    int children [GridCount];
    int order    [$];
    int start    [MeshPorts];
    int corners  [4] = '{0, GridSide - 1, GridCount - GridSide, GridCount - 1};

    grid_flood(corners[$urandom_range(0, 3)], root, cut);
    for (int episode = 0; episode < 3; episode++) begin
      string label;
      label = $sformatf("parent reset %0d", episode);
      grid_parents(parents);
      children = '{default: 0};
      foreach (parents[index]) if (parents[index] >= 0) children[parents[index]]++;
      tries = 0;
      do begin
        node = $urandom_range(0, GridCount - 1);
        tries++;
        if (episode == 0) node = neighbour(root, (root % GridSide == 0) ? 1 : 3);
      end while ((node == root || children[node] == 0) && tries < 100);
      if (children[node] == 0) begin
        fail($sformatf("%s: no router with a child", label));
        break;
      end
      do child = $urandom_range(0, GridCount - 1); while (parents[child] != node);
      if (episode == 0) begin
        child = neighbour(node, (root % GridSide == 0) ? 1 : 3);
        if (parents[child] != node) fail($sformatf("%s: node %0d follows %0d, expected %0d", label,
                                                   child, parents[child], node));
      end
      $display("%s: node %0d is reset, its link to child %0d comes back first", label, node, child);

      // Reset with every link down
      for (int port = 0; port < MeshPorts; port++) begin
        if (neighbour(node, port) >= 0) grid_link_down(node, port);
      end
      wait_cycles($urandom_range(2, 20));
      grid_reset[node] = 1'b1;
      wait_cycles($urandom_range(2, 20));
      grid_reset[node] = 1'b0;
      wait_cycles($urandom_range(20, 100));

      // Sometimes the rest of the grid settles first, each former child on
      // a chain of parents around the reset router
      if ($urandom_range(0, 1) != 0) begin
        $display("%s: the grid settles while the links of node %0d are down", label, node);
        grid_settle({label, ", links down"});
        grid_check(root, cut, {label, ", links down"}, node);
      end

      // The child's link: the reset router follows the child, never the
      // other way round
      grid_link_back(node, port_to(node, child));
      grid_settle({label, ", child link back"});
      grid_parents(parents);
      if (!grid_valid[node]) fail($sformatf("%s: node %0d time not valid", label, node));
      if (parents[node] != child) begin
        fail($sformatf("%s: node %0d follows %0d, expected its child %0d", label, node,
                       parents[node], child));
      end
      if (parents[child] == node) begin
        fail($sformatf("%s: node %0d follows the reset node %0d", label, child, node));
      end
      if (longint'(grid_time[node] - grid_time[root]) != longint'(counter_lead(node, root, cut)))
      begin
        fail($sformatf("%s: node %0d counter leads the root's by %0d, expected %0d", label, node,
                       longint'(grid_time[node] - grid_time[root]), counter_lead(node, root, cut)));
      end

      // The other links, overlapping
      order.delete();
      for (int port = 0; port < MeshPorts; port++) begin
        if (neighbour(node, port) >= 0 && neighbour(node, port) != child) order.push_back(port);
      end
      order.shuffle();
      start[0] = $urandom_range(0, 20);
      for (int index = 1; index < MeshPorts; index++) begin
        start[index] = start[index-1] + $urandom_range(0, 80);
      end
      fork
        begin
          foreach (order[index]) begin
            automatic int link = index;
            fork
              begin
                wait_cycles(start[link]);
                grid_link_back(node, order[link]);
              end
            join_none
          end
          wait fork;
        end
      join
      grid_settle({label, ", links back"});
      grid_check(root, cut, {label, ", links back"});

      // Nothing moves once the syncs have stopped
      loads = grid_loads;
      wait_cycles(1000);
      if (grid_loads != loads) begin
        fail($sformatf("%s: %0d loads in a quiet grid", label, grid_loads - loads));
      end

      // Drifts of the child and of the reset router
      grid_drift(root, cut, child, 1'b0, 2, {label, ", child drift"});
      grid_drift(root, cut, node, 1'b1, 2, {label, ", drift"});
    end
  endtask

  // Test: the link between a root on the border and one of its neighbours
  // goes down for good. Every other neighbour of that router is as far from
  // the root as it is or further, so it must take its time through the rest
  // of the grid, and then follow the retrains of its own links and of the
  // tiles below it. Episodes alternate between a neighbour with a child,
  // which must move first, and one without where the tree allows it.
  task automatic test_stays_down(int episodes);
    int root;
    int cut;
    int node;
    int port;
    int below;
    bit want_child;
    int parents  [GridCount];
    int children [GridCount];
    int choices  [$];
    int under    [$];

    do root = $urandom_range(0, GridCount - 1);
    while (root % GridSide != 0 && root % GridSide != GridSide - 1 && root / GridSide != 0 &&
           root / GridSide != GridSide - 1);
    grid_flood(root, root, cut);

    for (int episode = 0; episode < episodes; episode++) begin
      string label;
      label = $sformatf("stays down %0d", episode);
      grid_parents(parents);
      children = '{default: 0};
      foreach (parents[index]) if (parents[index] >= 0) children[parents[index]]++;

      // The neighbour of the root that loses its link
      want_child = (episode % 2 == 0);
      choices.delete();
      for (int side = 0; side < MeshPorts; side++) begin
        int far;
        far = neighbour(root, side);
        if (far >= 0 && (children[far] > 0) == want_child) choices.push_back(far);
      end
      if (choices.size() == 0) begin
        for (int side = 0; side < MeshPorts; side++) begin
          if (neighbour(root, side) >= 0) choices.push_back(neighbour(root, side));
        end
      end
      choices.shuffle();
      node = choices[0];
      port = port_to(node, root);
      $display("%s: root %0d, node %0d loses its link %0d to the root for good, %0d children",
               label, root, node, port, children[node]);

      grid_link_down(node, port);
      grid_settle({label, ", link down"});
      grid_check(root, cut, {label, ", link down"});

      // Two drifts of more than half a cycle, the first moving the counter
      grid_drift(root, cut, node, 1'($urandom_range(0, 1)), 1, {label, ", drift"}, 129);
      grid_drift(root, cut, node, 1'($urandom_range(0, 1)), 2, {label, ", second drift"}, 129);

      // A tile whose parent chain passes through the router, or else the
      // router's new parent
      grid_parents(parents);
      under.delete();
      for (int other = 0; other < GridCount; other++) begin
        int at;
        int steps;
        at    = parents[other];
        steps = 0;
        while (at >= 0 && at != node && steps <= GridCount) begin
          at = parents[at];
          steps++;
        end
        if (at == node) under.push_back(other);
      end
      if (under.size() > 0) begin
        under.shuffle();
        below = under[0];
        $display("%s: node %0d is below node %0d", label, below, node);
      end else begin
        below = parents[node];
        $display("%s: nothing below node %0d, its parent %0d drifts instead", label, node, below);
      end
      if (below >= 0 && below != root) begin
        grid_drift(root, cut, below, 1'($urandom_range(0, 1)), 2, {label, ", drift below"});
      end else begin
        fail($sformatf("%s: node %0d has no parent", label, node));
      end

      grid_link_back(node, port);
      grid_settle({label, ", link back"});
      grid_check(root, cut, {label, ", link back"});
    end
  endtask

  // Test: a flood over tiles with their own clock phases, then drifts of
  // single tiles with their links retraining in either order
  task automatic test_drift();
    int          root;
    int          cut;
    int          drifter;
    int          children [GridCount];
    logic [31:0] rdata;

    grid_flood(-1, root, cut);

    for (int episode = 0; episode < 8; episode++) begin
      // Prefer a tile with children, so that the order of its retrains matters
      children = '{default: 0};
      for (int node = 0; node < GridCount; node++) begin
        grid_read(node, AddrStatus, rdata);
        if (rdata[10:8] < 3'(MeshPorts)) children[neighbour(node, int'(rdata[10:8]))]++;
      end
      if (episode == 6) begin
        drifter = root;
      end else begin
        int tries;
        tries = 0;
        do begin
          drifter = $urandom_range(0, GridCount - 1);
          tries++;
        end while ((drifter == root || (children[drifter] == 0 && tries < 50)) && tries < 100);
      end
      grid_drift(root, cut, drifter, episode % 2 == 1, (episode < 4) ? episode / 2 : 2,
                 $sformatf("drift %0d", episode));
    end
  endtask

  // A table write whose request is sampled k cycles after time T - 1, so
  // that k = 0 lands in the cycle of the commit
  task automatic table_write_at(time_t at, bit bank, output bit error, output int landed);
    int writes_before;
    while (time_value != at) @(negedge clk);
    writes_before = table_writes_seen;
    table_req = '{
        valid: 1'b1,
        write: 1'b1,
        addr: RegTableBase + reg_addr_t'(bank * 5 * RectCount * 2),
        wdata: 32'h0102_0304
    };
    do @(negedge clk); while (!table_rsp.ready);
    error = table_rsp.error;
    @(negedge clk);
    table_req = '0;
    landed = table_writes_seen - writes_before;
  endtask

  // Test: table writes on the commit cycle and the cycles next to it
  task automatic test_race();
    bit error;
    int landed;
    bit bank;

    ni_timeout_write(24'h000040);
    write_ok(AddrDrain, 32'h100);
    for (int k = -2; k <= 2; k++) begin
      // The shadow bank takes writes before the arm
      bank = !epoch;
      @(negedge clk);
      table_write_at(time_value + 2, bank, error, landed);
      if (error || landed != 1)
        fail($sformatf("shadow bank write before the arm: error %b, %0d landed", error, landed));

      @(negedge clk);
      commit_at = time_value + 200;
      write_ok(AddrCommitLo, commit_at[31:0]);
      write_ok(AddrCommitHi, commit_at[63:32]);
      write_ok(AddrCommitArm, 32'h1);

      // Alternate between the bank going live and the one draining
      table_write_at(commit_at - 1 + time_t'(k), (k % 2 == 0) ? bank : !bank, error, landed);
      if (!error || landed != 0) begin
        fail($sformatf("table write sampled at T - 1 + %0d: error %b, %0d landed", k, error, landed
             ));
      end

      // After the release the old bank takes writes again
      while (bank_released[!epoch] !== 1'b1) @(negedge clk);
      @(negedge clk);
      table_write_at(time_value + 2, !epoch, error, landed);
      if (error || landed != 1)
        fail($sformatf("released bank write: error %b, %0d landed", error, landed));
    end
  endtask

  // Count through the low-half wrap: every cycle without a load must show the
  // previous time plus one, and a load must show the value that software
  // wrote or the value that the sync arithmetic gives for that cycle
  bit    count_checking;
  bit    count_started;
  time_t count_last;
  time_t register_value;
  int    register_cycle;
  time_t sync_base;
  int    sync_arrival;
  int    wraps_seen;
  int    loads_checked;
  int    loads_on_full;

  always @(posedge clk) begin
    if (count_checking && rst_n) begin
      if (count_started) begin
        if (time_load) begin
          time_t expected;
          expected = '0;
          if (cycle == register_cycle) begin
            expected = register_value;
          end else if (sync_arrival >= 0) begin
            expected = sync_base + time_t'(cycle - sync_arrival);
          end else begin
            fail($sformatf("count: load of %h in cycle %0d, none expected", time_value, cycle));
          end
          if (time_value !== expected) begin
            fail($sformatf(
                 "count: load shows %h in cycle %0d, expected %h", time_value, cycle, expected));
          end
          if (count_last[31:0] == '1) loads_on_full++;
          loads_checked++;
        end else begin
          if (cycle == register_cycle) begin
            fail($sformatf("count: register load missing in cycle %0d", cycle));
          end
          if (time_value !== count_last + 1) begin
            fail($sformatf("count: %h after %h in cycle %0d", time_value, count_last, cycle));
          end
          if (time_value[31:0] == '0) wraps_seen++;
        end
      end
      count_last    = time_value;
      count_started = 1'b1;
    end
  end

  // Software load whose COMMAND write is sent in the current cycle
  task automatic command_load(time_t value);
    write_ok(AddrLoadLo, value[31:0]);
    write_ok(AddrLoadHi, value[63:32]);
    command_load_now(value);
  endtask

  task automatic command_load_now(time_t value);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: AddrCommand, wdata: 32'h2};
    do @(negedge clk); while (!reg_rsp.ready);
    if (reg_rsp.error) fail("COMMAND load refused");
    register_value = value;
    register_cycle = cycle + 1;
    reg_req = '0;
    @(negedge clk);
  endtask

  task automatic wait_for_time(time_t value);
    int waited;
    waited = 0;
    while (time_value != value && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (time_value != value) fail($sformatf("time %h never reached", value));
  endtask

  // A sync from link 0 that the model places at base in the arrival cycle
  function automatic sync_msg_t sync_for(time_t base, int generation, output time_t launch);
    placement_t placed;
    int sender_phase;
    sender_phase = 128 - $urandom_range(1, 256);
    placed = place(sender_phase, int'(clock_offset[0]), 128);
    launch = base - time_t'(int'(latency[0]) + placed.wrap + int'(pad_step[0]));
    return make_sync(launch, sender_phase, 128, generation);
  endfunction

  // A sync on link 0 that must load the time, sent now and checked
  task automatic sync_load_checked(sync_msg_t message, int generation);
    sync_arrival = cycle;
    send_sync(0, message);
    expect_sync_result(0, message, int'(clock_offset[0]), int'(pad_step[0]), int'(latency[0]),
                       1'b1, 0, generation);
    sync_arrival = -1;
    wait_cycles(10);
  endtask

  task automatic test_wrap();
    time_t value;
    time_t launch;
    time_t commit_time;
    sync_msg_t message;
    int generation;
    logic [31:0] low;
    logic [31:0] high;
    placement_t placed;
    int distances[5] = '{0, 1, 2, 3, 7};

    register_cycle = -1;
    sync_arrival = -1;
    count_checking = 1'b1;
    wait_cycles(2);

    // Register loads just below the wrap, the last one wrapping all 64 bits
    foreach (distances[index]) begin
      value = {$urandom, 32'hFFFF_FFFF - distances[index]};
      if (index == 0) value[63:32] = '1;
      if (index == 1) value[63:32] = '0;
      command_load(value);
      wait_cycles(distances[index] + 4);
    end
    value = 64'hFFFF_FFFF_FFFF_FFFF;
    command_load(value);
    wait_cycles(4);
    value = 64'h0000_0001_FFFF_FFF0;
    command_load(value);
    wait_for_time(value + 20);
    read(AddrTimeLo, low);
    read(AddrTimeHi, high);
    if (high != 32'h2 || low > 32'h40) fail($sformatf("TIME %h:%h after the wrap", high, low));

    // A load that shows in the cycles around the wrap, of values around it
    for (int shift = -3; shift <= 3; shift++) begin
      value = {$urandom, 32'hFFFF_FFF0};
      command_load(value);
      value = {$urandom, 32'hFFFF_FFFF - 32'($urandom_range(0, 2))};
      if (shift == 0) value[31:0] = 32'h0;
      write_ok(AddrLoadLo, value[31:0]);
      write_ok(AddrLoadHi, value[63:32]);
      // The COMMAND write set in cycle n shows its value in cycle n + 2
      wait_for_time({register_value[63:32], 32'hFFFF_FFFF} - 1 + time_t'(shift));
      command_load_now(value);
      wait_cycles(6);
    end

    // Commit at T around the wrap, the last one at the 64-bit wrap
    ni_timeout_write(24'h000040);
    write_ok(AddrDrain, 32'h40);
    for (int shift = -1; shift <= 2; shift++) begin
      int commits;
      commit_time = {$urandom, 32'h0} + time_t'(shift);
      if (shift == 2) commit_time = '0;
      command_load(commit_time - 300);
      write_ok(AddrCommitLo, commit_time[31:0]);
      write_ok(AddrCommitHi, commit_time[63:32]);
      write_ok(AddrCommitArm, 32'h1);
      commits = 0;
      while (time_value != commit_time + 10) begin
        if (commit !== (time_value == commit_time)) begin
          fail($sformatf("commit %b at time %h, T %h", commit, time_value, commit_time));
        end
        if (commit) commits++;
        @(negedge clk);
      end
      if (commits != 1) fail($sformatf("%0d commits at T %h", commits, commit_time));
      while (bank_released[!epoch] !== 1'b1) @(negedge clk);
    end

    // Sync loads just below the wrap
    generation = 10;
    foreach (distances[index]) begin
      randomize_links();
      link_up = 4'b0001;
      generation++;
      value = {$urandom, 32'hFFFF_FFFF - distances[index]};
      if (index == 0) value[63:32] = '1;
      message = sync_for(value - 3, generation, launch);
      @(negedge clk);
      sync_base = value - 3;
      sync_load_checked(message, generation);
    end

    // Sync loads whose add carries into the high part next to the wrap
    for (int round = 0; round < 4; round++) begin
      randomize_links();
      generation++;
      message = make_sync({$urandom, 32'hFFFF_FFF0 + 32'($urandom_range(0, 15))}, 0, 128,
                          generation);
      placed = place(0, int'(clock_offset[0]), 128);
      @(negedge clk);
      sync_base = arrival_time(message.time_value, int'(latency[0]), placed.wrap, int'(pad_step[0]));
      sync_load_checked(message, generation);
    end

    // A sync load that shows in the cycles around the wrap
    for (int shift = -2; shift <= 2; shift++) begin
      randomize_links();
      generation++;
      command_load({$urandom, 32'hFFFF_FFC0});
      value = {$urandom, 32'hFFFF_FFFF - 32'($urandom_range(0, 3))};
      message = sync_for(value - 3, generation, launch);
      wait_for_time({register_value[63:32], 32'hFFFF_FFFF} - 3 + time_t'(shift));
      sync_base = value - 3;
      sync_load_checked(message, generation);
    end

    // A software load and a sync load close together. The software load
    // shows in the cycle after its answer, and the sync's load in any other
    // cycle with the sync arithmetic of that cycle. In the cycle of the
    // software load the sync's load is dropped.
    for (int early = 0; early <= 6; early++) begin
      int loads_before;
      logic [31:0] high_load;
      randomize_links();
      generation++;
      command_load({$urandom, 32'hFFFF_FFD0});
      high_load = $urandom;
      write_ok(AddrLoadLo, 32'hFFFF_FFFF);
      write_ok(AddrLoadHi, high_load);
      value = {$urandom, 32'hFFFF_FFFF - 32'($urandom_range(0, 3))};
      message = sync_for(value - 3, generation, launch);
      wait_for_time({register_value[63:32], 32'hFFFF_FFFF} - 8);
      loads_before = loads_checked;
      fork
        begin
          wait_cycles(early);
          sync_base = value - 3;
          sync_arrival = cycle;
          send_sync(0, message);
          @(negedge clk);
          sync_rx_valid[0] = 1'b0;
        end
        begin
          wait_cycles(3);
          command_load_now({high_load, 32'hFFFF_FFFF});
        end
      join
      wait_cycles(12);
      sync_arrival = -1;
      if (loads_checked - loads_before != (early == 2 ? 1 : 2)) begin
        fail($sformatf("%0d loads with the sync %0d cycles ahead of the software load",
                       loads_checked - loads_before, 3 - early));
      end
    end

    count_checking = 1'b0;
    link_up = '1;
    $display("count: %0d wraps, %0d loads checked, %0d in a cycle after all ones", wraps_seen,
             loads_checked, loads_on_full);
    if (wraps_seen < 20) fail($sformatf("only %0d low-half wraps seen", wraps_seen));
    if (loads_on_full < 2) fail($sformatf("only %0d loads over an all-ones low half", loads_on_full));
  endtask

  // Watchdog
  initial begin
    wait (cycle >= CycleLimit);
    $error("cycle limit reached");
    $finish;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sync";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    grid_latency = 8;
    reset_all();

    case (test_name)
      "sync": test_sync(60);
      "rederive": test_rederive();
      "root": test_root();
      "load": test_load();
      "commit": test_commit(4);
      "reset": test_reset();
      "grid": test_grid();
      "race": test_race();
      "wrap": test_wrap();
      "drift": test_drift();
      "hops": test_hops();
      "reattach": test_reattach();
      "parent_reset": test_parent_reset();
      "stays_down": test_stays_down(4);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(10);
    $display("%0d cycles, %0d loads, %0d pad steps, %0d commits, %0d releases", cycle, loads_seen,
             steps_seen, commits_seen, releases_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
