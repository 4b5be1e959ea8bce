// Same-ID write rate to one tile and rotating over two and four tiles

// One tile's core writes 16-beat bursts with one AWID as fast as its AXI
// port takes them, first all to one tile, then in turn to two tiles and to
// four. AW runs ahead by up to 64 write tags, so the rate is taken from
// the last W beat of each burst, which the NI takes only as its write
// buffer empties into the network. The window starts at the last B of the
// first round, so the wait that doc/ni.rst (Write rate) allows is left
// out. Stalls are off in the cores and SRAMs, and no other traffic runs.
class write_rate_test extends mesh_test;
  localparam axi_id_t RateId = axi_id_t'(5);
  localparam int Beats = 16;

  // Sustained rate that doc/ni.rst (Write rate) gives for every pattern, in
  // beats per cycle: a 16-beat write takes 17 flits of the injection port
  localparam real SpecRate = 16.0 / 17.0;

  // Below this share of the specified rate the pattern fails, to allow
  // for a window edge that falls inside a burst
  localparam real Tolerance = 0.97;

  int source;
  int targets[$];
  int writes = 96;

  // Heads the source injects on the escape and adaptive request VCs, and
  // flits the first target ejects per VC, for the pattern that runs
  bit     counting;
  int     escape_heads;
  int     adaptive_heads;
  int     eject_flits [int];
  longint eject_first;
  longint eject_last;
  string  adaptive_text;
  string  eject_pattern;

  // Heads sent to each target and write responses back from it, for the
  // Decision rules of doc/ni.rst
  int     pattern_tiles;
  int     heads_to [int];
  int     answers_from [int];
  bit     escape_seen;
  string  rule_text;

  function new();
    tile_views = 1;
  endfunction

  // The NI completes a write for ordering when its response arrives, so
  // a response ejected here before a head leaves is the earliest its
  // decision could have seen. The order rules then read:
  //   - with one tile, every write goes ordered, the first because the
  //     next one is queued behind it
  //   - once an ordered head has left, the mode bit is set and every later
  //     write goes ordered
  //   - before that, the first write to each tile goes adaptive
  //   - and a later one may go adaptive only if every earlier write to its
  //     tile had been answered, else it parks and leaves ordered
  function void check_head(head_t head, bit escape);
    int    dst = int'(head.base.dst.y) * cols + int'(head.base.dst.x);
    int    earlier = heads_to.exists(dst) ? heads_to[dst] : 0;
    int    answered = answers_from.exists(dst) ? answers_from[dst] : 0;
    int    position = escape_heads + adaptive_heads;
    string problem = "";
    if ((pattern_tiles == 1 || escape_seen) && !escape) begin
      problem = "adaptive, where the AWID's writes go ordered";
    end else if (pattern_tiles > 1 && !escape_seen && earlier == 0 && escape) begin
      problem = "ordered, as the first write to its tile";
    end else if (pattern_tiles > 1 && earlier > 0 && answered < earlier && !escape) begin
      problem = $sformatf("adaptive with %0d of %0d earlier writes to its tile unanswered",
                          earlier - answered, earlier);
    end
    if (problem != "")
      rule_text = {rule_text, $sformatf("; head %0d to tile %0d %s", position, dst, problem)};
    heads_to[dst] = earlier + 1;
    if (escape) escape_seen = 1;
  endfunction

  virtual function void tile_edge(int tile);
    flit_t flit;
    if (!counting) return;
    if (tile == source && tile_view[tile].eject_valid && tile_view[tile].eject_flit.head &&
        vc_class(tile_view[tile].eject_flit.vc) == CLASS_RSP) begin
      head_t head = unpack_head(tile_view[tile].eject_flit.data);
      int    from = int'(head.base.src.y) * cols + int'(head.base.src.x);
      if (head.id == RateId && head.base.kind inside {KIND_WRITE_RSP, KIND_ERROR_RSP})
        answers_from[from] = answers_from.exists(from) ? answers_from[from] + 1 : 1;
    end
    if (tile == source && tile_view[tile].inject_valid && tile_view[tile].inject_flit.head) begin
      flit = tile_view[tile].inject_flit;
      if (vc_class(flit.vc) == CLASS_REQ && vc_is_escape(flit.vc)) begin
        check_head(unpack_head(flit.data), 1'b1);
        escape_heads++;
      end else if (vc_class(flit.vc) == CLASS_REQ) begin
        head_t head = unpack_head(flit.data);
        check_head(head, 1'b0);
        adaptive_heads++;
        adaptive_text = {adaptive_text, $sformatf(" %0d (to %0d,%0d)",
                                                  escape_heads + adaptive_heads,
                                                  head.base.dst.x, head.base.dst.y)};
      end
    end
    if (tile == targets[0] && tile_view[tile].eject_valid) begin
      flit = tile_view[tile].eject_flit;
      if (vc_class(flit.vc) != CLASS_REQ) return;
      eject_flits[int'(flit.vc)] = eject_flits.exists(int'(flit.vc)) ?
          eject_flits[int'(flit.vc)] + 1 : 1;
      if (eject_first < 0) eject_first = cycle;
      eject_last = cycle;
    end

    // Request flits taken by the first target in 60 cycles from 600 on
    if (tile == targets[0] && eject_first >= 0 && cycle >= eject_first + 600 &&
        cycle < eject_first + 660)
      eject_pattern = {eject_pattern, (tile_view[tile].eject_valid &&
                                       vc_class(tile_view[tile].eject_flit.vc) == CLASS_REQ) ?
                                      "1" : "0"};
  endfunction

  // The NI takes no AW until TIMEOUT cycles after its time is valid, so a
  // short TIMEOUT saves idle cycles. It must still cover 64 writes queued
  // behind one another at the injection port (about 1,100 cycles).
  virtual function void configure();
    txns_per_tile = 0;
    timeout_cycles = 4000;
    core_stall_permille = 0;
    sram_stall_permille = 0;
    sram_latency = 4;
  endfunction

  // The source in a corner and four targets at least two hops away
  virtual function void prepare();
    void'($value$plusargs("rate_writes=%d", writes));
    source = -1;
    for (int t = 0; t < tiles && source < 0; t++) if (map.tile_alive(t)) source = t;
    for (int t = tiles - 1; t >= 0 && targets.size() < 4; t--)
      if (map.tile_alive(t) && route.hops(source, t) >= 2) targets.push_back(t);
    if (targets.size() < 4) $fatal(1, "write_rate: fewer than four targets two hops away");
    $display("write_rate: tile %0d writes to tiles %0d, %0d, %0d and %0d", source, targets[0],
             targets[1], targets[2], targets[3]);
  endfunction

  // One pattern: writes in turn to the first `count` targets, every write
  // of a target to the same 16 beats, so that the order check sees any two
  // writes of the pair that swap
  task pattern(int count, output real rate, output string rules);
    mesh_txn sent[$];
    longint  start;
    longint  first_done;
    int      window_first;
    string   where = (count == 1) ? "to 1 tile" : $sformatf("over %0d tiles in turn", count);
    rate = 0.0;
    rules = "";
    pattern_tiles = count;
    heads_to.delete();
    answers_from.delete();
    escape_seen = 0;
    rule_text = "";
    escape_heads = 0;
    adaptive_heads = 0;
    eject_flits.delete();
    eject_first = -1;
    adaptive_text = "";
    eject_pattern = "";
    counting = 1;
    for (int i = 0; i < writes; i++) begin
      int      dst = targets[i%count];
      mesh_txn txn = scoreboard.make_write(source, dst, RateId, scoreboard.own_base(source), Beats);
      directed[source].push_back(txn);
      sent.push_back(txn);
    end
    start = cycle;
    while (scoreboard.open_count() > 0 && cycle < start + 20 * writes * Beats) wait_cycles(1);
    counting = 0;
    report_flits(where);
    rules = rule_text;
    if (escape_heads + adaptive_heads != writes)
      rules = {rules, $sformatf("; %0d request heads for %0d writes", escape_heads + adaptive_heads,
                                writes)};
    if (scoreboard.open_count() > 0) begin
      $display("write_rate: one AWID %s, %0d writes still open", where, scoreboard.open_count());
      return;
    end

    // Window from the last B of the first round. With four tiles the
    // specified wait runs to that B, because the third and fourth targets'
    // second writes wait for their own first ones.
    first_done = 0;
    for (int i = 0; i < count; i++)
      if (sent[i].done_cycle > first_done) first_done = sent[i].done_cycle;
    window_first = 0;
    while (window_first < writes && sent[window_first].w_cycle < first_done) window_first++;
    if (writes - window_first < 16) begin
      $display("write_rate: one AWID %s, only %0d writes after the first round trip", where,
               writes - window_first);
      return;
    end
    rate = real'((writes - 1 - window_first) * Beats) /
        real'(sent[writes-1].w_cycle - sent[window_first].w_cycle);
    $display("write_rate: one AWID %s, %0d writes of %0d beats, first round over after %0d cycles, then %0d writes at %.3f beats a cycle (%.4f writes a cycle), %.1f %% of the specified %.3f",
             where, writes, Beats, first_done - sent[0].w_cycle, writes - window_first, rate,
             rate / Beats, 100.0 * rate / SpecRate, SpecRate);
  endtask

  function void report_flits(string where);
    string text = "";
    foreach (eject_flits[vc]) text = {text, $sformatf(" VC %0d: %0d", vc, eject_flits[vc])};
    $display("write_rate: one AWID %s, %0d heads on the request escape VC and %0d adaptive; tile %0d took request flits over %0d cycles,%s",
             where, escape_heads, adaptive_heads, targets[0], eject_last - eject_first + 1, text);
    if (adaptive_heads > 0)
      $display("write_rate: one AWID %s, adaptive heads by position:%s", where, adaptive_text);
    $display("write_rate: one AWID %s, request flits taken by tile %0d in 60 cycles from 600 cycles after its first: %s",
             where, targets[0], eject_pattern);
  endfunction

  // Every pattern runs before any is judged, because a failure ends the
  // run. Every AW comes before the last W beat of the write ahead of it.
  // How many second writes go adaptive depends on when the first ones
  // complete, so each head is checked against the rules above instead.
  virtual task run();
    real   rates[3];
    string rules[3];
    string problems = "";
    wait_cycles(12);
    bring_up();
    phase = PhaseTraffic;
    pattern(1, rates[0], rules[0]);
    pattern(2, rates[1], rules[1]);
    pattern(4, rates[2], rules[2]);
    drain();
    check();
    foreach (rates[i]) begin
      int tiles_used = 1 << i;
      if (rules[i] != "")
        problems = {problems, $sformatf("; over %0d tile(s)%s", tiles_used, rules[i])};
      if (rates[i] < Tolerance * SpecRate)
        problems = {problems, $sformatf("; %.3f beats a cycle over %0d tile(s), below %.3f",
                                        rates[i], tiles_used, Tolerance * SpecRate)};
    end
    if (problems != "") fail({"write_rate", problems});
  endtask
endclass
