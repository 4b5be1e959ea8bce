// Linyi-NoC transaction-level reference model

package lny_ref_pkg;
  import lny_pkg::*;

  localparam int BeatShift = $clog2(StrbBits);
  localparam int Unreached = 1 << 20;
  localparam logic [15:0] TurnMaskXy = 16'h0A0A;

  typedef struct {
    int        x_lo;
    int        x_hi;
    int        y_lo;
    int        y_hi;
    port_set_t port_set;
    port_e     primary;
  } rect_t;

  function automatic string port_name(int port);
    case (port)
      0: return "N";
      1: return "E";
      2: return "S";
      3: return "W";
      default: return "L";
    endcase
  endfunction

  function automatic int port_from_name(string name);
    case (name)
      "N", "n": return 0;
      "E", "e": return 1;
      "S", "s": return 2;
      "W", "w": return 3;
      default: return -1;
    endcase
  endfunction

  // Mesh size as "RxC", returns 2 when both numbers were found
  function automatic int parse_size(string text, output int rows, output int cols);
    int split = -1;
    rows = 0;
    cols = 0;
    for (int i = 0; i < text.len(); i++) if (text[i] == "x" || text[i] == "X") split = i;
    if (split <= 0 || split == text.len() - 1) return 0;
    rows = text.substr(0, split - 1).atoi();
    cols = text.substr(split + 1, text.len() - 1).atoi();
    return (rows > 0 && cols > 0) ? 2 : 0;
  endfunction

  // Fault map
  class lny_fault_map;
    int    rows;
    int    cols;
    bit    dead_tile [int];
    bit    dead_link [int];
    string error_text;

    function new(int rows, int cols);
      this.rows = rows;
      this.cols = cols;
    endfunction

    function int tiles();
      return rows * cols;
    endfunction

    function int tile_index(int x, int y);
      return y * cols + x;
    endfunction

    function int tile_x(int tile);
      return tile % cols;
    endfunction

    function int tile_y(int tile);
      return tile / cols;
    endfunction

    function bit in_mesh(int x, int y);
      return x >= 0 && x < cols && y >= 0 && y < rows;
    endfunction

    function bit tile_alive(int tile);
      return !dead_tile.exists(tile);
    endfunction

    function int neighbour(int tile, int port);
      int x = tile_x(tile);
      int y = tile_y(tile);
      case (port)
        0: y = y - 1;
        1: x = x + 1;
        2: y = y + 1;
        3: x = x - 1;
        default: return -1;
      endcase
      return in_mesh(x, y) ? tile_index(x, y) : -1;
    endfunction

    function bit link_alive(int tile, int port);
      int next = neighbour(tile, port);
      if (next < 0) return 0;
      if (!tile_alive(tile) || !tile_alive(next)) return 0;
      return !dead_link.exists(tile * 4 + port);
    endfunction

    // Ports of a live tile that lead nowhere live, as DEAD_MASK bits
    function logic [3:0] dead_mask(int tile);
      logic [3:0] mask = '0;
      for (int port = 0; port < 4; port++) mask[port] = !link_alive(tile, port);
      return mask;
    endfunction

    function void kill_link(int tile, int port);
      int next = neighbour(tile, port);
      dead_link[tile*4+port] = 1;
      if (next >= 0) dead_link[next*4+(port^2)] = 1;
    endfunction

    function int live_count();
      return tiles() - dead_tile.num();
    endfunction

    function int fault_count();
      return dead_tile.num() + dead_link.num() / 2;
    endfunction

    // Lines: "tile X Y", "link X Y DIR", "mesh RxC"; '#' starts a comment
    function bit load(string path);
      int    fd;
      string line;
      int    line_number = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        error_text = $sformatf("cannot open fault map %s", path);
        return 0;
      end
      while ($fgets(line, fd) > 0) begin
        string keyword;
        string direction;
        int    x;
        int    y;
        int    count;
        int    hash;
        line_number++;
        hash = -1;
        for (int i = 0; i < line.len(); i++) begin
          if (line[i] == "#") begin
            hash = i;
            break;
          end
        end
        if (hash >= 0) line = line.substr(0, hash - 1);
        keyword = "";
        count = $sscanf(line, "%s", keyword);
        if (count < 1 || keyword == "") continue;
        if (keyword == "tile") begin
          count = $sscanf(line, "%s %d %d", keyword, x, y);
          if (count != 3 || !in_mesh(x, y)) begin
            error_text = $sformatf("%s:%0d: bad tile line", path, line_number);
            $fclose(fd);
            return 0;
          end
          dead_tile[tile_index(x, y)] = 1;
        end else if (keyword == "link") begin
          count = $sscanf(line, "%s %d %d %s", keyword, x, y, direction);
          if (count != 4 || !in_mesh(x, y) || port_from_name(direction) < 0 ||
              neighbour(tile_index(x, y), port_from_name(direction)) < 0) begin
            error_text = $sformatf("%s:%0d: bad link line", path, line_number);
            $fclose(fd);
            return 0;
          end
          kill_link(tile_index(x, y), port_from_name(direction));
        end else if (keyword == "mesh") begin
          string size;
          int    map_rows;
          int    map_cols;
          count = $sscanf(line, "%s %s", keyword, size);
          if (count == 2) count = parse_size(size, map_rows, map_cols);
          if (count != 2 || map_rows != rows || map_cols != cols) begin
            error_text = $sformatf("%s:%0d: map is for another mesh than %0dx%0d", path,
                                   line_number, rows, cols);
            $fclose(fd);
            return 0;
          end
        end else begin
          error_text = $sformatf("%s:%0d: unknown keyword '%s'", path, line_number, keyword);
          $fclose(fd);
          return 0;
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    function int live_links();
      int count = 0;
      for (int t = 0; t < tiles(); t++) count += int'(link_alive(t, 1)) + int'(link_alive(t, 2));
      return count;
    endfunction

    // Seeded draw from a xorshift generator, so every simulator draws the
    // same map for a seed
    int unsigned draw_state;

    function int draw_next(int bound);
      draw_state ^= draw_state << 13;
      draw_state ^= draw_state >> 17;
      draw_state ^= draw_state << 5;
      return int'(draw_state % bound);
    endfunction

    // Dead tiles, then dead links between live tiles. Tiles that the draw
    // cuts off from the largest live region are marked dead as well, and
    // their number is returned.
    function int draw(int dead_tiles, int dead_links, int seed);
      int killed = 0;
      draw_state = 32'h9E3779B9 ^ (32'(seed) * 32'h85EBCA6B);
      if (draw_state == 0) draw_state = 1;
      while (dead_tile.num() < dead_tiles && dead_tile.num() < tiles() - 1)
        dead_tile[draw_next(tiles())] = 1;
      while (killed < dead_links && live_links() > 0) begin
        int tile = draw_next(tiles());
        int port = (draw_next(2) == 0) ? 1 : 2;
        if (!link_alive(tile, port)) continue;
        kill_link(tile, port);
        killed++;
      end
      return drop_cut_off();
    endfunction

    function int drop_cut_off();
      int region[] = new[tiles()];
      int sizes[$];
      int largest = 0;
      int dropped = 0;
      foreach (region[t]) region[t] = -1;
      for (int start = 0; start < tiles(); start++) begin
        int queue[$];
        int size = 0;
        if (!tile_alive(start) || region[start] >= 0) continue;
        region[start] = sizes.size();
        queue.push_back(start);
        while (queue.size() > 0) begin
          int here = queue.pop_front();
          size++;
          for (int port = 0; port < 4; port++) begin
            int next = neighbour(here, port);
            if (link_alive(here, port) && region[next] < 0) begin
              region[next] = region[start];
              queue.push_back(next);
            end
          end
        end
        sizes.push_back(size);
        if (size > sizes[largest]) largest = sizes.size() - 1;
      end
      for (int t = 0; t < tiles(); t++)
        if (tile_alive(t) && region[t] != largest) begin
          dead_tile[t] = 1;
          dropped++;
        end
      return dropped;
    endfunction

    // Same line format as load
    function bit write(string path, string header);
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        error_text = $sformatf("cannot write fault map %s", path);
        return 0;
      end
      $fdisplay(fd, "%s", header);
      $fdisplay(fd, "mesh %0dx%0d", rows, cols);
      for (int t = 0; t < tiles(); t++)
        if (!tile_alive(t)) $fdisplay(fd, "tile %0d %0d", tile_x(t), tile_y(t));
      for (int t = 0; t < tiles(); t++)
        for (int port = 1; port <= 2; port++)
          if (tile_alive(t) && neighbour(t, port) >= 0 && tile_alive(neighbour(t, port)) &&
              dead_link.exists(t * 4 + port))
            $fdisplay(fd, "link %0d %0d %s", tile_x(t), tile_y(t), port_name(port));
      $fclose(fd);
      return 1;
    endfunction

    // Uniform traffic across a straight cut with A and B live tiles on its
    // sides and C live links over it limits each tile to C (N - 1) / (A B)
    // packets per cycle. We return the narrowest cut's limit on the whole
    // mesh's rate, N times that.
    function real cut_limit(output string where);
      int  live = live_count();
      real best = -1.0;
      where = "none";
      for (int pass = 0; pass < 2; pass++) begin
        bit vertical = pass[0];
        int span = vertical ? cols : rows;
        for (int split = 0; split < span - 1; split++) begin
          int  side_a = 0;
          int  side_b = 0;
          int  across = 0;
          real limit;
          for (int t = 0; t < tiles(); t++) begin
            int position = vertical ? tile_x(t) : tile_y(t);
            if (!tile_alive(t)) continue;
            if (position <= split) side_a++;
            else side_b++;
            if (position == split && link_alive(t, vertical ? 1 : 2)) across++;
          end
          if (side_a == 0 || side_b == 0) continue;
          limit = real'(across) * real'(live - 1) * real'(live) / (real'(side_a) * real'(side_b));
          if (best < 0.0 || limit < best) begin
            best = limit;
            if (vertical) where = $sformatf("columns %0d|%0d, %0d links", split, split + 1, across);
            else where = $sformatf("rows %0d|%0d, %0d links", split, split + 1, across);
          end
        end
      end
      return best;
    endfunction

    // The narrowest cut's limit against the fault-free mesh's own
    function real cut_bound(output string where);
      lny_fault_map whole = new(rows, cols);
      string        unused;
      return cut_limit(where) / whole.cut_limit(unused);
    endfunction
  endclass

  // Routing: escape sink trees under per-router turn masks, adaptive port
  // sets, exception tables and the self-check.
  //
  // A turn is bit 4 * input + output of a router's 16-bit turn set, where
  // input is the port a packet arrived on. An escape channel is a directed
  // link, numbered tile * 4 + output port.
  class lny_route_model;
    localparam logic [15:0] StraightOrTurn = 16'h7BDE;
    localparam int          MaxRounds = 400;
    localparam int          MaxTrees = 40;
    localparam int          ExactLimit = 64;
    localparam int          BalanceLimit = 64;
    localparam int          BalancePasses = 3;
    localparam byte unsigned NoRoute = 8'hFF;

    lny_fault_map map;
    int           tiles;
    int           rect_budget;
    bit           adaptive;
    bit           xy_mode;
    bit           updown;
    bit           narrow = 1;
    bit           quiet_log;
    int           closed_corner = -1;
    int           balance_gain = 64;
    int           turn_penalty = 0;
    int           load_weight = 8;
    string        error_text;

    // Table contents: port set in [7:3], primary in [2:0]
    byte unsigned code       [];
    rect_t        rects      [];
    int           rect_count [];
    int           rect_wanted[];
    logic  [15:0] turn_mask  [];

    // Turn sets of the escape routes
    logic  [15:0] allowed    [];
    logic  [15:0] needed     [];
    logic  [15:0] locked     [];
    logic  [15:0] used_turns [];
    int           usage      [];
    int           link_load  [];
    int           turns_enabled;
    int           turns_forbidden;
    int           rounds;
    int           narrowed;
    int           ports_lost;
    int           minimal_ports;
    int           adaptive_ports;
    bit           sets_strict;

    // Per-destination scratch
    int           level      [];
    int           choice     [];
    int           subtree    [];
    int           children   [];
    int           distance   [];
    int           cost       [];
    bit           via_new    [];
    bit           settled    [];
    int           mark       [];

    function new(lny_fault_map map, int rect_budget);
      this.map = map;
      this.tiles = map.tiles();
      this.rect_budget = rect_budget;
      code = new[tiles * tiles];
      rects = new[tiles * rect_budget];
      rect_count = new[tiles];
      rect_wanted = new[tiles];
      turn_mask = new[tiles];
      allowed = new[tiles];
      needed = new[tiles];
      locked = new[tiles];
      used_turns = new[tiles];
      usage = new[tiles * 16];
      link_load = new[tiles * 4];
      level = new[tiles];
      choice = new[tiles];
      subtree = new[tiles];
      children = new[tiles];
      distance = new[tiles];
      cost = new[tiles];
      via_new = new[tiles];
      settled = new[tiles];
      mark = new[tiles * 10];
      foreach (turn_mask[t]) turn_mask[t] = TurnMaskXy;
      void'($value$plusargs("route_turn_penalty=%d", turn_penalty));
      void'($value$plusargs("route_load_weight=%d", load_weight));
      void'($value$plusargs("route_sets_strict=%d", sets_strict));
    endfunction

    function int xy_of(int here, int dst);
      tile_xy_t here_xy;
      tile_xy_t dst_xy;
      here_xy.x = coord_t'(map.tile_x(here));
      here_xy.y = coord_t'(map.tile_y(here));
      dst_xy.x = coord_t'(map.tile_x(dst));
      dst_xy.y = coord_t'(map.tile_y(dst));
      return int'(xy_port(here_xy, dst_xy));
    endfunction

    function int manhattan(int a, int b);
      int dx = map.tile_x(a) - map.tile_x(b);
      int dy = map.tile_y(a) - map.tile_y(b);
      return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    endfunction

    function string tile_name(int tile);
      return $sformatf("(%0d,%0d)", map.tile_x(tile), map.tile_y(tile));
    endfunction

    function string turn_name(int turn);
      return $sformatf("%s to %s at %s", port_name((turn % 16) / 4), port_name(turn % 4),
                       tile_name(turn / 16));
    endfunction

    function int primary_of(int here, int dst);
      return int'(code[here*tiles+dst] & 8'h07);
    endfunction

    function port_set_t set_of(int here, int dst);
      return port_set_t'(code[here*tiles+dst] >> 3);
    endfunction

    function void set_code(int here, int dst, port_set_t set, int primary);
      code[here*tiles+dst] = (8'(set) << 3) | 8'(primary);
    endfunction

    // Escape sink tree of one destination, grown layer by layer. A tile
    // joins a neighbour of the last layer when the turn from it into the
    // neighbour's primary port is allowed there, preferring its XY port and
    // then the less loaded link. When the growth stops short, the turn that
    // lets the nearest waiting tile join is allowed.
    function bit build_tree(int dst);
      int frontier[$];
      int reached = 1;
      int live = map.live_count();
      if (tiles <= BalanceLimit) return build_tree_weighted(dst);
      for (int t = 0; t < tiles; t++) begin
        level[t] = Unreached;
        choice[t] = -1;
        code[t*tiles+dst] = NoRoute;
      end
      level[dst] = 0;
      set_code(dst, dst, 5'b10000, int'(PORT_L));
      frontier.push_back(dst);
      forever begin
        while (frontier.size() > 0) begin
          int joined[$];
          foreach (frontier[i]) begin
            int next = frontier[i];
            int onward = primary_of(next, dst);
            for (int side = 0; side < 4; side++) begin
              int here;
              int port = side ^ 2;
              if (!map.link_alive(next, side)) continue;
              here = map.neighbour(next, side);
              if (level[here] != Unreached) continue;
              if (next != dst && (side == onward || !allowed[next][4*side+onward])) continue;
              if (choice[here] < 0) joined.push_back(here);
              if (choice[here] < 0 || better_parent(here, dst, port, choice[here]))
                choice[here] = port;
            end
          end
          frontier.delete();
          foreach (joined[i]) begin
            int here = joined[i];
            level[here] = level[map.neighbour(here, choice[here])] + 1;
            set_code(here, dst, 5'(1 << choice[here]), choice[here]);
            choice[here] = -1;
            frontier.push_back(here);
            reached++;
          end
        end
        if (reached == live) return 1;
        begin
          int best_turn = -1;
          int best_here = -1;
          int best_port = -1;
          for (int pass = 0; pass < 2 && best_turn < 0; pass++)
            for (int next = 0; next < tiles; next++) begin
              int onward;
              if (level[next] == Unreached || next == dst) continue;
              onward = primary_of(next, dst);
              for (int side = 0; side < 4; side++) begin
                int here;
                if (!map.link_alive(next, side) || side == onward) continue;
                here = map.neighbour(next, side);
                if (level[here] != Unreached || (pass == 0 && locked[next][4*side+onward])) continue;
                if (better_join(dst, here, side ^ 2, best_here, best_port)) begin
                  best_turn = next * 16 + 4 * side + onward;
                  best_here = here;
                  best_port = side ^ 2;
                end
              end
            end
          if (best_turn < 0) begin
            for (int t = 0; t < tiles; t++)
              if (map.tile_alive(t) && level[t] == Unreached) begin
                error_text = $sformatf("no escape route from %s to %s",
                                       tile_name(t), tile_name(dst));
                break;
              end
            return 0;
          end
          unlock(best_turn);
          level[best_here] = level[best_turn/16] + 1;
          set_code(best_here, dst, 5'(1 << best_port), best_port);
          frontier.push_back(best_here);
          reached++;
        end
      end
    endfunction

    // On smaller meshes the tree grows by cost instead of hops, a link
    // costing more the more escape routes of other destinations it already
    // carries, so detours spread over both sides of a fault
    function int link_cost(int here, int port, int busiest);
      return 16 + (balance_gain * link_load[here*4+port]) / busiest;
    endfunction

    function bit build_tree_weighted(int dst);
      int reached = 0;
      int live = map.live_count();
      int busiest = 1;
      foreach (link_load[i]) if (link_load[i] > busiest) busiest = link_load[i];
      for (int t = 0; t < tiles; t++) begin
        level[t] = Unreached;
        cost[t] = Unreached;
        choice[t] = -1;
        via_new[t] = 0;
        settled[t] = 0;
        code[t*tiles+dst] = NoRoute;
      end
      cost[dst] = 0;
      forever begin
        int next = -1;
        int onward;
        for (int t = 0; t < tiles; t++)
          if (!settled[t] && cost[t] < Unreached && (next < 0 || cost[t] < cost[next])) next = t;
        if (next < 0) begin
          int best_turn = -1;
          int best_cost = Unreached;
          if (reached == live) return 1;
          for (int pass = 0; pass < 2 && best_turn < 0; pass++)
            for (int parent = 0; parent < tiles; parent++) begin
              if (!settled[parent] || parent == dst) continue;
              onward = primary_of(parent, dst);
              for (int side = 0; side < 4; side++) begin
                int here;
                int total;
                if (!map.link_alive(parent, side) || side == onward) continue;
                here = map.neighbour(parent, side);
                if (settled[here] || (pass == 0 && locked[parent][4*side+onward])) continue;
                total = cost[parent] + link_cost(here, side ^ 2, busiest);
                if (total < best_cost) begin
                  best_cost = total;
                  best_turn = parent * 16 + 4 * side + onward;
                end
              end
            end
          if (best_turn < 0) begin
            for (int t = 0; t < tiles; t++)
              if (map.tile_alive(t) && !settled[t]) begin
                error_text = $sformatf("no escape route from %s to %s",
                                       tile_name(t), tile_name(dst));
                break;
              end
            return 0;
          end
          unlock(best_turn);
          begin
            int side = (best_turn % 16) / 4;
            int here = map.neighbour(best_turn / 16, side);
            cost[here] = best_cost;
            choice[here] = side ^ 2;
            via_new[here] = 0;
          end
          continue;
        end
        settled[next] = 1;
        reached++;
        if (next == dst) begin
          level[dst] = 0;
          set_code(dst, dst, 5'b10000, int'(PORT_L));
        end else begin
          int parent = map.neighbour(next, choice[next]);
          if (via_new[next]) offer(parent * 16 + 4 * (choice[next] ^ 2) + primary_of(parent, dst));
          level[next] = level[parent] + 1;
          set_code(next, dst, 5'(1 << choice[next]), choice[next]);
        end
        onward = primary_of(next, dst);
        for (int side = 0; side < 4; side++) begin
          int here;
          int total;
          bit fresh;
          if (!map.link_alive(next, side)) continue;
          here = map.neighbour(next, side);
          if (settled[here] || (next != dst && side == onward)) continue;
          fresh = next != dst && !allowed[next][4*side+onward];
          if (fresh && (turn_penalty == 0 || locked[next][4*side+onward])) continue;
          total = cost[next] + link_cost(here, side ^ 2, busiest) + (fresh ? turn_penalty : 0);
          if (total < cost[here] ||
              (total == cost[here] && better_parent(here, dst, side ^ 2, choice[here]))) begin
            cost[here] = total;
            choice[here] = side ^ 2;
            via_new[here] = fresh;
          end
        end
      end
    endfunction

    // Nearer parent first, then the XY port, then the less loaded link
    function bit better_join(int dst, int here, int port, int best_here, int best_port);
      int next;
      int best_next;
      if (best_here < 0) return 1;
      next = map.neighbour(here, port);
      best_next = map.neighbour(best_here, best_port);
      if (level[next] != level[best_next]) return level[next] < level[best_next];
      if ((port == xy_of(here, dst)) != (best_port == xy_of(best_here, dst)))
        return port == xy_of(here, dst);
      return link_load[here*4+port] < link_load[best_here*4+best_port];
    endfunction

    function bit better_parent(int here, int dst, int port, int current);
      int xy = xy_of(here, dst);
      if ((port == xy) != (current == xy)) return port == xy;
      if (link_load[here*4+port] != link_load[here*4+current])
        return link_load[here*4+port] < link_load[here*4+current];
      return port < current;
    endfunction

    // A turn that a tree needs. A locked turn is taken back only when no
    // other turn lets the tree grow, and its cycle then loses another one.
    function void unlock(int turn);
      allowed[turn/16][turn%16] = 1'b1;
      needed[turn/16][turn%16] = 1'b1;
      locked[turn/16][turn%16] = 1'b0;
      turns_enabled++;
    endfunction

    // A turn that a tree takes to spread its load. Unlike a needed turn it
    // is the first to go when it closes a cycle, and once forbidden it is
    // never offered again.
    function void offer(int turn);
      allowed[turn/16][turn%16] = 1'b1;
      turns_enabled++;
    endfunction

    // Routes of one tree over each link and turn, from its subtree sizes
    function void count_tree(int dst, int sign);
      int queue[$];
      for (int t = 0; t < tiles; t++) begin
        subtree[t] = 1;
        children[t] = 0;
      end
      for (int t = 0; t < tiles; t++)
        if (t != dst && map.tile_alive(t) && code[t*tiles+dst] != NoRoute)
          children[map.neighbour(t, primary_of(t, dst))]++;
      for (int t = 0; t < tiles; t++)
        if (t != dst && map.tile_alive(t) && code[t*tiles+dst] != NoRoute && children[t] == 0)
          queue.push_back(t);
      while (queue.size() > 0) begin
        int here = queue.pop_front();
        int port = primary_of(here, dst);
        int next = map.neighbour(here, port);
        link_load[here*4+port] += sign * subtree[here];
        if (next == dst) continue;
        usage[next*16+4*(port^2)+primary_of(next, dst)] += sign * subtree[here];
        subtree[next] += subtree[here];
        children[next]--;
        if (children[next] == 0) queue.push_back(next);
      end
    endfunction

    function bit tree_uses(int dst, int turn);
      int next = turn / 16;
      int side = (turn % 16) / 4;
      int here = map.neighbour(next, side);
      if (here < 0 || !map.tile_alive(here) || !map.tile_alive(next) || next == dst) return 0;
      return primary_of(next, dst) == turn % 4 && code[here*tiles+dst] != NoRoute &&
             primary_of(here, dst) == (side ^ 2);
    endfunction

    // Channel graph of a turn set: finds one cycle, or none. Channels that
    // lead to no cycle are pruned from the end, so a walk over what is left
    // must come back on itself.
    function bit find_cycle(ref logic [15:0] turns[], output int cycle[$]);
      int out_degree[] = new[tiles * 4];
      int queue[$];
      int on_walk[int];
      int walk[$];
      int channel;
      cycle.delete();
      for (int here = 0; here < tiles; here++) begin
        for (int output_port = 0; output_port < 4; output_port++) begin
          int next;
          if (!map.link_alive(here, output_port)) continue;
          next = map.neighbour(here, output_port);
          for (int onward = 0; onward < 4; onward++)
            if (onward != (output_port ^ 2) && map.link_alive(next, onward) &&
                turns[next][4*(output_port^2)+onward])
              out_degree[here*4+output_port]++;
          if (out_degree[here*4+output_port] == 0) queue.push_back(here * 4 + output_port);
        end
      end
      while (queue.size() > 0) begin
        int dead_end = queue.pop_front();
        int here = dead_end / 4;
        int output_port = dead_end % 4;
        for (int input_port = 0; input_port < 4; input_port++) begin
          int previous;
          if (input_port == output_port || !map.link_alive(here, input_port) ||
              !turns[here][4*input_port+output_port])
            continue;
          previous = map.neighbour(here, input_port) * 4 + (input_port ^ 2);
          out_degree[previous]--;
          if (out_degree[previous] == 0) queue.push_back(previous);
        end
      end
      channel = -1;
      for (int c = 0; c < tiles * 4 && channel < 0; c++) if (out_degree[c] > 0) channel = c;
      if (channel < 0) return 0;
      while (!on_walk.exists(channel)) begin
        int next = map.neighbour(channel / 4, channel % 4);
        int input_port = (channel % 4) ^ 2;
        on_walk[channel] = walk.size();
        walk.push_back(channel);
        for (int onward = 0; onward < 4; onward++) begin
          if (onward != input_port && map.link_alive(next, onward) &&
              turns[next][4*input_port+onward] && out_degree[next*4+onward] > 0) begin
            channel = next * 4 + onward;
            break;
          end
        end
      end
      for (int i = on_walk[channel]; i < walk.size(); i++) begin
        int following = (i + 1 < walk.size()) ? walk[i+1] : channel;
        int next = following / 4;
        cycle.push_back(next * 16 + 4 * ((walk[i] % 4) ^ 2) + following % 4);
      end
      return 1;
    endfunction

    // Escape route lengths to one destination, into level
    function void tree_levels(int dst);
      for (int t = 0; t < tiles; t++) level[t] = -1;
      level[dst] = 0;
      for (int t = 0; t < tiles; t++) begin
        int path[$];
        int here = t;
        if (!map.tile_alive(t)) continue;
        while (level[here] < 0) begin
          path.push_back(here);
          here = map.neighbour(here, primary_of(here, dst));
        end
        while (path.size() > 0) begin
          int last = path.pop_back();
          level[last] = level[here] + 1;
          here = last;
        end
      end
    endfunction

    function int tree_length(int dst);
      int total = 0;
      tree_levels(dst);
      for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) total += level[t];
      return total;
    endfunction

    // How much longer the routes get without one turn, found by building
    // the trees that take it again and putting everything back. A route
    // that needs a newly allowed turn counts as much as 100 hops, one that
    // finds no way at all as a million.
    function longint forbid_cost(int turn);
      byte unsigned saved_code[] = code;
      logic  [15:0] saved_allowed[] = allowed;
      logic  [15:0] saved_needed[] = needed;
      logic  [15:0] saved_locked[] = locked;
      int           saved_usage[] = usage;
      int           saved_load[] = link_load;
      int           saved_enabled = turns_enabled;
      longint       cost = 0;
      allowed[turn/16][turn%16] = 1'b0;
      locked[turn/16][turn%16] = 1'b1;
      for (int dst = 0; dst < tiles; dst++) begin
        int length;
        int enabled;
        if (!map.tile_alive(dst) || !tree_uses(dst, turn)) continue;
        length = tree_length(dst);
        enabled = turns_enabled;
        count_tree(dst, -1);
        if (!build_tree(dst)) begin
          cost += 1000000;
          break;
        end
        cost += longint'(tree_length(dst) - length) + 100 * longint'(turns_enabled - enabled);
        count_tree(dst, 1);
      end
      if (cost < 1000000) begin
        int busiest = 0;
        foreach (link_load[i]) if (link_load[i] > busiest) busiest = link_load[i];
        cost += longint'(load_weight) * longint'(busiest);
      end
      code = saved_code;
      allowed = saved_allowed;
      needed = saved_needed;
      locked = saved_locked;
      usage = saved_usage;
      link_load = saved_load;
      turns_enabled = saved_enabled;
      return cost;
    endfunction

    // Every cycle of the allowed turns loses the turn of the fewest routes,
    // preferring turns that no detour asked for
    function void break_cycles(ref int forbidden[$]);
      int cycle[$];
      forbidden.delete();
      while (find_cycle(allowed, cycle)) begin
        int     best = -1;
        longint best_cost = 0;
        for (int pass = 0; pass < 2 && best < 0; pass++)
          foreach (cycle[i]) begin
            int     turn = cycle[i];
            longint cost;
            if (pass == 0 && needed[turn/16][turn%16]) continue;
            cost = (tiles <= ExactLimit) ? forbid_cost(turn) : longint'(usage[turn]);
            if (best < 0 || cost < best_cost) begin
              best = turn;
              best_cost = cost;
            end
          end
        allowed[best/16][best%16] = 1'b0;
        needed[best/16][best%16] = 1'b0;
        locked[best/16][best%16] = 1'b1;
        turns_forbidden++;
        forbidden.push_back(best);
      end
    endfunction

    // Detours around one dead tile. Packets pass it on the diagonal tiles:
    // the four corners of a ring, clockwise and counterclockwise. We close
    // the ring at one corner by forbidding its XY turn and allow the turns
    // from Y to X at the other three, which carries every pair of tiles
    // around the dead one. The closed corner is the one whose XY turn the
    // fewest XY routes take.
    function void seed_corners();
      // Corners TL, TR, BR, BL: offsets, the XY turn and the Y-to-X turn
      int dx[4] = '{-1, 1, 1, -1};
      int dy[4] = '{-1, -1, 1, 1};
      int xy_turn[4] = '{6, 14, 12, 4};
      int yx_turn[4] = '{9, 11, 3, 1};
      for (int dead = 0; dead < tiles; dead++) begin
        int corner[4];
        int closed = -1;
        int fewest = 0;
        bit ring = 1;
        if (map.tile_alive(dead)) continue;
        for (int k = 0; k < 4; k++) begin
          int x = map.tile_x(dead) + dx[k];
          int y = map.tile_y(dead) + dy[k];
          corner[k] = map.in_mesh(x, y) ? map.tile_index(x, y) : -1;
          if (corner[k] < 0 || !map.tile_alive(corner[k])) ring = 0;
        end
        for (int k = 0; k < 4 && ring; k++) begin
          int x = map.tile_x(corner[k]);
          int y = map.tile_y(corner[k]);
          int sources = (dx[k] < 0) ? map.cols - 1 - x : x;
          int targets = (dy[k] < 0) ? map.rows - 1 - y : y;
          if (!map.link_alive(corner[k], (dx[k] < 0) ? 1 : 3) ||
              !map.link_alive(corner[k], (dy[k] < 0) ? 2 : 0))
            ring = 0;
          if (closed < 0 || sources * targets < fewest) begin
            closed = k;
            fewest = sources * targets;
          end
        end
        if (!ring) closed = -1;
        else if (closed_corner >= 0) closed = closed_corner;
        for (int k = 0; k < 4; k++) begin
          if (corner[k] < 0 || !map.tile_alive(corner[k])) continue;
          if (k == closed) begin
            allowed[corner[k]][xy_turn[k]] = 1'b0;
            locked[corner[k]][xy_turn[k]] = 1'b1;
            locked[corner[k]][yx_turn[k]] = 1'b1;
            turns_forbidden++;
          end else if (!locked[corner[k]][yx_turn[k]] && !allowed[corner[k]][yx_turn[k]]) begin
            allowed[corner[k]][yx_turn[k]] = 1'b1;
            needed[corner[k]][yx_turn[k]] = 1'b1;
            turns_enabled++;
          end
        end
      end
    endfunction

    // Escape routes for the map, from XY's turn set
    function bit route_escape();
      int passes = 0;
      int trees = 0;
      int pending[$];
      bit built[] = new[tiles];
      for (int t = 0; t < tiles; t++) begin
        allowed[t] = StraightOrTurn & ~TurnMaskXy;
        needed[t] = '0;
        locked[t] = '0;
      end
      foreach (usage[i]) usage[i] = 0;
      foreach (link_load[i]) link_load[i] = 0;
      turns_enabled = 0;
      turns_forbidden = 0;
      seed_corners();
      for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) pending.push_back(t);
      for (rounds = 1; rounds <= MaxRounds; rounds++) begin
        int forbidden[$];
        foreach (pending[i]) begin
          int dst = pending[i];
          trees++;
          if (trees > MaxTrees * map.live_count()) begin
            error_text = $sformatf("escape turns still change after %0d trees in %0d rounds", trees,
                                   rounds);
            return 0;
          end
          if (built[dst]) count_tree(dst, -1);
          if (!build_tree(dst)) return 0;
          count_tree(dst, 1);
          built[dst] = 1;
        end
        break_cycles(forbidden);
        pending.delete();
        if (forbidden.size() == 0) begin
          if (tiles > BalanceLimit || passes >= BalancePasses) break;
          passes++;
          for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) pending.push_back(t);
          continue;
        end
        for (int dst = 0; dst < tiles; dst++) begin
          if (!map.tile_alive(dst)) continue;
          foreach (forbidden[i])
            if (tree_uses(dst, forbidden[i])) begin
              pending.push_back(dst);
              break;
            end
        end
      end
      if (rounds > MaxRounds) begin
        error_text = $sformatf("escape turns still change after %0d rounds", MaxRounds);
        return 0;
      end
      for (int t = 0; t < tiles; t++) turn_mask[t] = StraightOrTurn & ~allowed[t];
      return 1;
    endfunction

    // Fallback when the XY-based turns do not settle: up*/down* over a
    // breadth-first order from the centre. A tile with a path of down hops
    // to the destination takes it, any other goes up to the neighbour with
    // the shortest escape route, and every turn from a down hop to an up
    // hop is forbidden.
    int key[];

    function void route_updown();
      int root = -1;
      int queue[$];
      int sorted[$];
      key = new[tiles];
      for (int t = 0; t < tiles; t++) level[t] = Unreached;
      for (int t = 0; t < tiles; t++)
        if (map.tile_alive(t) && (root < 0 || manhattan(t, map.tile_index(map.cols / 2, map.rows / 2)) <
                                               manhattan(root, map.tile_index(map.cols / 2, map.rows / 2))))
          root = t;
      level[root] = 0;
      queue.push_back(root);
      while (queue.size() > 0) begin
        int here = queue.pop_front();
        sorted.push_back(here);
        for (int port = 0; port < 4; port++)
          if (map.link_alive(here, port) && level[map.neighbour(here, port)] == Unreached) begin
            level[map.neighbour(here, port)] = level[here] + 1;
            queue.push_back(map.neighbour(here, port));
          end
      end
      for (int t = 0; t < tiles; t++) key[t] = level[t] * tiles + t;
      sorted.sort() with (key[item]);
      for (int dst = 0; dst < tiles; dst++) if (map.tile_alive(dst)) route_down_up(dst, sorted);
      for (int here = 0; here < tiles; here++) begin
        allowed[here] = StraightOrTurn;
        for (int input_port = 0; input_port < 4; input_port++) begin
          int from = map.neighbour(here, input_port);
          if (from < 0 || key[from] > key[here]) continue;
          for (int output_port = 0; output_port < 4; output_port++) begin
            int to = map.neighbour(here, output_port);
            if (to >= 0 && key[to] < key[here] && output_port != input_port)
              allowed[here][4*input_port+output_port] = 1'b0;
          end
        end
        turn_mask[here] = StraightOrTurn & ~allowed[here];
      end
      turns_enabled = 0;
      turns_forbidden = 0;
      rounds = 0;
      for (int here = 0; here < tiles; here++)
        for (int turn = 0; turn < 16; turn++) begin
          if (!StraightOrTurn[turn] || !map.tile_alive(here)) continue;
          if (allowed[here][turn] && TurnMaskXy[turn]) turns_enabled++;
          if (!allowed[here][turn] && !TurnMaskXy[turn]) turns_forbidden++;
        end
      updown = 1;
    endfunction

    function void route_down_up(int dst, ref int sorted[$]);
      int queue[$];
      foreach (distance[t]) distance[t] = Unreached;
      distance[dst] = 0;
      queue.push_back(dst);
      while (queue.size() > 0) begin
        int here = queue.pop_front();
        for (int port = 0; port < 4; port++) begin
          int previous = map.neighbour(here, port);
          if (map.link_alive(here, port) && key[previous] < key[here] &&
              distance[previous] == Unreached) begin
            distance[previous] = distance[here] + 1;
            queue.push_back(previous);
          end
        end
      end
      foreach (sorted[i]) begin
        int here = sorted[i];
        int best_port = -1;
        int best_length = Unreached;
        if (here == dst) begin
          set_code(dst, dst, 5'b10000, int'(PORT_L));
          cost[dst] = 0;
          continue;
        end
        for (int port = 0; port < 4; port++) begin
          int next;
          int length;
          if (!map.link_alive(here, port)) continue;
          next = map.neighbour(here, port);
          if (distance[here] != Unreached) begin
            if (key[next] < key[here] || distance[next] != distance[here] - 1) continue;
            length = distance[next];
          end else begin
            if (key[next] > key[here]) continue;
            length = cost[next];
          end
          if (length < best_length || (length == best_length && port == xy_of(here, dst))) begin
            best_length = length;
            best_port = port;
          end
        end
        set_code(here, dst, 5'(1 << best_port), best_port);
        cost[here] = best_length + 1;
      end
    endfunction

    // Port sets: the live ports on minimal paths of the live mesh. A port is
    // left out when its next router's primary points straight back, because
    // an adaptive packet arriving there could only fall back by a U-turn.
    // The primary joins the set only where no other port is left. Where
    // that primary is longer than the shortest path the router is closed to
    // adaptive packets for the destination, since one could otherwise loop,
    // and the ports into it are dropped from the sets around it. With
    // sets_strict, a port into a router whose escape route is longer than
    // its shortest live path is left out too and the primary always joins,
    // as the first builder did.
    function void make_sets(bit with_adaptive);
      bit closed[] = new[tiles];
      minimal_ports = 0;
      for (int dst = 0; dst < tiles; dst++) begin
        int queue[$];
        if (!map.tile_alive(dst)) continue;
        foreach (distance[t]) distance[t] = Unreached;
        distance[dst] = 0;
        queue.push_back(dst);
        while (queue.size() > 0) begin
          int here = queue.pop_front();
          for (int port = 0; port < 4; port++) begin
            int next = map.neighbour(here, port);
            if (map.link_alive(here, port) && distance[next] == Unreached) begin
              distance[next] = distance[here] + 1;
              queue.push_back(next);
            end
          end
        end
        tree_levels(dst);
        foreach (closed[t]) closed[t] = 0;
        for (bit again = 1; again;) begin
          again = 0;
          for (int here = 0; here < tiles; here++) begin
            int        primary;
            port_set_t set;
            if (!map.tile_alive(here) || here == dst || closed[here]) continue;
            primary = primary_of(here, dst);
            set = '0;
            for (int port = 0; port < 4; port++) begin
              int next = map.neighbour(here, port);
              if (!map.link_alive(here, port) || distance[next] != distance[here] - 1) continue;
              if (!with_adaptive || closed[next] ||
                  (next != dst && primary_of(next, dst) == (port ^ 2)))
                continue;
              if (sets_strict && level[next] != distance[next]) continue;
              set[port] = 1'b1;
            end
            if (set == '0 && !sets_strict && level[here] != distance[here]) begin
              closed[here] = 1;
              again = 1;
            end
            if (sets_strict || set == '0) set[primary] = 1'b1;
            set_code(here, dst, set, primary);
          end
        end
        for (int here = 0; here < tiles; here++) begin
          if (!map.tile_alive(here) || here == dst) continue;
          for (int port = 0; port < 4; port++) begin
            int next = map.neighbour(here, port);
            if (map.link_alive(here, port) && distance[next] == distance[here] - 1)
              minimal_ports++;
          end
        end
      end
    endfunction

    function bit is_default(int here, int dst);
      int xy = xy_of(here, dst);
      return code[here*tiles+dst] == (8'(1 << xy) << 3 | 8'(xy));
    endfunction

    // Greedy rectangle cover of the cells that XY gets wrong. Dead tiles and
    // cells won by an earlier rectangle are free to cover.
    function int compress(int here, bit store);
      bit covered[] = new[tiles];
      int count = 0;
      for (int start = 0; start < tiles; start++) begin
        rect_t        best;
        int           best_gain = -1;
        byte unsigned want;
        if (!map.tile_alive(start) || covered[start] || is_default(here, start)) continue;
        want = code[here*tiles+start];
        for (int order = 0; order < 2; order++) begin
          int x_lo = map.tile_x(start);
          int x_hi = x_lo;
          int y_lo = map.tile_y(start);
          int y_hi = y_lo;
          bit grown = 1;
          int gain = 0;
          while (grown) begin
            grown = 0;
            for (int step = 0; step < 4; step++) begin
              int side = (order == 0) ? step : (step + 2) % 4;
              int sx_lo;
              int sx_hi;
              int sy_lo;
              int sy_hi;
              bit fits = 1;
              case (side)
                0: begin
                  sx_lo = x_hi + 1;
                  sx_hi = x_hi + 1;
                  sy_lo = y_lo;
                  sy_hi = y_hi;
                end
                1: begin
                  sx_lo = x_lo - 1;
                  sx_hi = x_lo - 1;
                  sy_lo = y_lo;
                  sy_hi = y_hi;
                end
                2: begin
                  sx_lo = x_lo;
                  sx_hi = x_hi;
                  sy_lo = y_hi + 1;
                  sy_hi = y_hi + 1;
                end
                default: begin
                  sx_lo = x_lo;
                  sx_hi = x_hi;
                  sy_lo = y_lo - 1;
                  sy_hi = y_lo - 1;
                end
              endcase
              if (!map.in_mesh(sx_lo, sy_lo) || !map.in_mesh(sx_hi, sy_hi)) continue;
              for (int y = sy_lo; y <= sy_hi && fits; y++)
                for (int x = sx_lo; x <= sx_hi && fits; x++) begin
                  int spot = map.tile_index(x, y);
                  if (map.tile_alive(spot) && !covered[spot] && code[here*tiles+spot] != want)
                    fits = 0;
                end
              if (fits) begin
                x_lo = (sx_lo < x_lo) ? sx_lo : x_lo;
                x_hi = (sx_hi > x_hi) ? sx_hi : x_hi;
                y_lo = (sy_lo < y_lo) ? sy_lo : y_lo;
                y_hi = (sy_hi > y_hi) ? sy_hi : y_hi;
                grown = 1;
              end
            end
          end
          for (int y = y_lo; y <= y_hi; y++)
            for (int x = x_lo; x <= x_hi; x++) begin
              int spot = map.tile_index(x, y);
              if (map.tile_alive(spot) && !covered[spot] && !is_default(here, spot)) gain++;
            end
          if (gain > best_gain) begin
            best_gain = gain;
            best.x_lo = x_lo;
            best.x_hi = x_hi;
            best.y_lo = y_lo;
            best.y_hi = y_hi;
          end
        end
        best.port_set = port_set_t'(want >> 3);
        best.primary = port_e'(want & 8'h07);
        if (store && count < rect_budget) rects[here*rect_budget+count] = best;
        count++;
        for (int y = best.y_lo; y <= best.y_hi; y++)
          for (int x = best.x_lo; x <= best.x_hi; x++) covered[map.tile_index(x, y)] = 1;
      end
      return count;
    endfunction

    function int port_count(port_set_t set);
      int count = 0;
      for (int port = 0; port < 5; port++) count += set[port];
      return count;
    endfunction

    // Merges rectangles of one router until its table fits, by narrowing
    // port sets one destination at a time. A destination may take the
    // common part of its set and a neighbouring destination's set when both
    // have the same primary, or its primary alone. Each step takes the
    // change that saves the most rectangles for the fewest ports. Returns
    // the ports given up.
    function int merge_sets(int here, ref int count);
      int dx[4] = '{1, -1, 0, 0};
      int dy[4] = '{0, 0, 1, -1};
      int lost = 0;
      while (count > rect_budget) begin
        int        best_dst = -1;
        port_set_t best_set;
        int        best_count = 0;
        int        best_loss = 0;
        for (int dst = 0; dst < tiles; dst++) begin
          int        primary;
          port_set_t set;
          port_set_t options[$];
          if (!map.tile_alive(dst) || dst == here) continue;
          primary = primary_of(here, dst);
          set = set_of(here, dst);
          if (port_count(set) < 2) continue;
          options.push_back(port_set_t'(1 << primary));
          for (int k = 0; k < 4; k++) begin
            int x = map.tile_x(dst) + dx[k];
            int y = map.tile_y(dst) + dy[k];
            int other;
            if (!map.in_mesh(x, y)) continue;
            other = map.tile_index(x, y);
            if (!map.tile_alive(other) || other == here || primary_of(here, other) != primary)
              continue;
            if ((set & set_of(here, other)) != set) options.push_back(set & set_of(here, other));
          end
          foreach (options[i]) begin
            int trial;
            int loss = port_count(set) - port_count(options[i]);
            set_code(here, dst, options[i], primary);
            trial = compress(here, 0);
            set_code(here, dst, set, primary);
            if (best_dst < 0 || trial < best_count ||
                (trial == best_count && loss < best_loss)) begin
              best_dst = dst;
              best_set = options[i];
              best_count = trial;
              best_loss = loss;
            end
          end
        end
        if (best_dst < 0) break;
        set_code(here, best_dst, best_set, primary_of(here, best_dst));
        lost += best_loss;
        count = best_count;
      end
      return lost;
    endfunction

    // A router whose table does not fit is named with its excess. With
    // narrow set its port sets are narrowed until the rectangles merge into
    // the budget, and the run says how many ports that cost; without, the
    // build fails.
    function bit fit_tables();
      narrowed = 0;
      ports_lost = 0;
      for (int here = 0; here < tiles; here++) begin
        int count = 0;
        if (map.tile_alive(here)) count = compress(here, 0);
        rect_wanted[here] = count;
        if (count > rect_budget) begin
          int lost;
          if (!narrow) begin
            error_text = $sformatf("router %s needs %0d rectangles, %0d over the budget of %0d",
                                   tile_name(here), count, count - rect_budget, rect_budget);
            return 0;
          end
          lost = merge_sets(here, count);
          if (!quiet_log)
            $display("route model: router %s needs %0d rectangles, %0d over the budget of %0d, so %0d adaptive ports are taken out of its sets to merge them into %0d",
                     tile_name(here), rect_wanted[here], rect_wanted[here] - rect_budget,
                     rect_budget, lost, count);
          narrowed++;
          ports_lost += lost;
          if (count > rect_budget) begin
            error_text = $sformatf("router %s needs %0d rectangles with primary ports alone, %0d over the budget of %0d",
                                   tile_name(here), count, count - rect_budget, rect_budget);
            return 0;
          end
        end
        rect_count[here] = map.tile_alive(here) ? compress(here, 1) : 0;
      end
      return 1;
    endfunction

    // Tables for the fault map: escape trees, port sets, rectangles and the
    // self-check. A fault-free mesh comes out as plain XY with the reset
    // turn mask.
    function bit build(bit with_adaptive);
      adaptive = with_adaptive;
      xy_mode = (map.fault_count() == 0);
      begin
        int queue[$];
        int seen = 0;
        foreach (distance[t]) distance[t] = Unreached;
        for (int t = 0; t < tiles && queue.size() == 0; t++)
          if (map.tile_alive(t)) begin
            distance[t] = 0;
            queue.push_back(t);
          end
        while (queue.size() > 0) begin
          int here = queue.pop_front();
          seen++;
          for (int port = 0; port < 4; port++)
            if (map.link_alive(here, port) && distance[map.neighbour(here, port)] == Unreached) begin
              distance[map.neighbour(here, port)] = 0;
              queue.push_back(map.neighbour(here, port));
            end
        end
        for (int t = 0; t < tiles && seen < map.live_count(); t++)
          if (map.tile_alive(t) && distance[t] == Unreached) begin
            error_text = $sformatf("tile %s is cut off from the rest of the mesh", tile_name(t));
            return 0;
          end
      end
      // Smaller meshes try each way of closing the rings and both tree
      // costs, and keep the fitting tables with the least loaded busiest link
      if (tiles <= BalanceLimit && closed_corner < 0) begin
        int best_corner = -1;
        int full_gain = balance_gain;
        int best_gain = balance_gain;
        int best_load = Unreached;
        bit log_setting = quiet_log;
        quiet_log = 1;
        for (int corner = -1; corner < 4; corner++) begin
          for (int half = 0; half < 2; half++) begin
            int unused;
            int load;
            closed_corner = corner;
            balance_gain = half ? 0 : full_gain;
            if (!route_escape()) continue;
            make_sets(with_adaptive);
            if (!fit_tables()) continue;
            load = escape_load(unused);
            if (load < best_load) begin
              best_load = load;
              best_corner = corner;
              best_gain = balance_gain;
            end
          end
        end
        quiet_log = log_setting;
        closed_corner = best_corner;
        balance_gain = best_gain;
      end
      updown = 0;
      if (!route_escape()) begin
        $display("route model: %s, so the escape routes fall back to up*/down*", error_text);
        route_updown();
      end
      make_sets(with_adaptive);
      if (!fit_tables()) return 0;
      return check_routes();
    endfunction

    // Route as the hardware computes it from the tables of a tile
    function route_t lookup(int owner, int dst);
      route_t route;
      int x = map.tile_x(dst);
      int y = map.tile_y(dst);
      for (int i = 0; i < rect_count[owner]; i++) begin
        rect_t rect = rects[owner*rect_budget+i];
        if (x >= rect.x_lo && x <= rect.x_hi && y >= rect.y_lo && y <= rect.y_hi) begin
          route.port_set = rect.port_set;
          route.primary = rect.primary;
          return route;
        end
      end
      route.primary = port_e'(xy_of(owner, dst));
      route.port_set = '0;
      route.port_set[route.primary] = 1'b1;
      return route;
    endfunction

    // Self-check. The rectangles must give back every wanted entry, and
    // every path that the switch may take from every live source reaches
    // its destination: an adaptive packet on any live port of its set but
    // the one it came in on, an escape packet on its primary, never by a
    // U-turn or a forbidden turn, and never through a state it left. The
    // escape turns taken must leave the channel graph acyclic.
    function bit check_routes();
      for (int here = 0; here < tiles; here++) begin
        if (!map.tile_alive(here)) continue;
        for (int dst = 0; dst < tiles; dst++) begin
          route_t route;
          if (!map.tile_alive(dst)) continue;
          route = lookup(here, dst);
          if (route.port_set != set_of(here, dst) || int'(route.primary) != primary_of(here, dst))
          begin
            error_text = $sformatf("table of %s gives %b %s for %s, %b %s wanted", tile_name(here),
                                   route.port_set, port_name(int'(route.primary)), tile_name(dst),
                                   set_of(here, dst), port_name(primary_of(here, dst)));
            return 0;
          end
        end
      end
      foreach (used_turns[t]) used_turns[t] = '0;
      for (int dst = 0; dst < tiles; dst++) begin
        if (!map.tile_alive(dst)) continue;
        for (int src = 0; src < tiles; src++) begin
          if (!map.tile_alive(src)) continue;
          if (!walk(src * 10 + int'(PORT_L) * 2, dst)) return 0;
          if (!walk(src * 10 + int'(PORT_L) * 2 + 1, dst)) return 0;
        end
      end
      begin
        int cycle[$];
        if (find_cycle(used_turns, cycle)) begin
          error_text = $sformatf("escape channels have a dependency cycle through %s",
                                 turn_name(cycle[0]));
          return 0;
        end
      end
      return 1;
    endfunction

    // A state is (tile * 5 + input port) * 2 + escape. Its successors go
    // to successor[0 +: count], the escape hop first.
    int successor[5];
    int successor_count;

    function bit step_ok(int state, int dst);
      int        here = state / 10;
      int        input_port = (state % 10) / 2;
      bit        escape = state[0];
      int        primary = primary_of(here, dst);
      port_set_t masked = set_of(here, dst);
      successor_count = 0;
      if (here == dst) begin
        if (primary != int'(PORT_L) || masked != 5'b10000) begin
          error_text = $sformatf("delivery wrong at %s", tile_name(here));
          return 0;
        end
        return 1;
      end
      for (int port = 0; port < 4; port++) if (!map.link_alive(here, port)) masked[port] = 1'b0;
      if (input_port < 4) masked[input_port] = 1'b0;
      if (primary > 3 || !map.link_alive(here, primary)) begin
        error_text = $sformatf("primary %s dead at %s for %s", port_name(primary),
                               tile_name(here), tile_name(dst));
        return 0;
      end
      if (input_port < 4 && primary == input_port) begin
        error_text = $sformatf("%s packet for %s arriving at %s on %s has only a U-turn to escape",
                               escape ? "an escape" : "an adaptive", tile_name(dst),
                               tile_name(here), port_name(input_port));
        return 0;
      end
      if (escape && input_port < 4) begin
        if (turn_mask[here][4*input_port+primary]) begin
          error_text = $sformatf("escape turn %s to %s refused at %s", port_name(input_port),
                                 port_name(primary), tile_name(here));
          return 0;
        end
        used_turns[here][4*input_port+primary] = 1'b1;
      end
      successor[successor_count++] = (map.neighbour(here, primary) * 5 + (primary ^ 2)) * 2 + 1;
      if (!escape)
        for (int port = 0; port < 4; port++)
          if (masked[port])
            successor[successor_count++] = (map.neighbour(here, port) * 5 + (port ^ 2)) * 2;
      return 1;
    endfunction

    // Depth-first over states with an explicit stack of states and their
    // untried successors; meeting a state still on the stack is a loop
    int stack_state[];
    int stack_left [];
    int stack_pending[];

    function bit walk(int start, int dst);
      int depth = 0;
      if (mark[start] > 2 * dst) return 1;
      if (stack_state.size() != tiles * 10) begin
        stack_state = new[tiles * 10];
        stack_left = new[tiles * 10];
        stack_pending = new[tiles * 50];
      end
      if (!step_ok(start, dst)) return 0;
      mark[start] = 2 * dst + 1;
      stack_state[0] = start;
      stack_left[0] = successor_count;
      for (int i = 0; i < successor_count; i++) stack_pending[i] = successor[i];
      depth = 1;
      while (depth > 0) begin
        int top = depth - 1;
        int state;
        if (stack_left[top] == 0) begin
          mark[stack_state[top]] = 2 * dst + 2;
          depth--;
          continue;
        end
        stack_left[top]--;
        state = stack_pending[top*5+stack_left[top]];
        if (mark[state] == 2 * dst + 1) begin
          error_text = $sformatf("routes to %s can loop at %s", tile_name(dst),
                                 tile_name(state / 10));
          return 0;
        end
        if (mark[state] == 2 * dst + 2) continue;
        if (!step_ok(state, dst)) return 0;
        mark[state] = 2 * dst + 1;
        stack_state[depth] = state;
        stack_left[depth] = successor_count;
        for (int i = 0; i < successor_count; i++) stack_pending[depth*5+i] = successor[i];
        depth++;
      end
      return 1;
    endfunction

    // Old and new escape turns together, for a commit: both epochs share
    // the escape VCs during the drain, so a cycle in their union needs a
    // quiet commit
    function bit union_cyclic(lny_route_model other, output string where);
      logic [15:0] both[] = new[tiles];
      int          cycle[$];
      foreach (both[t]) both[t] = used_turns[t] | other.used_turns[t];
      where = "";
      if (!find_cycle(both, cycle)) return 0;
      foreach (cycle[i]) where = {where, (i > 0) ? ", " : "", turn_name(cycle[i])};
      return 1;
    endfunction

    // Tiles that a packet from src to dst may cross, adaptive hops included.
    // A state is tile * 16 + input port * 2 + escape.
    function void reach(int src, int dst, ref bit seen[int]);
      int queue[$];
      bit visited[int];
      queue.push_back(src * 16 + int'(PORT_L) * 2);
      while (queue.size() > 0) begin
        int state = queue.pop_front();
        int here = state / 16;
        int input_port = (state % 16) / 2;
        bit escape = state[0];
        route_t route;
        logic [4:0] masked;
        if (visited.exists(state)) continue;
        visited[state] = 1;
        seen[here] = 1;
        if (here == dst) continue;
        route = lookup(here, dst);
        masked = route.port_set;
        for (int port = 0; port < 4; port++) if (!map.link_alive(here, port)) masked[port] = 1'b0;
        if (input_port < 4) masked[input_port] = 1'b0;
        if (route.primary < 4 && map.link_alive(here, route.primary))
          queue.push_back(map.neighbour(here, route.primary) * 16 + (route.primary ^ 2) * 2 + 1);
        if (!escape) begin
          for (int port = 0; port < 4; port++)
            if (masked[port]) queue.push_back(map.neighbour(here, port) * 16 + (port ^ 2) * 2);
        end
      end
    endfunction

    // Escape route length
    function int hops(int src, int dst);
      int here = src;
      int count = 0;
      while (here != dst && count <= tiles) begin
        here = map.neighbour(here, primary_of(here, dst));
        count++;
        if (here < 0) return Unreached;
      end
      return count;
    endfunction

    // Largest number of escape routes over one directed link, one route
    // for every pair of live tiles
    function int escape_load(output int busiest);
      int largest = 0;
      busiest = -1;
      foreach (link_load[i]) link_load[i] = 0;
      foreach (usage[i]) usage[i] = 0;
      for (int dst = 0; dst < tiles; dst++) if (map.tile_alive(dst)) count_tree(dst, 1);
      foreach (link_load[i])
        if (link_load[i] > largest) begin
          largest = link_load[i];
          busiest = i;
        end
      return largest;
    endfunction

    // Escape routes over every link, one row of the mesh a line: each tile
    // gives its N, E, S and W outbound loads
    function void print_loads();
      int unused;
      void'(escape_load(unused));
      for (int y = 0; y < map.rows; y++) begin
        string line = "";
        for (int x = 0; x < map.cols; x++) begin
          int t = map.tile_index(x, y);
          if (!map.tile_alive(t)) line = {line, "    ---- dead ---- "};
          else line = {line, $sformatf(" %4d%4d%4d%4d ", link_load[t*4], link_load[t*4+1],
                                       link_load[t*4+2], link_load[t*4+3])};
        end
        $display("route loads: row %0d:%s", y, line);
      end
    endfunction

    // Register words of one table entry
    function logic [31:0] entry_word(int owner, int entry, int word);
      rect_t rect = rects[owner*rect_budget+entry];
      if (word == 0) return {8'(rect.y_hi), 8'(rect.y_lo), 8'(rect.x_hi), 8'(rect.x_lo)};
      return {1'b1, 20'd0, 3'(rect.primary), 3'd0, rect.port_set};
    endfunction

    function void report();
      string method = "XY-based";
      int total = 0;
      int largest = 0;
      int wanted = 0;
      int changed = 0;
      int busiest;
      int load = escape_load(busiest);
      foreach (rect_count[t]) begin
        total += rect_count[t];
        if (rect_count[t] > largest) largest = rect_count[t];
        if (rect_wanted[t] > wanted) wanted = rect_wanted[t];
      end
      if (updown) method = "up*/down* fallback";
      adaptive_ports = 0;
      for (int here = 0; here < tiles; here++)
        for (int dst = 0; dst < tiles; dst++)
          if (here != dst && map.tile_alive(here) && map.tile_alive(dst))
            adaptive_ports += port_count(set_of(here, dst));
      foreach (turn_mask[t]) if (map.tile_alive(t) && turn_mask[t] != TurnMaskXy) changed++;
      $display("route model: %0dx%0d, %0d faults, %s, adaptive %0d, %0d turns allowed and %0d forbidden against XY in %0d rounds, %0d turn masks changed, rectangles %0d total, %0d largest of %0d (%0d wanted, %0d routers narrowed by %0d ports), sets of %0d ports for %0d minimal ones, busiest escape link %s %s with %0d routes",
               map.rows, map.cols, map.fault_count(), method,
               adaptive, turns_enabled, turns_forbidden,
               rounds, changed, total, largest, rect_budget, wanted, narrowed, ports_lost,
               adaptive_ports, minimal_ports,
               busiest >= 0 ? tile_name(busiest / 4) : "-",
               busiest >= 0 ? port_name(busiest % 4) : "-", load);
    endfunction

    // One table file per live router, as doc/tap.rst describes: the
    // router's own table, its neighbours' tables and its turn masks
    function bit write_tables(string directory, string source);
      for (int here = 0; here < tiles; here++) begin
        int    fd;
        string path;
        if (!map.tile_alive(here)) continue;
        path = $sformatf("%s/tile_%0d_%0d.tbl", directory, map.tile_x(here), map.tile_y(here));
        fd = $fopen(path, "w");
        if (fd == 0) begin
          error_text = $sformatf("cannot write %s", path);
          return 0;
        end
        $fdisplay(fd, "# Generated by make tables from %s: router %s of a %0dx%0d mesh,",
                  source, tile_name(here), map.rows, map.cols);
        $fdisplay(fd, "# %0d rectangles a table. Format in doc/tap.rst, section Table files.",
                  rect_budget);
        $fdisplay(fd, "");
        $fdisplay(fd, "turn 0x%04h 0x%04h", turn_mask[here], turn_mask[here]);
        for (int table_index = 4; table_index >= 0; table_index--) begin
          int owner = (table_index == 4) ? here : map.neighbour(here, table_index);
          if (owner < 0 || !map.tile_alive(owner)) continue;
          for (int entry = 0; entry < rect_count[owner]; entry++) begin
            rect_t rect = rects[owner*rect_budget+entry];
            string ports = "";
            for (int port = 0; port < 5; port++)
              if (rect.port_set[port]) ports = {ports, port_name(port)};
            $fdisplay(fd, "%s %0d %0d %0d %0d %0d %s %s", port_name(table_index), entry, rect.x_lo,
                      rect.x_hi, rect.y_lo, rect.y_hi, ports, port_name(int'(rect.primary)));
          end
        end
        $fclose(fd);
      end
      return 1;
    endfunction
  endclass

  // Tile SRAM contents and AXI semantics
  function automatic data_t initial_beat(int tile, longint beat);
    data_t value;
    for (int i = 0; i < DataBits / 32; i++) begin
      logic [31:0] word = 32'(tile) * 32'h9E3779B1 ^ 32'(beat) * 32'h85EBCA77 ^ 32'(i) * 32'hC2B2AE3D;
      word = word ^ (word >> 15);
      word = word * 32'h2C1B3C6D;
      value[i*32+:32] = word ^ (word >> 13);
    end
    return value;
  endfunction

  function automatic longint beat_key(int tile, longint beat);
    return (longint'(tile) << 32) | beat;
  endfunction

  function automatic data_t merge_beat(data_t old_value, data_t new_value, strb_t strobe);
    data_t result = old_value;
    for (int i = 0; i < StrbBits; i++) if (strobe[i]) result[i*8+:8] = new_value[i*8+:8];
    return result;
  endfunction

  class lny_memory;
    data_t beats[longint];

    function data_t read(int tile, longint beat);
      longint k = beat_key(tile, beat);
      return beats.exists(k) ? beats[k] : initial_beat(tile, beat);
    endfunction

    function void write(int tile, longint beat, data_t value, strb_t strobe);
      beats[beat_key(tile, beat)] = merge_beat(read(tile, beat), value, strobe);
    endfunction
  endclass

  // Network order. Writes and atomics of one source tile, AXI ID and
  // destination tile are performed at the destination in AW order. Nothing
  // else is ordered: not reads, not one ID to two tiles, not two IDs.
  function automatic longint order_key(int src, int id, int dst);
    return (longint'(src) << 40) | (longint'(id) << 24) | longint'(dst);
  endfunction

  // Writes of each beat in AW order, matched against the beats the tile
  // SRAM performs. A write may be lost (timed out, stale or cut by a reset),
  // but it must never land after a later write of its own order key.
  class lny_order_model;
    typedef struct {
      longint key;
      longint serial;
      data_t  value;
      strb_t  strobe;
      string  text;
    } beat_write_t;

    beat_write_t waiting  [longint][$];
    longint      landed   [longint][longint];
    string       landed_by[longint][longint];
    longint      next_serial;
    longint      matched;
    longint      unmatched;

    function void issue(longint key, int tile, longint beat, data_t value, strb_t strobe,
                        string text);
      beat_write_t entry;
      entry.key = key;
      entry.serial = next_serial++;
      entry.value = value;
      entry.strobe = strobe;
      entry.text = text;
      waiting[beat_key(tile, beat)].push_back(entry);
    endfunction

    function bit same_bytes(data_t a, data_t b, strb_t strobe);
      for (int i = 0; i < StrbBits; i++) if (strobe[i] && a[i*8+:8] != b[i*8+:8]) return 0;
      return 1;
    endfunction

    // Returns an empty string, or what landed out of order
    function string perform(int tile, longint beat, data_t value, strb_t strobe);
      longint k = beat_key(tile, beat);
      string  result = "";
      if (waiting.exists(k)) begin
        foreach (waiting[k][i]) begin
          beat_write_t entry = waiting[k][i];
          if (entry.strobe != strobe || !same_bytes(entry.value, value, strobe)) continue;
          if (landed.exists(k) && landed[k].exists(entry.key) &&
              landed[k][entry.key] > entry.serial)
            result = $sformatf("%s landed on tile %0d beat %h after the later %s", entry.text,
                               tile, beat, landed_by[k][entry.key]);
          if (!landed.exists(k) || !landed[k].exists(entry.key) ||
              landed[k][entry.key] < entry.serial) begin
            landed[k][entry.key] = entry.serial;
            landed_by[k][entry.key] = entry.text;
          end
          waiting[k].delete(i);
          matched++;
          return result;
        end
      end
      unmatched++;
      return result;
    endfunction
  endclass

  // What the NI must answer for a request, before it enters the network
  function automatic axi_resp_e local_response(axi_addr_t addr, logic [7:0] len,
                                               logic [2:0] size, logic [1:0] burst,
                                               bit is_write, atomic_e user, int rows, int cols);
    int x = int'(addr[OffsetBits+:CoordBits]);
    int y = int'(addr[OffsetBits+CoordBits+:CoordBits]);
    if ((addr >> (OffsetBits + 2 * CoordBits)) != 0 || x >= cols || y >= rows) return RESP_DECERR;
    if (len > 8'd15 || size != SizeFull || burst != BurstIncr) return RESP_SLVERR;
    if (is_write && user == 2'd3) return RESP_SLVERR;
    if (is_write && user != ATOMIC_NONE && len != 0) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic logic [63:0] atomic_result(atomic_e op, logic [63:0] old_value,
                                                data_t operand);
    if (op == ATOMIC_FETCH_ADD) return old_value + operand[63:0];
    return (old_value == operand[63:0]) ? operand[127:64] : old_value;
  endfunction

  function automatic axi_addr_t tile_address(int x, int y, longint offset);
    axi_addr_t addr = '0;
    addr[OffsetBits-1:0] = OffsetBits'(offset);
    addr[OffsetBits+:CoordBits] = CoordBits'(x);
    addr[OffsetBits+CoordBits+:CoordBits] = CoordBits'(y);
    return addr;
  endfunction

endpackage
