// Flit and event counters read over APB against the testbench's counts

class counters_test extends mesh_test_smoke;
  localparam int CountPorts = MeshPorts + 1;
  localparam int CountClasses = 3;
  localparam reg_addr_t RegDrops = RegCountBase + 14'h02C;
  localparam reg_addr_t RegTimeouts = RegCountBase + 14'h02D;
  localparam reg_addr_t RegDemotions = RegCountBase + 14'h02E;
  localparam reg_addr_t RegCountClear = RegCountBase + 14'h030;

  longint unsigned seen[];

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
  endfunction

  virtual function void prepare();
    seen = new[tiles * CountPorts * CountClasses];
    foreach (seen[i]) seen[i] = 0;
  endfunction

  function int count_index(int tile, int port, int class_index);
    return (tile * CountPorts + port) * CountClasses + class_index;
  endfunction

  // Scheduled VC first, then the request and response VC groups
  function int flit_class(vc_t vc);
    if (vc == VcSched) return 2;
    return (int'(vc) < VcsPerClass) ? 0 : 1;
  endfunction

  // Mesh outputs at the link boundary, the local output at ejection
  virtual function void tile_edge(int tile);
    for (int p = 0; p < MeshPorts; p++)
      if (tile_view[tile].tx_valid[p])
        seen[count_index(tile, p, flit_class(tile_view[tile].tx_flit[p].vc))]++;
    if (tile_view[tile].eject_valid)
      seen[count_index(tile, MeshPorts, flit_class(tile_view[tile].eject_flit.vc))]++;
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

  virtual task check();
    longint unsigned total[CountClasses];
    longint unsigned snapshot[];

    super.check();

    // Expected values fixed before the reads
    snapshot = seen;
    foreach (total[c]) total[c] = 0;
    for (int t = 0; t < tiles; t++) begin
      if (!map.tile_alive(t)) continue;
      for (int p = 0; p < CountPorts; p++) begin
        for (int c = 0; c < CountClasses; c++) begin
          post_read(t, $sformatf("FLITS[%s][%0d]", port_name(p), c),
                    RegCountBase + reg_addr_t'(4 * p + c),
                    longint'(snapshot[count_index(t, p, c)] % (64'd1 << 32)));
          total[c] += snapshot[count_index(t, p, c)];
        end
        post_read(t, $sformatf("word 3 of port %s", port_name(p)),
                  RegCountBase + reg_addr_t'(4 * p + 3), 0, 1);
      end
      post_read(t, "DROPS", RegDrops, 0);
      post_read(t, "TIMEOUTS", RegTimeouts, 0);
      post_read(t, "DEMOTIONS", RegDemotions, 0);
      post_read(t, "COUNT_CLEAR", RegCountClear, 0);
    end

    // Reads
    foreach (reads[i]) while (!reads[i].operation.done) wait_cycles(1);
    foreach (seen[i])
      if (seen[i] != snapshot[i]) begin
        fail("counters: flits moved while the counters were read");
        break;
      end

    // Comparison
    foreach (reads[i]) begin
      count_read_t entry = reads[i];
      if (entry.expect_error) begin
        if (!entry.operation.error)
          fail($sformatf("tile %0d counters: %s (%h) answered without an error, data %h",
                         entry.tile, entry.name, entry.operation.addr, entry.operation.data));
      end else if (entry.operation.error) begin
        fail($sformatf("tile %0d counters: read of %s (%h) answered with an error", entry.tile,
                       entry.name, entry.operation.addr));
      end else if (longint'(entry.operation.data) != entry.expected) begin
        fail($sformatf("tile %0d counters: %s is %0d, the testbench counted %0d", entry.tile,
                       entry.name, entry.operation.data, entry.expected));
      end
    end
    $display("counters: %0d registers read, flits seen %0d request, %0d response, %0d scheduled",
             reads.size(), total[0], total[1], total[2]);
  endtask

endclass
