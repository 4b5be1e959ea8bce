// Mesh testbench state, transactions and scoreboard

package tb_mesh_pkg;
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import lny_ref_sched_pkg::*;

  // Run phases
  localparam int PhaseReset = 0;
  localparam int PhaseTrain = 1;
  localparam int PhaseTraffic = 2;
  localparam int PhaseDrain = 3;
  localparam int PhaseCheck = 4;

  // Clocks and wires
  localparam int Period = 2604;
  localparam int HalfPeriod = Period / 2;
  localparam int FlightMin = 60;
  localparam int FlightMax = 300;
  localparam int StuckWires = 3;
  localparam int StuckPosition[StuckWires] = '{5, 64 + 2 + 17, WireCount - 6};
  localparam int CtrlWire = (DataBits / SpareGroup) * (SpareGroup + SparesPerGrp);

  // Address regions inside every tile
  localparam longint ReadOnlyBeats = 64'h10_0000 >> BeatShift;
  localparam longint PrivateBase = 64'h10_0000;
  localparam longint PrivateBytes = 64'h2000;
  localparam longint CounterBase = 64'h80_0000;
  localparam int Counters = 4;

  typedef enum int {
    TXN_READ_SHARED,
    TXN_READ_OWN,
    TXN_WRITE,
    TXN_ATOMIC_OWN,
    TXN_ATOMIC_COUNTER,
    TXN_ERROR
  } txn_kind_e;

  // Run settings
  int     rows;
  int     cols;
  int     tiles;
  string  test_name = "random";
  int     seed = 1;
  int     txns_per_tile = 200;
  int     load_permille = 300;
  int     max_outstanding = 24;
  int     id_count = 4;
  int     sram_latency = 20;
  int     sram_stall_permille = 200;
  int     core_stall_permille = 200;
  int     error_permille = 30;
  int     flip_interval = 0;
  int     stuck_permille = 0;
  int     link_latency = 8;
  int     timeout_cycles = 20000;
  int     drain_cycles = -1;
  int     table_bank = 0;
  bit     adaptive = 1;
  int     reset_tile = -1;
  int     reset_cycles = 40;
  int     kill_tile = -1;
  int     kill_port = -1;
  bit     tap_reset_pulse;
  bit     hop_check = 1;
  int     hotspot_tile = -1;
  int     hotspot_permille;
  bit     reads_only;
  longint cycle_limit = 400000;

  int     flight_setting = -1;
  int     trace_tile = -1;

  // Run state
  int          phase = PhaseReset;
  bit          clocks_ready;
  bit          map_ready;
  bit          kill_now;
  int          kill_neighbour = -1;
  int          clock_phase   [int];
  int          flight        [int];
  int          bring_up_round;
  int          map_generation;
  int          drift_ps      [int];
  longint      cycle;
  int          errors;
  int          configured;
  int          probe_tile = -1;
  bit          probe_armed;
  bit          disturbed     [int];
  bit          tile_in_reset [int];
  int          flips;
  int          stuck_wires;
  lny_fault_map   map;
  lny_route_model route;
  lny_memory      expected;
  lny_memory      sram;

  // Test hooks: directed requests, SRAM ports held not ready, tiles that
  // random traffic avoids, corrupted and stuck links, a hold on new
  // requests, link directions with every wire held low, a reset started
  // by the test and the flight asymmetry
  bit          sram_hold     [int];
  bit          sram_hold_reads[int];
  int          sram_reads_taken[int];
  int          sram_writes_taken[int];
  bit          quiet         [int];
  bit          corrupt_link  [int];
  bit          stuck_link    [int];
  bit          stop_traffic;
  bit          low_link      [int];
  bit          reset_by_test;
  bit          reset_now;
  int          flight_skew = -1;

  // Scheduled flits that a test hands to a tile's core. A nonzero lead
  // hands the flit over that many cycles before its launch time, too late
  // to be on time when below four.
  typedef struct {
    longint unsigned launch;
    int              dst;
    int              serial;
    int              lead;
  } sched_send_t;

  localparam int SchedLead = 12;

  sched_send_t sched_sends [int][$];

  // Best-effort injection figures of the cores: a bound on the requests a
  // core keeps queued (0 for none), and per tile the cycles counted, the
  // cycles with a request presented and the requests taken
  int          core_queue_limit;
  bit          rate_window;
  longint      rate_cycles   [int];
  longint      rate_offered  [int];
  longint      rate_accepted [int];

  // What a test sees of a tile, taken 1 ps after each of its rising edges
  typedef struct {
    logic                 rst_n;
    logic [TimeBits-1:0]  time_value;
    logic                 time_valid;
    logic                 epoch;
    logic [MeshPorts-1:0] rx_valid;
    flit_t                rx_flit      [MeshPorts];
    logic [MeshPorts-1:0] tx_valid;
    flit_t                tx_flit      [MeshPorts];
    logic                 inject_valid;
    flit_t                inject_flit;
    logic                 eject_valid;
    flit_t                eject_flit;
    logic                 sched_tx_ready;
    logic                 sched_rx_valid;
    sched_rx_t            sched_rx;
    logic                 sched_rx_ready;
  } tile_view_t;

  tile_view_t tile_view [int];


  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $error("t=%0t cycle %0d: %s", $time, cycle, text);
    if (errors == 40) $display("further failures are counted but not printed");
  endfunction

  function automatic int tile_of(axi_addr_t addr);
    return int'(addr[OffsetBits+CoordBits+:CoordBits]) * cols + int'(addr[OffsetBits+:CoordBits]);
  endfunction

  function automatic longint beat_of(axi_addr_t addr);
    return longint'(addr[OffsetBits-1:0]) >> BeatShift;
  endfunction

  class mesh_txn;
    static int   next_serial;
    int          serial;
    txn_kind_e   kind;
    int          src;
    int          dst;
    bit          write;
    atomic_e     op;
    axi_id_t     id;
    axi_addr_t   addr;
    logic  [7:0] len;
    logic  [2:0] size;
    logic  [1:0] burst;
    data_t       wdata       [$];
    strb_t       wstrb       [$];
    axi_resp_e   resp;
    bit          may_fail;
    bit          check_data;
    data_t       rdata       [$];
    longint      keys        [$];
    bit          key_is_write;
    int          counter;
    logic [63:0] operand;
    longint      issue_cycle;
    longint      aw_cycle;
    longint      w_cycle;
    longint      done_cycle;
    int          beats_seen;
    bit          read_done;
    bit          write_done;
    bit          failed;

    function new();
      serial = next_serial++;
    endfunction

    function string describe();
      return $sformatf("#%0d %s tile %0d to %0d id %0d addr %h len %0d, issued in cycle %0d%s",
                       serial, kind.name(), src, dst, id, addr, len, issue_cycle,
                       may_fail ? ", may fail" : "");
    endfunction
  endclass

  // Test plan cover points
  covergroup txn_cover with function sample (txn_kind_e kind, axi_resp_e resp, int len,
                                             bit partial);
    option.per_instance = 1;
    kind_point: coverpoint kind {bins read_shared = {TXN_READ_SHARED};
                                 bins read_own = {TXN_READ_OWN}; bins write = {TXN_WRITE};
                                 bins atomic_own = {TXN_ATOMIC_OWN};
                                 bins atomic_counter = {TXN_ATOMIC_COUNTER};
                                 bins refused = {TXN_ERROR};}
    resp_point: coverpoint resp;
    len_point: coverpoint len {bins single = {0}; bins short_burst = {[1 : 7]};
                               bins long_burst = {[8 : 14]}; bins full = {15};
                               bins over = {[16 : 255]};}
    partial_point: coverpoint partial;
    kind_resp: cross kind_point, resp_point;
  endgroup

  covergroup hop_cover with function sample (int hops, bit detour);
    option.per_instance = 1;
    hop_point: coverpoint hops {bins local_tile = {0}; bins near = {[1 : 2]};
                                bins middle = {[3 : 6]}; bins far = {[7 : 14]};
                                bins beyond = {[15 : 255]};}
    detour_point: coverpoint detour;
  endgroup

  covergroup event_cover with function sample (int event_kind);
    option.per_instance = 1;
    event_point: coverpoint event_kind {bins flip = {0}; bins stuck = {1}; bins kill = {2};
                                        bins tile_reset = {3}; bins first_cycle_axi = {4};
                                        bins first_cycle_apb = {5}; bins tap_reset = {6};
                                        bins order_same_id = {7};}
  endgroup

  class mesh_scoreboard;
    mesh_txn   reads        [int][$];
    mesh_txn   writes       [int][$];
    mesh_txn   open         [int];
    int        outstanding  [int];
    int        issued       [int];
    int        completed;
    longint    beats_completed;
    longint    longest_wait;
    string     longest_text;
    int        failed_allowed;
    int        kind_count   [int];
    int        pending_write[longint];
    longint    write_key    [longint];
    int        pending_read [longint];
    bit        unknown      [longint];
    logic [63:0] counter_sum[int];
    bit        counter_lost [int];
    logic [63:0] counter_seen[int][$];
    txn_cover  txn_points;
    hop_cover  hop_points;
    event_cover event_points;
    lny_order_model order;

    function new();
      order = new();
      txn_points = new();
      hop_points = new();
      event_points = new();
    endfunction

    // A write may join pending writes of a beat only when they share its
    // order key, so that the expected memory holds the last of them
    function bit beats_free(int src, int dst, longint first, int count, bit for_write,
                            axi_id_t id);
      for (int i = 0; i < count; i++) begin
        longint k = beat_key(dst, first + i);
        if (pending_read.exists(k) && for_write) return 0;
        if (pending_write.exists(k) && (!for_write || write_key[k] != order_key(src, id, dst)))
          return 0;
        if (unknown.exists(k) && !for_write) return 0;
      end
      return 1;
    endfunction

    function int random_live_tile();
      int tile;
      do tile = $urandom % tiles; while (!map.tile_alive(tile) || quiet.exists(tile));
      return tile;
    endfunction

    function bit touches_disturbed(int src, int dst);
      bit seen[int];
      if (disturbed.num() == 0) return 0;
      if (disturbed.exists(src) || disturbed.exists(dst)) return 1;
      route.reach(src, dst, seen);
      route.reach(dst, src, seen);
      foreach (disturbed[t]) if (seen.exists(t)) return 1;
      return 0;
    endfunction

    // A new transaction from one tile's core, or null when no free address turned up
    function mesh_txn make(int src);
      mesh_txn txn = new();
      int      pick = reads_only ? 100 : $urandom % 1000;
      int      dst = (hotspot_tile >= 0 && $urandom % 1000 < hotspot_permille) ? hotspot_tile :
          random_live_tile();
      int      beats;
      longint  first;
      txn.src = src;
      txn.dst = dst;
      txn.id = axi_id_t'($urandom % id_count);
      txn.size = SizeFull;
      txn.burst = BurstIncr;
      txn.op = ATOMIC_NONE;
      txn.len = 8'($urandom % MaxBurst);
      txn.resp = RESP_OKAY;
      txn.check_data = 1;
      beats = int'(txn.len) + 1;

      if (pick < error_permille) begin
        make_error(txn);
      end else if (pick < 300) begin
        txn.kind = TXN_READ_SHARED;
        first = longint'($urandom) % (ReadOnlyBeats - MaxBurst);
        txn.addr = address(dst, first << BeatShift);
        for (int i = 0; i < beats; i++) txn.rdata.push_back(initial_beat(dst, first + i));
      end else if (pick < 500) begin
        txn.kind = TXN_READ_OWN;
        if (!own_range(txn, beats, 0, first)) return null;
        for (int i = 0; i < beats; i++) txn.rdata.push_back(expected.read(dst, first + i));
        for (int i = 0; i < beats; i++) txn.keys.push_back(beat_key(dst, first + i));
      end else if (pick < 860) begin
        txn.kind = TXN_WRITE;
        txn.write = 1;
        if (!own_range(txn, beats, 1, first)) return null;
        for (int i = 0; i < beats; i++) begin
          data_t value = '0;
          strb_t strobe = '1;
          for (int w = 0; w < DataBits / 32; w++) value[w*32+:32] = $urandom;
          if ($urandom % 5 == 0) strobe = strb_t'({$urandom, $urandom});
          txn.wdata.push_back(value);
          txn.wstrb.push_back(strobe);
          expected.write(dst, first + i, value, strobe);
          order.issue(order_key(src, txn.id, dst), dst, first + i, value, strobe,
                      write_text(txn));
          txn.keys.push_back(beat_key(dst, first + i));
        end
        txn.key_is_write = 1;
      end else if (pick < 930) begin
        longint word_offset;
        data_t  operand = '0;
        logic [63:0] old_value;
        txn.kind = TXN_ATOMIC_OWN;
        txn.write = 1;
        txn.len = 0;
        if (!own_range(txn, 1, 1, first)) return null;
        if (pending_write.exists(beat_key(dst, first)) || unknown.exists(beat_key(dst, first)))
          return null;
        word_offset = longint'($urandom % (StrbBits / 8)) * 8;
        txn.addr = address(dst, (first << BeatShift) + word_offset);
        operand = expected.read(dst, first);
        old_value = operand[word_offset*8+:64];
        operand = '0;
        txn.op = ($urandom % 2) ? ATOMIC_FETCH_ADD : ATOMIC_CAS;
        operand[63:0] = {$urandom, $urandom};
        if (txn.op == ATOMIC_CAS && ($urandom % 2)) operand[63:0] = old_value;
        operand[127:64] = {$urandom, $urandom};
        txn.wdata.push_back(operand);
        txn.wstrb.push_back(strb_t'($urandom));
        txn.rdata.push_back(data_t'(old_value));
        begin
          data_t  beat = '0;
          strb_t  strobe = '0;
          beat[word_offset*8+:64] = atomic_result(txn.op, old_value, operand);
          strobe[word_offset+:8] = '1;
          expected.write(dst, first, beat, strobe);
        end
        txn.keys.push_back(beat_key(dst, first));
        txn.key_is_write = 1;
      end else begin
        data_t operand = '0;
        txn.kind = TXN_ATOMIC_COUNTER;
        txn.write = 1;
        txn.len = 0;
        txn.op = ATOMIC_FETCH_ADD;
        txn.counter = $urandom % Counters;
        txn.addr = address(dst, CounterBase + longint'(txn.counter) * StrbBits);
        operand[31:0] = $urandom % 1000 + 1;
        txn.operand = operand[63:0];
        txn.wdata.push_back(operand);
        txn.wstrb.push_back('1);
        txn.check_data = 0;
        txn.rdata.push_back('0);
        if (!counter_sum.exists(dst * Counters + txn.counter)) begin
          data_t start = initial_beat(dst, (CounterBase >> BeatShift) + txn.counter);
          counter_sum[dst*Counters+txn.counter] = start[63:0];
        end
        counter_sum[dst*Counters+txn.counter] += txn.operand;
      end

      if (txn.write && txn.kind != TXN_ERROR && txn.wdata.size() == 0) return null;
      foreach (txn.keys[i]) begin
        if (txn.key_is_write) begin
          pending_write[txn.keys[i]] = pending_write.exists(txn.keys[i]) ?
              pending_write[txn.keys[i]] + 1 : 1;
          write_key[txn.keys[i]] = order_key(src, txn.id, dst);
        end else begin
          pending_read[txn.keys[i]] = pending_read.exists(txn.keys[i]) ?
              pending_read[txn.keys[i]] + 1 : 1;
        end
      end
      if (txn.kind != TXN_ERROR && touches_disturbed(src, dst)) txn.may_fail = 1;
      txn.issue_cycle = cycle;
      outstanding[src] = outstanding.exists(src) ? outstanding[src] + 1 : 1;
      issued[src] = issued.exists(src) ? issued[src] + 1 : 1;
      open[txn.serial] = txn;
      return txn;
    endfunction

    // A full-strobe write chosen by a test, in the source's own region
    function mesh_txn make_write(int src, int dst, axi_id_t id, longint first, int beats);
      mesh_txn txn = new();
      txn.kind = TXN_WRITE;
      txn.src = src;
      txn.dst = dst;
      txn.id = id;
      txn.write = 1;
      txn.size = SizeFull;
      txn.burst = BurstIncr;
      txn.op = ATOMIC_NONE;
      txn.len = 8'(beats - 1);
      txn.resp = RESP_OKAY;
      txn.check_data = 1;
      txn.addr = address(dst, first << BeatShift);
      txn.key_is_write = 1;
      for (int i = 0; i < beats; i++) begin
        data_t value = '0;
        for (int w = 0; w < DataBits / 32; w++) value[w*32+:32] = $urandom;
        txn.wdata.push_back(value);
        txn.wstrb.push_back('1);
        expected.write(dst, first + i, value, '1);
        order.issue(order_key(src, id, dst), dst, first + i, value, '1, write_text(txn));
        txn.keys.push_back(beat_key(dst, first + i));
        pending_write[beat_key(dst, first + i)] = pending_write.exists(beat_key(dst, first + i)) ?
            pending_write[beat_key(dst, first + i)] + 1 : 1;
        write_key[beat_key(dst, first + i)] = order_key(src, id, dst);
      end
      if (touches_disturbed(src, dst)) txn.may_fail = 1;
      txn.issue_cycle = cycle;
      outstanding[src] = outstanding.exists(src) ? outstanding[src] + 1 : 1;
      issued[src] = issued.exists(src) ? issued[src] + 1 : 1;
      open[txn.serial] = txn;
      return txn;
    endfunction

    function string write_text(mesh_txn txn);
      return $sformatf("write #%0d of tile %0d id %0d to tile %0d", txn.serial, txn.src, txn.id,
                       txn.dst);
    endfunction

    // A beat that a tile SRAM performs, against the order of its writes
    function void beat_performed(int tile, longint beat, data_t value, strb_t strobe);
      string text = order.perform(tile, beat, value, strobe);
      if (text != "") fail(text);
    endfunction

    function longint own_base(int src);
      return (PrivateBase + longint'(src) * PrivateBytes) >> BeatShift;
    endfunction

    function axi_addr_t address(int dst, longint offset);
      return tile_address(map.tile_x(dst), map.tile_y(dst), offset);
    endfunction

    // A burst in the source's own region at the destination
    function bit own_range(mesh_txn txn, int beats, bit for_write, output longint first);
      longint base = (PrivateBase + longint'(txn.src) * PrivateBytes) >> BeatShift;
      longint span = (PrivateBytes >> BeatShift) - beats;
      for (int attempt = 0; attempt < 4; attempt++) begin
        first = base + longint'($urandom) % (span + 1);
        if (beats_free(txn.src, txn.dst, first, beats, for_write, txn.id)) begin
          txn.addr = address(txn.dst, first << BeatShift);
          return 1;
        end
      end
      return 0;
    endfunction

    // Requests that the NI must refuse before they enter the network
    function void make_error(mesh_txn txn);
      int variant = $urandom % 6;
      txn.kind = TXN_ERROR;
      txn.check_data = 1;
      txn.write = variant >= 3;
      txn.addr = address(txn.dst, longint'($urandom % 256) << BeatShift);
      case (variant)
        0: txn.addr[AddrBits-1] = 1'b1;
        1: txn.len = 8'(16 + $urandom % 8);
        2: txn.burst = 2'b00;
        3: txn.size = SizeFull - 3'd1;
        4: begin
          txn.op = ATOMIC_FETCH_ADD;
          txn.len = 8'(1 + $urandom % 3);
        end
        default: txn.op = atomic_e'(2'd3);
      endcase
      if (cols < (1 << CoordBits) && variant == 0 && ($urandom % 2)) begin
        txn.addr[AddrBits-1] = 1'b0;
        txn.addr[OffsetBits+:CoordBits] = CoordBits'(cols);
      end
      txn.resp = local_response(txn.addr, txn.len, txn.size, txn.burst, txn.write, txn.op, rows,
                                cols);
      if (txn.resp == RESP_OKAY) fail($sformatf("error request %s expected OKAY", txn.describe()));
      if (txn.write) begin
        for (int i = 0; i <= int'(txn.len); i++) begin
          txn.wdata.push_back(data_t'({$urandom, $urandom}));
          txn.wstrb.push_back('1);
        end
      end
      if (has_read_part(txn)) begin
        int beats = (txn.write) ? 1 : int'(txn.len) + 1;
        for (int i = 0; i < beats; i++) txn.rdata.push_back('0);
      end
    endfunction

    // Every AWUSER but ATOMIC_NONE is answered as an atomic, the reserved
    // code 3 included
    function bit has_read_part(mesh_txn txn);
      return !txn.write || txn.op != ATOMIC_NONE;
    endfunction

    function int key_id(int tile, axi_id_t id);
      return tile * 256 + int'(id);
    endfunction

    // Handshakes, in the order AR before AW within one cycle
    function void ar_taken(mesh_txn txn);
      reads[key_id(txn.src, txn.id)].push_back(txn);
      txn.write_done = 1;
    endfunction

    function void aw_taken(mesh_txn txn);
      txn.aw_cycle = cycle;
      if (has_read_part(txn)) reads[key_id(txn.src, txn.id)].push_back(txn);
      else txn.read_done = 1;
      writes[key_id(txn.src, txn.id)].push_back(txn);
      if (txn.kind == TXN_WRITE) begin
        foreach (writes[key_id(txn.src, txn.id)][i]) begin
          mesh_txn other = writes[key_id(txn.src, txn.id)][i];
          if (other != txn && other.dst == txn.dst && other.kind == TXN_WRITE)
            event_points.sample(7);
        end
      end
    endfunction

    function void r_beat(int tile, axi_r_t r);
      int      k = key_id(tile, r.id);
      mesh_txn txn;
      if (!reads.exists(k) || reads[k].size() == 0) begin
        fail($sformatf("tile %0d: R beat with id %0d that no request waits for", tile, r.id));
        return;
      end
      txn = reads[k][0];
      if (txn.beats_seen >= txn.rdata.size()) begin
        fail($sformatf("extra R beat for %s", txn.describe()));
        return;
      end
      if (r.resp != txn.resp) begin
        if (txn.may_fail && r.resp == RESP_SLVERR) txn.failed = 1;
        else
          fail($sformatf("R resp %s, expected %s, for %s", r.resp.name(), txn.resp.name(),
                         txn.describe()));
      end
      if (r.resp != RESP_OKAY && r.data != '0)
        fail($sformatf("R beat with error carries data for %s", txn.describe()));
      if (r.resp == RESP_OKAY && txn.check_data && r.data != txn.rdata[txn.beats_seen])
        fail($sformatf("R data beat %0d of %s: got %h expected %h", txn.beats_seen,
                       txn.describe(), r.data, txn.rdata[txn.beats_seen]));
      if (r.resp == RESP_OKAY && txn.kind == TXN_ATOMIC_COUNTER) begin
        if (r.data[DataBits-1:64] != '0)
          fail($sformatf("atomic R upper bits set for %s", txn.describe()));
        counter_seen[txn.dst*Counters+txn.counter].push_back(r.data[63:0]);
      end
      if (r.last != (txn.beats_seen == txn.rdata.size() - 1))
        fail($sformatf("RLAST wrong at beat %0d of %s", txn.beats_seen, txn.describe()));
      txn.beats_seen++;
      if (txn.beats_seen == txn.rdata.size()) begin
        void'(reads[k].pop_front());
        txn.read_done = 1;
        if (txn.write_done) finish(txn);
      end
    endfunction

    function void b_taken(int tile, axi_b_t b);
      int      k = key_id(tile, b.id);
      mesh_txn txn;
      if (!writes.exists(k) || writes[k].size() == 0) begin
        fail($sformatf("tile %0d: B with id %0d that no request waits for", tile, b.id));
        return;
      end
      txn = writes[k].pop_front();
      if (b.resp != txn.resp) begin
        if (txn.may_fail && b.resp == RESP_SLVERR) txn.failed = 1;
        else
          fail($sformatf("B resp %s, expected %s, for %s", b.resp.name(), txn.resp.name(),
                         txn.describe()));
      end
      txn.write_done = 1;
      if (txn.read_done) finish(txn);
    endfunction

    function void finish(mesh_txn txn);
      bit partial = 0;
      foreach (txn.wstrb[i]) if (txn.wstrb[i] != '1) partial = 1;
      release_keys(txn);
      if (txn.failed) begin
        failed_allowed++;
        foreach (txn.keys[i]) if (txn.key_is_write) unknown[txn.keys[i]] = 1;
        if (txn.kind == TXN_ATOMIC_COUNTER) counter_lost[txn.dst*Counters+txn.counter] = 1;
      end
      outstanding[txn.src]--;
      completed++;
      txn.done_cycle = cycle;
      if (cycle - txn.issue_cycle > longest_wait) begin
        longest_wait = cycle - txn.issue_cycle;
        longest_text = txn.describe();
      end
      beats_completed += (txn.write && txn.op == ATOMIC_NONE) ? txn.wdata.size() : txn.rdata.size();
      kind_count[int'(txn.kind)] = kind_count.exists(int'(txn.kind)) ?
          kind_count[int'(txn.kind)] + 1 : 1;
      txn_points.sample(txn.kind, txn.failed ? RESP_SLVERR : txn.resp, int'(txn.len), partial);
      if (txn.kind != TXN_ERROR)
        hop_points.sample(route.hops(txn.src, txn.dst),
                          route.hops(txn.src, txn.dst) != route.manhattan(txn.src, txn.dst));
      open.delete(txn.serial);
    endfunction

    function void release_keys(mesh_txn txn);
      foreach (txn.keys[i]) begin
        longint k = txn.keys[i];
        if (txn.key_is_write) begin
          if (--pending_write[k] == 0) pending_write.delete(k);
        end else begin
          if (--pending_read[k] == 0) pending_read.delete(k);
        end
      end
    endfunction

    // A tile reset forgets its own requests, and the writes they carried
    // may or may not have landed
    function void forget_tile(int tile);
      mesh_txn lost[$];
      foreach (open[serial]) if (open[serial].src == tile) lost.push_back(open[serial]);
      foreach (lost[i]) begin
        release_keys(lost[i]);
        foreach (lost[i].keys[j]) if (lost[i].key_is_write) unknown[lost[i].keys[j]] = 1;
        if (lost[i].kind == TXN_ATOMIC_COUNTER)
          counter_lost[lost[i].dst*Counters+lost[i].counter] = 1;
        open.delete(lost[i].serial);
      end
      foreach (reads[k]) if (k / 256 == tile) reads[k].delete();
      foreach (writes[k]) if (k / 256 == tile) writes[k].delete();
      outstanding[tile] = 0;
    endfunction

    // Open transactions that cross a tile or link that is about to fail
    function void disturb(int tile);
      disturbed[tile] = 1;
      foreach (open[serial]) begin
        if (open[serial].kind != TXN_ERROR && touches_disturbed(open[serial].src, open[serial].dst))
          open[serial].may_fail = 1;
      end
      // Writes to the tile's own SRAM may be cut by its reset
      foreach (open[serial]) if (open[serial].dst == tile) open[serial].may_fail = 1;
    endfunction

    function void check_age(int limit);
      foreach (open[serial]) begin
        if (cycle - open[serial].issue_cycle > limit) begin
          fail($sformatf("no answer after %0d cycles for %s", limit, open[serial].describe()));
          open[serial].issue_cycle = cycle;
        end
      end
    endfunction

    function int open_count();
      return open.num();
    endfunction

    function void show_open(int limit);
      int shown = 0;
      foreach (open[serial]) begin
        if (shown++ < limit) fail($sformatf("never answered: %s", open[serial].describe()));
      end
    endfunction

    // Memory and counters after the drain
    function void check_memory();
      int compared = 0;
      foreach (expected.beats[k]) begin
        int     tile = int'(k >> 32);
        longint beat = k & 64'hFFFF_FFFF;
        if (unknown.exists(k)) continue;
        compared++;
        if (sram.read(tile, beat) != expected.beats[k])
          fail($sformatf("tile %0d SRAM beat %h holds %h, expected %h", tile, beat,
                         sram.read(tile, beat), expected.beats[k]));
      end
      foreach (sram.beats[k]) begin
        int     tile = int'(k >> 32);
        longint beat = k & 64'hFFFF_FFFF;
        if (expected.beats.exists(k) || unknown.exists(k)) continue;
        if (beat >= (CounterBase >> BeatShift) && beat < (CounterBase >> BeatShift) + Counters)
          continue;
        if (sram.beats[k] != initial_beat(tile, beat))
          fail($sformatf("tile %0d SRAM beat %h written without a request", tile, beat));
      end
      foreach (counter_sum[c]) begin
        int tile = c / Counters;
        int index = c % Counters;
        data_t       beat = sram.read(tile, (CounterBase >> BeatShift) + index);
        logic [63:0] value = beat[63:0];
        if (counter_lost.exists(c)) continue;
        if (value != counter_sum[c])
          fail($sformatf("tile %0d counter %0d holds %h, expected %h", tile, index, value,
                         counter_sum[c]));
        if (counter_seen.exists(c)) begin
          logic [63:0] sorted[$] = counter_seen[c];
          sorted.sort();
          for (int i = 1; i < sorted.size(); i++)
            if (sorted[i] == sorted[i-1])
              fail($sformatf("tile %0d counter %0d returned old value %h twice", tile, index,
                             sorted[i]));
        end
      end
      $display("memory check: %0d beats compared, %0d unknown after allowed failures", compared,
               unknown.num());
      $display("order check: %0d written beats matched to their writes, %0d other beats, atomics among them",
               order.matched, order.unmatched);
    endfunction

    function void report();
      string text = "";
      foreach (kind_count[k]) text = {text, $sformatf(" %s %0d", txn_kind_e'(k), kind_count[k])};
      $display("scoreboard: %0d completed (%0d answered with an allowed error),%s", completed,
               failed_allowed, text);
      if (completed > 0)
        $display("scoreboard: longest wait for an answer %0d cycles, %s", longest_wait,
                 longest_text);
    endfunction
  endclass

  mesh_scoreboard scoreboard;
  mesh_txn        directed  [int][$];

  // Extra flight of an inbound link under drift, in ps
  function automatic int drift_of(int tile, int port);
    return drift_ps.exists(4 * tile + port) ? drift_ps[4*tile+port] : 0;
  endfunction

  // Tile clocks that a test moves: each rising edge comes clock_rate ps
  // later than a period after the last one, until clock_left ps are done.
  // The tile's links move with it, and the PHY codes follow from then on.
  int clock_rate [int];
  int clock_left [int];
  bit clock_moved;

  function automatic int clock_step(int tile);
    int step;
    if (!clock_left.exists(tile) || clock_left[tile] == 0) return 0;
    step = clock_rate[tile];
    if ((clock_left[tile] > 0) != (step > 0) || step == 0) step = (clock_left[tile] > 0) ? 1 : -1;
    if ((step > 0) ? step > clock_left[tile] : step < clock_left[tile]) step = clock_left[tile];
    clock_left[tile] -= step;
    clock_phase[tile] = (clock_phase[tile] + step + Period) % Period;
    clock_moved = 1;
    return step;
  endfunction

  function automatic int mix(int a, int b);
    logic [31:0] word = 32'(a) * 32'h9E3779B1 + 32'(b) * 32'h7FEB352D + 32'h165667B1;
    word = word ^ (word >> 15);
    word = word * 32'h846CA68B;
    return int'(word ^ (word >> 16)) & 32'h7FFF_FFFF;
  endfunction

  // PHY code of an inbound link: floor(64 x d / T), with d the delay from a
  // local rising edge to the next forwarded edge
  function automatic logic [PhaseBits-1:0] phase_code(int tile, int port);
    int next = map.neighbour(tile, port);
    int delay;
    if (next < 0) return '0;
    delay = (clock_phase[next] + flight[4*tile+port] + drift_of(tile, port) - clock_phase[tile] +
             2 * Period) % Period;
    return PhaseBits'((64 * delay) / Period);
  endfunction

  // Random phase per tile and flight per inbound link
  function automatic void make_clocks();
    for (int t = 0; t < tiles; t++) clock_phase[t] = mix(seed, t) % Period;
    for (int t = 0; t < tiles; t++)
      for (int p = 0; p < MeshPorts; p++) begin
        int next = map.neighbour(t, p);
        flight[4*t+p] = (flight_setting >= 0) ? flight_setting :
            FlightMin + mix(seed + 1, 4 * t + p) % (FlightMax - FlightMin + 1);

        // With a skew the two directions of a link differ by at most that
        // many ps, as wires of one length would
        if (flight_setting < 0 && flight_skew >= 0 && next >= 0 && next < t) begin
          flight[4*t+p] = flight[4*next+(p^2)] - flight_skew +
              mix(seed + 2, 4 * t + p) % (2 * flight_skew + 1);
          if (flight[4*t+p] < FlightMin) flight[4*t+p] = FlightMin;
          if (flight[4*t+p] > FlightMax) flight[4*t+p] = FlightMax;
        end
      end
  endfunction

  // Reference clock cycles, counted by the testbench top
  // The drain interval that bring-up writes to DRAIN, never below TIMEOUT.
  // Software waits it after a link-down before it clears the mask bit.
  function automatic int drain_interval();
    return (drain_cycles > timeout_cycles) ? drain_cycles : timeout_cycles;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(cycle);
  endtask

  // A register access by a tile's APB driver, on behalf of a test
  class register_op;
    bit        write;
    reg_addr_t addr;
    reg_data_t data;
    bit        error;
    bit        done;
  endclass

  register_op register_ops[int][$];

  task automatic register_access(int tile, register_op operation);
    register_ops[tile].push_back(operation);
    while (!operation.done) wait_cycles(1);
  endtask

  function automatic reg_addr_t link_register(int port, int offset);
    return RegLinkBase + reg_addr_t'(64 * port + offset);
  endfunction

  `include "tb_mesh_hops.svh"

  mesh_hop_checker hops;

  `include "tb_mesh_test.svh"
  `include "tb_mesh_test_smoke.svh"
  `include "tb_mesh_test_random.svh"
  `include "tb_mesh_test_tables.svh"
  `include "tb_mesh_test_flips.svh"
  `include "tb_mesh_test_stuck.svh"
  `include "tb_mesh_test_tile_reset.svh"
  `include "tb_mesh_test_link_kill.svh"
  `include "tb_mesh_test_tap_reset.svh"
  `include "tb_mesh_test_latency.svh"
  `include "tb_mesh_test_backpressure.svh"
  `include "tb_mesh_test_ordering.svh"
  `include "tb_mesh_test_saturation.svh"
  `include "tb_mesh_test_drift.svh"
  `include "tb_mesh_test_dr1.svh"
  `include "tb_mesh_test_aged_request.svh"
  `include "tb_mesh_test_inject_share.svh"
  `include "tests/timed_test.svh"
  `include "tests/time_base.svh"
  `include "tests/time_sync.svh"
  `include "tests/time_reset.svh"
  `include "tests/commit_time.svh"
  `include "tests/commit_straddle.svh"
  `include "tests/released_bank.svh"
  `include "tests/commit_aged_write.svh"
  `include "tests/stuck_retrain.svh"
  `include "tests/sched_base.svh"
  `include "tests/sched_exact.svh"
  `include "tests/sched_commit.svh"
  `include "tests/sched_reset.svh"
  `include "tests/sched_demote.svh"
  `include "tests/sim.svh"
  `include "tests/counters.svh"
  `include "tests/late_answer.svh"
  `include "tests/stale_response.svh"
  `include "tb_mesh_test_link_retry.svh"
  `include "tb_mesh_test_retrain_reset.svh"
  `include "tb_mesh_test_commit_turns.svh"
  `include "tests/reset_rewrite.svh"
  `include "tests/write_rate.svh"
  `include "tb_mesh_tests.svh"

  mesh_test test;

endpackage
