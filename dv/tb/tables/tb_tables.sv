// Table builder runs: tables for fault maps, drawn maps and map pairs

module tb_tables;
  import lny_pkg::*;
  import lny_ref_pkg::*;

  int failures;

  function automatic void fail(string text);
    $display("tables: FAIL, %s", text);
    failures++;
  endfunction

  // Seconds since the epoch, for the builder's run time
  function automatic real wall_clock();
    int    fd;
    string text;
    real   seconds = 0.0;
    void'($system("mkdir -p build && date +%s.%N > build/tables_clock"));
    fd = $fopen("build/tables_clock", "r");
    if (fd != 0 && $fgets(text, fd) > 0) seconds = text.atoreal();
    if (fd != 0) $fclose(fd);
    return seconds;
  endfunction

  function automatic string file_stem(string path);
    int start = 0;
    int stop = path.len();
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "/") start = i + 1;
      if (path[i] == ".") stop = i;
    end
    if (stop <= start) stop = path.len();
    return path.substr(start, stop - 1);
  endfunction

  function automatic void split_list(string text, ref string items[$]);
    int start = 0;
    items.delete();
    for (int i = 0; i <= text.len(); i++)
      if (i == text.len() || text[i] == ",") begin
        if (i > start) items.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
  endfunction

  // A map sized by its own mesh line
  function automatic lny_fault_map open_map(string path);
    int           fd = $fopen(path, "r");
    string        line;
    int           rows = 0;
    int           cols = 0;
    lny_fault_map map;
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return null;
    end
    while ($fgets(line, fd) > 0) begin
      string keyword;
      string size;
      if ($sscanf(line, "%s %s", keyword, size) == 2 && keyword == "mesh") begin
        void'(parse_size(size, rows, cols));
        break;
      end
    end
    $fclose(fd);
    if (rows == 0) begin
      fail($sformatf("%s has no mesh line", path));
      return null;
    end
    if (rows > (1 << CoordBits) || cols > (1 << CoordBits)) begin
      fail($sformatf("%s: a %0dx%0d mesh needs more than %0d coordinate bits", path, rows, cols,
                     CoordBits));
      return null;
    end
    map = new(rows, cols);
    if (!map.load(path)) begin
      fail(map.error_text);
      return null;
    end
    return map;
  endfunction

  // Builds and checks one map's tables and says how they came out
  function automatic lny_route_model build_map(lny_fault_map map, string name, int budget,
                                               bit narrow);
    lny_route_model route = new(map, budget);
    real            start = wall_clock();
    real            seconds;
    bit             built;
    int             over_large = 0;
    int             over_small = 0;
    int             wanted = 0;
    route.narrow = narrow;
    route.quiet_log = map.tiles() > 256;
    built = route.build(1'b1);
    seconds = wall_clock() - start;
    if (!built) begin
      fail($sformatf("%s: %s", name, route.error_text));
      return null;
    end
    foreach (route.rect_wanted[t]) begin
      if (route.rect_wanted[t] > wanted) wanted = route.rect_wanted[t];
      if (route.rect_wanted[t] > 32) over_large++;
      if (route.rect_wanted[t] > 8) over_small++;
    end
    route.report();
    if ($test$plusargs("print_loads")) route.print_loads();
    begin
      string where;
      real   bound = map.cut_bound(where);
      $display("tables: %s: the narrowest cut (%s) allows %.1f %% of the fault-free throughput",
               name, where, 100.0 * bound);
    end
    $display("tables: %s, %0dx%0d, %0d dead tiles, %0d dead links, built and self-checked in %.1f s, largest table %0d rectangles (%0d routers over 32, %0d over 8), %0d routers narrowed to fit %0d",
             name, map.rows, map.cols, map.dead_tile.num(), map.fault_count() - map.dead_tile.num(),
             seconds, wanted, over_large, over_small, route.narrowed, budget);
    return route;
  endfunction

  initial begin
    string text;
    string out;
    string items[$];
    int    budget;
    int    value;
    bit    narrow;

    budget = RectCount;
    narrow = 1;
    if ($value$plusargs("rects=%d", value)) budget = value;
    if ($value$plusargs("narrow=%d", value)) narrow = value != 0;
    void'($value$plusargs("out=%s", out));

    // Tables of each map, written per router when +out names a folder
    if ($value$plusargs("maps=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        lny_fault_map   map;
        lny_route_model route;
        map = open_map(items[i]);
        if (map == null) continue;
        route = build_map(map, items[i], budget, narrow);
        if (route == null || out == "") continue;
        void'($system({"mkdir -p ", out}));
        if (!route.write_tables(out, items[i])) fail(route.error_text);
        else $display("tables: %0d table files in %s", map.live_count(), out);
      end
    end

    // A map drawn by seed: +draw=RxC,percent of tiles and links dead
    if ($value$plusargs("draw=%s", text)) begin
      string        text_draw;
      int           rows;
      int           cols;
      int           seed;
      int           percent;
      int           link_percent;
      int           dropped;
      string        name;
      lny_fault_map map;
      text_draw = text;
      split_list(text, items);
      seed = 1;
      void'($value$plusargs("seed=%d", seed));
      if (items.size() < 2 || items.size() > 3 || parse_size(items[0], rows, cols) != 2)
        $fatal(1, "+draw=%s is not RxC,percent or RxC,tile percent,link percent", text);
      percent = items[1].atoi();
      link_percent = (items.size() == 3) ? items[2].atoi() : percent;
      map = new(rows, cols);
      dropped = map.draw((rows * cols * percent + 50) / 100,
                         ((rows * (cols - 1) + cols * (rows - 1)) * link_percent + 50) / 100, seed);
      name = $sformatf("drawn %0dx%0d, %0d %% of tiles and %0d %% of links dead, seed %0d", rows,
                       cols, percent, link_percent, seed);
      if (dropped > 0) $display("tables: %s: %0d cut-off tiles counted as dead", name, dropped);
      if ($value$plusargs("map_out=%s", text) &&
          !map.write(text, $sformatf("# Drawn by make tables DRAW=%s SEED=%0d", text_draw, seed)))
        fail(map.error_text);
      void'(build_map(map, name, budget, narrow));
    end

    // A commit from one map to another: a cycle in the union of their escape
    // turns calls for a quiet commit. +quiet says which answer is expected.
    if ($value$plusargs("commit=%s", text)) begin
      lny_fault_map   maps  [2];
      lny_route_model routes[2];
      string          where;
      bit             quiet;
      split_list(text, items);
      if (items.size() != 2) $fatal(1, "+commit=%s does not name two maps", text);
      foreach (maps[i]) begin
        maps[i] = open_map(items[i]);
        if (maps[i] != null) routes[i] = build_map(maps[i], items[i], budget, narrow);
      end
      if (routes[0] != null && routes[1] != null) begin
        quiet = routes[0].union_cyclic(routes[1], where);
        if (quiet)
          $display("tables: commit from %s to %s: the escape turns of both close a cycle (%s), quiet commit",
                   items[0], items[1], where);
        else
          $display("tables: commit from %s to %s: the escape turns of both stay acyclic, ordinary commit",
                   items[0], items[1]);
        if ($value$plusargs("quiet=%d", value) && quiet != (value != 0))
          fail($sformatf("commit from %s to %s: %s commit chosen, %s expected", items[0],
                         items[1], quiet ? "quiet" : "ordinary", value ? "quiet" : "ordinary"));
      end
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
