// Flit and event counters read over APB against the testbench's counts

// Counts of every link direction taken from the wires alone, indexed by
// the transmitting tile and port. The decode assumes the wire map of a link
// with no bad wire, which the counters test keeps. A launched word with a
// good CRC is a normal word; training and quiet words fail it.
class wire_tally;
  localparam int Groups = DataBits / 64;
  localparam int SidebandBase = 66 * Groups;
  localparam int SeqSteps = 64;

  static bit     on;
  static longint flits      [int][3];
  static longint rewinds    [int];
  static longint retrains   [int];
  static longint crc_errors [int];
  static bit     normal     [int];
  static bit     have_last  [int];
  static int     last_seq   [int];
  static int     top_seq    [int];

  static function void clear(int key);
    for (int c = 0; c < 3; c++) flits[key][c] = 0;
    rewinds[key] = 0;
    retrains[key] = 0;
    crc_errors[key] = 0;
    normal[key] = 0;
    have_last[key] = 0;
    last_seq[key] = 0;
    top_seq[key] = 0;
  endfunction

  // CRC-16/CCITT (polynomial 0x1021, initial value 0xFFFF) over sideband
  // bits 15:0 and the data, most significant bit first
  static function bit good_crc(link_wires_t wires);
    logic [31:0]          sideband = wires[SidebandBase+:32];
    logic [DataBits+15:0] vector;
    logic [15:0]          crc = 16'hFFFF;
    vector[DataBits+:16] = sideband[15:0];
    for (int g = 0; g < Groups; g++) vector[64*g+:64] = wires[66*g+:64];
    for (int i = DataBits + 15; i >= 0; i--) begin
      logic feedback = crc[15] ^ vector[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    return crc == sideband[31:16];
  endfunction

  static function int flit_class(int vc);
    if (vc == int'(VcSched)) return 2;
    return (vc < VcsPerClass) ? 0 : 1;
  endfunction

  // A launched word. Sequenced words (ctrl clear) must follow each other
  // by one, so any other step is a rewind. A word one past the highest
  // number seen so far is launched for the first time.
  static function void sent_word(int tile, int port, link_wires_t wires);
    int          key = 4 * tile + port;
    logic [31:0] sideband = wires[SidebandBase+:32];
    int          seq;
    int          vc;
    if (!flits.exists(key)) clear(key);
    if (!good_crc(wires)) begin
      if (normal[key] && phase >= PhaseTraffic && wires != '0) retrains[key]++;
      normal[key] = 0;
      have_last[key] = 0;
      return;
    end
    normal[key] = 1;
    if (sideband[0]) return;
    seq = int'(sideband[15:10]);
    vc = int'(sideband[9:7]);
    if (have_last[key] && seq != (last_seq[key] + 1) % SeqSteps) rewinds[key]++;
    if (!have_last[key] || seq == (top_seq[key] + 1) % SeqSteps) begin
      top_seq[key] = seq;
      if (vc != int'(VcNone)) flits[key][flit_class(vc)]++;
    end
    have_last[key] = 1;
    last_seq[key] = seq;
  endfunction

  // The word the receiver samples. It fails its CRC only where the wire
  // corrupted a normal word.
  static function void received_word(int tile, int port, link_wires_t wires);
    int key = 4 * tile + port;
    if (!flits.exists(key)) clear(key);
    if (normal[key] && !good_crc(wires)) crc_errors[key]++;
  endfunction
endclass

class counters_test extends mesh_test_smoke;
  localparam int CountPorts = MeshPorts + 1;
  localparam int CountClasses = 3;
  localparam reg_addr_t RegCrcErrors = RegCountBase + 14'h020;
  localparam reg_addr_t RegRewinds = RegCountBase + 14'h024;
  localparam reg_addr_t RegRetrains = RegCountBase + 14'h028;
  localparam reg_addr_t RegDrops = RegCountBase + 14'h02C;
  localparam reg_addr_t RegTimeouts = RegCountBase + 14'h02D;
  localparam reg_addr_t RegDemotions = RegCountBase + 14'h02E;
  localparam reg_addr_t RegCountClear = RegCountBase + 14'h030;
  localparam int LinkCrcErrors = 'h10;
  localparam int LinkRewinds = 'h11;
  localparam int LinkRetrains = 'h12;

  longint unsigned ejected[];

  typedef struct {
    int         tile;
    string      name;
    longint     expected;
    bit         expect_error;
    register_op operation;
  } count_read_t;

  count_read_t reads[$];

  virtual function void configure();
    super.configure();
    tile_views = 1;
    flip_interval = 400;
    wire_tally::on = 1;
  endfunction

  virtual function void prepare();
    ejected = new[tiles * CountClasses];
    foreach (ejected[i]) ejected[i] = 0;
  endfunction

  // Scheduled VC first, then the request and response VC groups
  function int flit_class(vc_t vc);
    if (vc == VcSched) return 2;
    return (int'(vc) < VcsPerClass) ? 0 : 1;
  endfunction

  // The local output at ejection. Mesh outputs are counted on the wires.
  virtual function void tile_edge(int tile);
    if (tile_view[tile].eject_valid)
      ejected[tile*CountClasses+flit_class(tile_view[tile].eject_flit.vc)]++;
  endfunction

  function void post_read(int tile, string name, reg_addr_t addr, longint expected,
                          bit expect_error = 0);
    count_read_t entry;
    entry.tile = tile;
    entry.name = name;
    entry.expected = expected;
    entry.expect_error = expect_error;
    entry.operation = new();
    entry.operation.write = 1'b0;
    entry.operation.addr = addr;
    entry.operation.data = '0;
    register_ops[tile].push_back(entry.operation);
    reads.push_back(entry);
  endfunction

  task access(int tile, bit write, reg_addr_t addr, reg_data_t data, output reg_data_t result);
    register_op operation = new();
    operation.write = write;
    operation.addr = addr;
    operation.data = data;
    register_access(tile, operation);
    if (operation.error)
      fail($sformatf("tile %0d: access to %h answered with an error", tile, addr));
    result = operation.data;
  endtask

  // Keep retrain of the link east of tile 0, once traffic has drained
  task retrain_one(output int tile, output int port);
    reg_data_t status;
    int        polls = 0;
    tile = 0;
    port = int'(PORT_E);
    $display("cycle %0d: retrain of link %0d %s forced", cycle, tile, port_name(port));
    access(tile, 1'b1, link_register(port, 0), 32'h3, status);
    do begin
      wait_cycles(16);
      access(tile, 1'b0, link_register(port, 3), '0, status);
      polls += 16;
    end while (!(status[0] && !status[1]) && polls < 40000);
    if (!(status[0] && !status[1]))
      fail($sformatf("link %0d %s not up after the forced retrain", tile, port_name(port)));
    wait_cycles(64);
  endtask

  virtual task check();
    longint unsigned total[CountClasses];
    longint unsigned snapshot[];
    longint          flit_snapshot[int][3];
    longint          rewind_snapshot[int];
    longint          retrain_snapshot[int];
    longint          crc_snapshot[int];
    int              retrained_tile;
    int              retrained_port;
    int              crc_total = 0;
    int              rewind_total = 0;
    int              retrain_total = 0;

    super.check();
    retrain_one(retrained_tile, retrained_port);

    // Expected values fixed before the reads
    snapshot = ejected;
    flit_snapshot = wire_tally::flits;
    rewind_snapshot = wire_tally::rewinds;
    retrain_snapshot = wire_tally::retrains;
    crc_snapshot = wire_tally::crc_errors;
    foreach (total[c]) total[c] = 0;
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      for (int p = 0; p < CountPorts; p++) begin
        for (int c = 0; c < CountClasses; c++) begin
          longint unsigned count;
          if (p == MeshPorts) count = snapshot[t*CountClasses+c];
          else if (flit_snapshot.exists(4 * t + p)) count = flit_snapshot[4*t+p][c];
          else count = 0;
          post_read(t, $sformatf("FLITS[%s][%0d]", port_name(p), c),
                    RegCountBase + reg_addr_t'(4 * p + c), longint'(count % (64'd1 << 32)));
          total[c] += count;
        end
        post_read(t, $sformatf("word 3 of port %s", port_name(p)),
                  RegCountBase + reg_addr_t'(4 * p + 3), 0, 1);
      end

      // Link events: the link's own counts match the wires exactly
      for (int p = 0; p < MeshPorts; p++) begin
        int    next = map.neighbour(t, p);
        int    sent = 4 * t + p;
        int    received = 4 * next + (p ^ 2);
        string where = $sformatf("link %s", port_name(p));
        if (next < 0 || !map.link_alive(t, p) || !rewind_snapshot.exists(sent) ||
            !crc_snapshot.exists(received))
          continue;
        post_read(t, {where, " CRC_ERRORS"}, link_register(p, LinkCrcErrors),
                  crc_snapshot[received]);
        post_read(t, {where, " REWINDS"}, link_register(p, LinkRewinds), rewind_snapshot[sent]);
        post_read(t, {where, " RETRAINS"}, link_register(p, LinkRetrains),
                  retrain_snapshot[sent]);
        post_read(t, $sformatf("CRC_ERRORS[%s]", port_name(p)), RegCrcErrors + reg_addr_t'(p),
                  crc_snapshot[received]);
        post_read(t, $sformatf("REWINDS[%s]", port_name(p)), RegRewinds + reg_addr_t'(p),
                  rewind_snapshot[sent]);
        post_read(t, $sformatf("RETRAINS[%s]", port_name(p)), RegRetrains + reg_addr_t'(p),
                  retrain_snapshot[sent]);
        crc_total += crc_snapshot[received];
        rewind_total += rewind_snapshot[sent];
        retrain_total += retrain_snapshot[sent];
      end
      post_read(t, "DROPS", RegDrops, 0);
      post_read(t, "TIMEOUTS", RegTimeouts, 0);
      post_read(t, "DEMOTIONS", RegDemotions, 0);
      post_read(t, "COUNT_CLEAR", RegCountClear, 0);
    end

    // Reads
    foreach (reads[i]) while (!reads[i].operation.done) wait_cycles(1);
    foreach (ejected[i])
      if (ejected[i] != snapshot[i]) begin
        fail("counters: flits moved while the counters were read");
        break;
      end

    // Comparison. A link reports one event a cycle, the most severe first,
    // so the unit's CRC_ERRORS may miss a CRC error that met a rewind or
    // retrain of the same link, which are counted instead.
    foreach (reads[i]) begin
      count_read_t entry = reads[i];
      bit          bounded = entry.name.substr(0, 9) == "CRC_ERRORS";
      if (entry.expect_error) begin
        if (!entry.operation.error)
          fail($sformatf("tile %0d counters: %s (%h) answered without an error, data %h",
                         entry.tile, entry.name, entry.operation.addr, entry.operation.data));
      end else if (entry.operation.error) begin
        fail($sformatf("tile %0d counters: read of %s (%h) answered with an error", entry.tile,
                       entry.name, entry.operation.addr));
      end else if (bounded) begin
        if (longint'(entry.operation.data) > entry.expected ||
            longint'(entry.operation.data) + longint'(unit_events(entry, "REWINDS")) +
            longint'(unit_events(entry, "RETRAINS")) < entry.expected)
          fail($sformatf("tile %0d counters: %s is %0d, the wires show %0d", entry.tile,
                         entry.name, entry.operation.data, entry.expected));
      end else if (longint'(entry.operation.data) != entry.expected) begin
        fail($sformatf("tile %0d counters: %s is %0d, the testbench counted %0d", entry.tile,
                       entry.name, entry.operation.data, entry.expected));
      end
    end
    if (crc_total == 0 || rewind_total == 0 || retrain_total == 0)
      fail($sformatf("counters: the wires showed %0d CRC errors, %0d rewinds, %0d retrains",
                     crc_total, rewind_total, retrain_total));
    $display("counters: %0d registers read, flits seen %0d request, %0d response, %0d scheduled",
             reads.size(), total[0], total[1], total[2]);
    $display("counters: wires show %0d CRC errors, %0d rewinds, %0d retrains", crc_total,
             rewind_total, retrain_total);
  endtask

  // The unit's count of another event of the same tile and port
  function longint unsigned unit_events(count_read_t entry, string kind);
    string suffix = entry.name.substr(10, entry.name.len() - 1);
    foreach (reads[i])
      if (reads[i].tile == entry.tile && reads[i].name == {kind, suffix})
        return longint'(reads[i].operation.data);
    return 0;
  endfunction

endclass
