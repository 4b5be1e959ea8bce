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
  endclass

  // Routing: escape routes, port sets, exception tables and turn masks
  class lny_route_model;
    lny_fault_map map;
    int           tiles;
    int           rect_budget;
    bit           adaptive;
    bit           xy_mode;
    int           root;
    string        error_text;

    int           key          [];
    int           next_port    [];
    int           escape_length[];
    port_set_t    wanted_set   [];
    rect_t        rects        [];
    int           rect_count   [];
    logic  [15:0] turn_mask    [];

    // Escape channel dependencies, (tile * 4 + port) to (tile * 4 + port)
    bit           depends      [int];

    function new(lny_fault_map map, int rect_budget);
      this.map = map;
      this.tiles = map.tiles();
      this.rect_budget = rect_budget;
      key = new[tiles];
      next_port = new[tiles * tiles];
      escape_length = new[tiles * tiles];
      wanted_set = new[tiles * tiles];
      rects = new[tiles * rect_budget];
      rect_count = new[tiles];
      turn_mask = new[tiles];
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

    // Order of tiles for up*/down*: BFS level from the root, then index
    function bit rank_tiles(int root_tile);
      int level[] = new[tiles];
      int queue[$];
      foreach (level[t]) level[t] = Unreached;
      level[root_tile] = 0;
      queue.push_back(root_tile);
      while (queue.size() > 0) begin
        int here = queue.pop_front();
        for (int port = 0; port < 4; port++) begin
          if (map.link_alive(here, port)) begin
            int next = map.neighbour(here, port);
            if (level[next] == Unreached) begin
              level[next] = level[here] + 1;
              queue.push_back(next);
            end
          end
        end
      end
      for (int t = 0; t < tiles; t++) begin
        if (map.tile_alive(t) && level[t] == Unreached) begin
          error_text = $sformatf("tile (%0d,%0d) is cut off from the rest of the mesh",
                                 map.tile_x(t), map.tile_y(t));
          return 0;
        end
        key[t] = level[t] * tiles + t;
      end
      return 1;
    endfunction

    // Escape routes towards one destination. A tile with a path of down
    // hops takes it, any other goes up to the neighbour with the shortest
    // escape route, so a route never turns from down to up.
    function void route_destination(int dst, ref int sorted[$]);
      int down_length[] = new[tiles];
      int queue[$];
      foreach (down_length[t]) down_length[t] = Unreached;
      down_length[dst] = 0;
      queue.push_back(dst);
      while (queue.size() > 0) begin
        int here = queue.pop_front();
        for (int port = 0; port < 4; port++) begin
          if (map.link_alive(here, port)) begin
            int prev = map.neighbour(here, port);
            if (key[prev] < key[here] && down_length[prev] == Unreached) begin
              down_length[prev] = down_length[here] + 1;
              queue.push_back(prev);
            end
          end
        end
      end

      foreach (sorted[i]) begin
        int here = sorted[i];
        int index = here * tiles + dst;
        int best_port = -1;
        int best_length = Unreached;
        int preferred = xy_of(here, dst);
        if (here == dst) begin
          next_port[index] = int'(PORT_L);
          escape_length[index] = 0;
          continue;
        end
        for (int port = 0; port < 4; port++) begin
          int next;
          int length;
          if (!map.link_alive(here, port)) continue;
          next = map.neighbour(here, port);
          if (down_length[here] != Unreached) begin
            if (key[next] < key[here] || down_length[next] != down_length[here] - 1) continue;
            length = down_length[next];
          end else begin
            if (key[next] > key[here]) continue;
            length = escape_length[next*tiles+dst];
          end
          if (length < best_length || (length == best_length && port == preferred)) begin
            best_length = length;
            best_port = port;
          end
        end
        next_port[index] = best_port;
        escape_length[index] = best_length + 1;
      end
    endfunction

    function void route_all_xy();
      for (int here = 0; here < tiles; here++) begin
        for (int dst = 0; dst < tiles; dst++) begin
          next_port[here*tiles+dst] = xy_of(here, dst);
          escape_length[here*tiles+dst] = manhattan(here, dst);
        end
        turn_mask[here] = TurnMaskXy;
      end
    endfunction

    function void route_all_updown(int root_tile);
      int sorted[$];
      for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) sorted.push_back(t);
      sorted.sort() with (key[item]);
      for (int dst = 0; dst < tiles; dst++) if (map.tile_alive(dst)) route_destination(dst, sorted);

      // Forbid every down-to-up turn
      for (int here = 0; here < tiles; here++) begin
        logic [15:0] mask = '0;
        for (int input_port = 0; input_port < 4; input_port++) begin
          int from = map.neighbour(here, input_port);
          if (from < 0 || key[from] > key[here]) continue;
          for (int output_port = 0; output_port < 4; output_port++) begin
            int to = map.neighbour(here, output_port);
            if (to >= 0 && key[to] < key[here] && output_port != input_port)
              mask[4*input_port+output_port] = 1'b1;
          end
        end
        turn_mask[here] = mask;
      end
    endfunction

    // Port sets: every port whose neighbour has a shorter escape route
    function void make_sets(bit with_adaptive);
      for (int here = 0; here < tiles; here++) begin
        for (int dst = 0; dst < tiles; dst++) begin
          int index = here * tiles + dst;
          port_set_t set = '0;
          if (!map.tile_alive(here) || !map.tile_alive(dst)) begin
            wanted_set[index] = '0;
            continue;
          end
          set[next_port[index]] = 1'b1;
          if (with_adaptive && here != dst) begin
            for (int port = 0; port < 4; port++) begin
              if (map.link_alive(here, port) &&
                  escape_length[map.neighbour(here, port)*tiles+dst] < escape_length[index])
                set[port] = 1'b1;
            end
          end
          wanted_set[index] = set;
        end
      end
    endfunction

    function bit same_route(int here, int a, int b);
      return wanted_set[here*tiles+a] == wanted_set[here*tiles+b] &&
             next_port[here*tiles+a] == next_port[here*tiles+b];
    endfunction

    function bit is_default(int here, int dst);
      int xy = xy_of(here, dst);
      port_set_t set = '0;
      set[xy] = 1'b1;
      return wanted_set[here*tiles+dst] == set && next_port[here*tiles+dst] == xy;
    endfunction

    // Greedy rectangle cover of the cells that XY gets wrong. Dead tiles and
    // cells won by an earlier rectangle are free to cover.
    function int compress(int here);
      bit covered[] = new[tiles];
      int count = 0;
      for (int start = 0; start < tiles; start++) begin
        rect_t best;
        int    best_gain = -1;
        if (!map.tile_alive(start) || covered[start] || is_default(here, start)) continue;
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
              int nx_lo = x_lo;
              int nx_hi = x_hi;
              int ny_lo = y_lo;
              int ny_hi = y_hi;
              bit fits = 1;
              case (side)
                0: nx_hi = x_hi + 1;
                1: nx_lo = x_lo - 1;
                2: ny_hi = y_hi + 1;
                default: ny_lo = y_lo - 1;
              endcase
              if (!map.in_mesh(nx_lo, ny_lo) || !map.in_mesh(nx_hi, ny_hi)) continue;
              for (int y = ny_lo; y <= ny_hi && fits; y++) begin
                for (int x = nx_lo; x <= nx_hi && fits; x++) begin
                  int spot = map.tile_index(x, y);
                  if (map.tile_alive(spot) && !covered[spot] && !same_route(here, spot, start))
                    fits = 0;
                end
              end
              if (fits) begin
                x_lo = nx_lo;
                x_hi = nx_hi;
                y_lo = ny_lo;
                y_hi = ny_hi;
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
        best.port_set = wanted_set[here*tiles+start];
        best.primary = port_e'(next_port[here*tiles+start]);
        if (count < rect_budget) rects[here*rect_budget+count] = best;
        count++;
        for (int y = best.y_lo; y <= best.y_hi; y++)
          for (int x = best.x_lo; x <= best.x_hi; x++) covered[map.tile_index(x, y)] = 1;
      end
      return count;
    endfunction

    function int compress_all(output int total);
      int largest = 0;
      total = 0;
      for (int here = 0; here < tiles; here++) begin
        int count = 0;
        if (map.tile_alive(here)) count = compress(here);
        rect_count[here] = count;
        total += count;
        if (count > largest) largest = count;
      end
      return largest;
    endfunction

    // Largest number of escape routes over one directed link, for one
    // route between every pair of live tiles
    function int escape_load();
      int count[] = new[tiles * 4];
      int largest = 0;
      for (int src = 0; src < tiles; src++) begin
        if (!map.tile_alive(src)) continue;
        for (int dst = 0; dst < tiles; dst++) begin
          int here = src;
          if (!map.tile_alive(dst) || dst == src) continue;
          for (int hop = 0; hop < tiles && here != dst; hop++) begin
            int port = next_port[here*tiles+dst];
            if (port < 0 || port > 3) break;
            count[here*4+port]++;
            if (count[here*4+port] > largest) largest = count[here*4+port];
            here = map.neighbour(here, port);
          end
        end
      end
      return largest;
    endfunction

    // Tables for the fault map. A fault-free mesh keeps XY as its escape
    // route and the reset turn mask; a faulty one takes up*/down* from the
    // root whose escape routes load their busiest link least, among the
    // roots whose tables fit, then by the fewest rectangles.
    function bit build(bit with_adaptive);
      int best_root = -1;
      int best_load = Unreached;
      int best_largest = Unreached;
      int best_total = Unreached;
      adaptive = with_adaptive;
      xy_mode = (map.fault_count() == 0);
      if (xy_mode) begin
        int total;
        route_all_xy();
        make_sets(with_adaptive);
        if (compress_all(total) > rect_budget) begin
          error_text = "fault-free tables do not fit";
          return 0;
        end
        root = -1;
        return check_routes();
      end
      for (int pass = 0; pass < 2; pass++) begin
        bit sets_on = (pass == 0) ? with_adaptive : 1'b0;
        if (pass == 1 && !with_adaptive) break;
        for (int candidate = 0; candidate < tiles; candidate++) begin
          int largest;
          int total;
          int load;
          if (!map.tile_alive(candidate)) continue;
          if (!rank_tiles(candidate)) return 0;
          route_all_updown(candidate);
          make_sets(sets_on);
          largest = compress_all(total);
          load = (largest <= rect_budget) ? escape_load() : Unreached;
          if (load < best_load || (load == best_load && (largest < best_largest ||
              (largest == best_largest && total < best_total)))) begin
            best_load = load;
            best_largest = largest;
            best_total = total;
            best_root = candidate;
          end
        end
        if (best_largest <= rect_budget) begin
          adaptive = sets_on;
          break;
        end
        best_load = Unreached;
        best_largest = Unreached;
        best_total = Unreached;
        best_root = -1;
      end
      if (best_root < 0) begin
        error_text = $sformatf("no root gives tables of at most %0d rectangles", rect_budget);
        return 0;
      end
      root = best_root;
      void'(rank_tiles(root));
      route_all_updown(root);
      make_sets(adaptive);
      begin
        int total;
        void'(compress_all(total));
      end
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

    // Walk every packet path that the switch can choose, from every live
    // source to every live destination, with the router's guard rules.
    int walk_state[int];

    function bit walk(int here, int input_port, bit escape, int dst, int depth);
      int     state = (here * 5 + input_port) * 2 + int'(escape);
      route_t route;
      logic [4:0] masked;
      int     primary;
      if (walk_state.exists(state)) begin
        if (walk_state[state] == 1) begin
          error_text = $sformatf("routes to (%0d,%0d) can loop at (%0d,%0d)", map.tile_x(dst),
                                 map.tile_y(dst), map.tile_x(here), map.tile_y(here));
          return 0;
        end
        return 1;
      end
      walk_state[state] = 1;
      route = lookup(here, dst);
      primary = int'(route.primary);
      masked = route.port_set;
      for (int port = 0; port < 4; port++) if (!map.link_alive(here, port)) masked[port] = 1'b0;
      if (input_port < 4) masked[input_port] = 1'b0;
      if (input_port < 4 && primary == input_port) begin
        error_text = $sformatf("U-turn at (%0d,%0d) to (%0d,%0d)", map.tile_x(here),
                               map.tile_y(here), map.tile_x(dst), map.tile_y(dst));
        return 0;
      end
      if (escape && input_port < 4 && primary < 4 && turn_mask[here][4*input_port+primary]) begin
        error_text = $sformatf("escape turn %s to %s refused at (%0d,%0d)", port_name(input_port),
                               port_name(primary), map.tile_x(here), map.tile_y(here));
        return 0;
      end
      if (masked == '0 || !masked[primary]) begin
        error_text = $sformatf("primary %s dead or empty set at (%0d,%0d) to (%0d,%0d)",
                               port_name(primary), map.tile_x(here), map.tile_y(here),
                               map.tile_x(dst), map.tile_y(dst));
        return 0;
      end
      if ((here == dst) != (primary == int'(PORT_L)) || (here == dst && masked != 5'b10000)) begin
        error_text = $sformatf("delivery wrong at (%0d,%0d) for (%0d,%0d)", map.tile_x(here),
                               map.tile_y(here), map.tile_x(dst), map.tile_y(dst));
        return 0;
      end
      if (here != dst) begin
        int next = map.neighbour(here, primary);
        if (input_port < 4 && escape)
          depends[(map.neighbour(here, input_port) * 4 + (input_port ^ 2)) * 4096 +
                  here * 4 + primary] = 1;
        if (!walk(next, primary ^ 2, 1'b1, dst, depth + 1)) return 0;
        if (!escape) begin
          for (int port = 0; port < 4; port++) begin
            if (masked[port] && !walk(map.neighbour(here, port), port ^ 2, 1'b0, dst, depth + 1))
              return 0;
          end
        end
      end
      walk_state[state] = 2;
      return 1;
    endfunction

    function bit check_routes();
      int channel_state[int];
      depends.delete();
      for (int dst = 0; dst < tiles; dst++) begin
        if (!map.tile_alive(dst)) continue;
        walk_state.delete();
        for (int src = 0; src < tiles; src++) begin
          if (!map.tile_alive(src)) continue;
          if (!walk(src, int'(PORT_L), 1'b0, dst, 0)) return 0;
        end
      end
      return channels_acyclic();
    endfunction

    // The escape channel dependency graph must have no cycle
    function bit channels_acyclic();
      int edges[int][$];
      int colour[int];
      foreach (depends[dependency]) edges[dependency / 4096].push_back(dependency % 4096);
      foreach (edges[channel]) begin
        if (!colour.exists(channel) && !acyclic_from(channel, edges, colour)) begin
          error_text = "escape channels have a dependency cycle";
          return 0;
        end
      end
      return 1;
    endfunction

    function bit acyclic_from(int channel, ref int edges[int][$], ref int colour[int]);
      colour[channel] = 1;
      if (edges.exists(channel)) begin
        foreach (edges[channel][i]) begin
          int next = edges[channel][i];
          if (colour.exists(next) && colour[next] == 1) return 0;
          if (!colour.exists(next) && !acyclic_from(next, edges, colour)) return 0;
        end
      end
      colour[channel] = 2;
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

    function int hops(int src, int dst);
      return escape_length[src*tiles+dst];
    endfunction

    // Register words of one table entry
    function logic [31:0] entry_word(int owner, int entry, int word);
      rect_t rect = rects[owner*rect_budget+entry];
      if (word == 0) return {8'(rect.y_hi), 8'(rect.y_lo), 8'(rect.x_hi), 8'(rect.x_lo)};
      return {1'b1, 20'd0, 3'(rect.primary), 3'd0, rect.port_set};
    endfunction

    function void report();
      int total = 0;
      int largest = 0;
      foreach (rect_count[t]) begin
        total += rect_count[t];
        if (rect_count[t] > largest) largest = rect_count[t];
      end
      $display("route model: %0dx%0d, %0d faults, %s, root %0d, adaptive %0d, rectangles %0d total, %0d largest of %0d, busiest escape link %0d routes",
               map.rows, map.cols, map.fault_count(), xy_mode ? "XY" : "up*/down*", root, adaptive,
               total, largest, rect_budget, escape_load());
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
