// Reference model of the time base, the slot tables and scheduled hops

package lny_ref_sched_pkg;
  import lny_pkg::*;
  import lny_ref_pkg::*;

  localparam int OutputCount = 5;
  localparam int Unowned = -1;
  localparam int BypassCycles = 2;

  // One scheduled flow: a flit from src to dst in one slot of every period
  typedef struct {
    int src;
    int dst;
    int slot;
    int line;
    int index;
  } sched_flow_t;

  // One router on a scheduled path, with its arrival after the launch
  typedef struct {
    int tile;
    int input_port;
    int output_port;
    int delay;
  } sched_hop_t;

  // Slot schedule of both banks, derived from the flows and the link latency
  class lny_schedule;
    int          rows;
    int          cols;
    int          latency;
    int          length      [2];
    int          owner       [longint];
    int          owner_line  [longint];
    sched_flow_t flows       [2][$];
    string       error_text;
    string       source_path;

    function new(int rows, int cols, int latency);
      this.rows = rows;
      this.cols = cols;
      this.latency = latency;
      length = '{SlotEntries, SlotEntries};
    endfunction

    function longint key(int bank, int tile, int output_port, int slot);
      return ((longint'(bank) * 65536 + longint'(tile)) * OutputCount + longint'(output_port)) *
          4096 + longint'(slot);
    endfunction

    function int owner_of(int bank, int tile, int output_port, int slot);
      longint k = key(bank, tile, output_port, slot);
      return owner.exists(k) ? owner[k] : Unowned;
    endfunction

    function int hop_cycles();
      return BypassCycles + latency;
    endfunction

    // Slot index of a time value, with every offset 0
    function int slot_at(int bank, longint unsigned time_value);
      return int'(time_value % longint'(length[bank]));
    endfunction

    function bit fail_line(int number, string text);
      error_text = $sformatf("%s line %0d: %s", source_path, number, text);
      return 0;
    endfunction

    // Reader of a schedule file into one bank: "length N" first, then
    // "flow SX SY DX DY S" lines
    function bit load(string path, int bank);
      int    file;
      int    number = 0;
      bit    have_length = 0;
      string line;
      source_path = path;
      file = $fopen(path, "r");
      if (file == 0) begin
        error_text = $sformatf("cannot open schedule %s", path);
        return 0;
      end
      flows[bank].delete();
      while ($fgets(line, file) != 0) begin
        string words[$];
        number++;
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words[0] == "length") begin
          if (words.size() != 2 || have_length) return fail_line(number, "expected one length N");
          length[bank] = words[1].atoi();
          if (length[bank] < 1 || length[bank] > SlotEntries)
            return fail_line(number, $sformatf("length %0d is outside 1 to %0d", length[bank],
                                               SlotEntries));
          have_length = 1;
        end else if (words[0] == "flow") begin
          sched_flow_t flow;
          int          coordinate[4];
          if (!have_length) return fail_line(number, "flow before the length line");
          if (words.size() != 6) return fail_line(number, "expected flow SX SY DX DY S");
          for (int i = 0; i < 4; i++) coordinate[i] = words[i+1].atoi();
          if (coordinate[0] < 0 || coordinate[0] >= cols || coordinate[2] < 0 ||
              coordinate[2] >= cols || coordinate[1] < 0 || coordinate[1] >= rows ||
              coordinate[3] < 0 || coordinate[3] >= rows)
            return fail_line(number, $sformatf("a tile outside the %0dx%0d mesh", rows, cols));
          flow.src = coordinate[1] * cols + coordinate[0];
          flow.dst = coordinate[3] * cols + coordinate[2];
          flow.slot = words[5].atoi();
          flow.line = number;
          flow.index = flows[bank].size();
          if (flow.src == flow.dst) return fail_line(number, "a flow to its own tile");
          if (flow.slot < 0 || flow.slot >= length[bank])
            return fail_line(number, "slot outside the length");
          flows[bank].push_back(flow);
        end else begin
          return fail_line(number, $sformatf("unknown keyword %s", words[0]));
        end
      end
      $fclose(file);
      if (!have_length) return fail_line(number, "no length line");
      return 1;
    endfunction

    function bit save(string path, int bank);
      int file = $fopen(path, "w");
      if (file == 0) begin
        error_text = $sformatf("cannot write schedule %s", path);
        return 0;
      end
      $fdisplay(file, "length %0d", length[bank]);
      foreach (flows[bank][i])
        $fdisplay(file, "flow %0d %0d %0d %0d %0d", flows[bank][i].src % cols,
                  flows[bank][i].src / cols, flows[bank][i].dst % cols, flows[bank][i].dst / cols,
                  flows[bank][i].slot);
      $fclose(file);
      return 1;
    endfunction

    // Routers a flow crosses, on the primary port that each table gives
    function bit path_of(lny_route_model route, sched_flow_t flow, output sched_hop_t hops[$]);
      int here = flow.src;
      int input_port = int'(PORT_L);
      int delay = 0;
      hops.delete();
      while (here != flow.dst) begin
        sched_hop_t hop;
        route_t     next = route.lookup(here, flow.dst);
        if (hops.size() > rows * cols || next.primary == PORT_L ||
            !route.map.link_alive(here, int'(next.primary)))
          return 0;
        hop.tile = here;
        hop.input_port = input_port;
        hop.output_port = int'(next.primary);
        hop.delay = delay;
        hops.push_back(hop);
        input_port = int'(next.primary) ^ 2;
        here = route.map.neighbour(here, int'(next.primary));
        delay += hop_cycles();
      end
      begin
        sched_hop_t last;
        last.tile = here;
        last.input_port = input_port;
        last.output_port = int'(PORT_L);
        last.delay = delay;
        hops.push_back(last);
      end
      return 1;
    endfunction

    // Slot tables of one bank: at hop h a flow owns its output in slot
    // (S + h (2 + L)) mod N, with the input it arrives on
    function bit derive(lny_route_model route, int bank);
      foreach (flows[bank][i]) begin
        sched_hop_t hops[$];
        if (!path_of(route, flows[bank][i], hops))
          return fail_line(flows[bank][i].line, "the flow has no live primary path");
        foreach (hops[h]) begin
          int     slot = (flows[bank][i].slot + hops[h].delay) % length[bank];
          longint k = key(bank, hops[h].tile, hops[h].output_port, slot);
          if (owner.exists(k))
            return fail_line(flows[bank][i].line, $sformatf(
                             "tile %0d output %s slot %0d is also claimed by line %0d",
                             hops[h].tile, port_name(hops[h].output_port), slot, owner_line[k]));
          owner[k] = hops[h].input_port;
          owner_line[k] = flows[bank][i].line;
        end
      end
      return 1;
    endfunction

    // Peak of owned slots of one output in any window of consecutive
    // slots, counted around the wrap
    function int peak_in_window(int bank, int tile, int output_port, int window);
      int peak = 0;
      for (int start = 0; start < length[bank]; start++) begin
        int count = 0;
        for (int i = 0; i < window; i++)
          if (owner_of(bank, tile, output_port, (start + i) % length[bank]) != Unowned) count++;
        if (count > peak) peak = count;
      end
      return peak;
    endfunction

    // RESERVATION of the scheduled VC: 2 plus the largest mesh-output peak
    // over windows of L + 9 slots, the longest scheduled credit loop
    function int reservation(int bank);
      int peak = 0;
      for (int tile = 0; tile < rows * cols; tile++)
        for (int output_port = 0; output_port < MeshPorts; output_port++) begin
          int here = peak_in_window(bank, tile, output_port, latency + 9);
          if (here > peak) peak = here;
        end
      return 2 + peak;
    endfunction

    function void split_words(string line, ref string words[$]);
      string word = "";
      words.delete();
      for (int i = 0; i < line.len(); i++) begin
        byte c = line[i];
        if (c == "#") break;
        if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(c)};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction
  endclass

  // Time base after sync. A router's counter takes the value n at the edge
  // that comes phi after the root's counter takes n, and the router picks
  // phi in the root's window [cut - 1, cut) cycles. Edges and phases are
  // in ps here, the cut in 1/256 cycle.
  class lny_time_model;
    int tiles;
    int period;
    int root;
    int cut;
    int hop_error;
    int clock_edge [];
    int distance   [];

    function new(int tiles, int period);
      this.tiles = tiles;
      this.period = period;
      clock_edge = new[tiles];
      distance = new[tiles];
      cut = 128;
      hop_error = 0;
    endfunction

    function int cut_time();
      return (cut * period) / 256;
    endfunction

    function int true_phase(int tile);
      return ((clock_edge[tile] - clock_edge[root]) % period + period) % period;
    endfunction

    function int phase(int tile);
      int value = true_phase(tile);
      return (value < cut_time()) ? value : value - period;
    endfunction

    // A router whose phase estimate may land on the other side of the cut,
    // so its counter may be one cycle off the window rule
    function bit near_cut(int tile);
      int margin = hop_error * distance[tile];
      int gap = true_phase(tile) - cut_time();
      if (gap < 0) gap = -gap;
      if (period - gap < gap) gap = period - gap;
      return tile != root && gap <= margin;
    endfunction

    // Counter of a tile at an instant, counted from the root's counter at
    // its edge clock_edge[root]
    function longint count(int tile, longint at_time);
      longint since = at_time - longint'(clock_edge[root]) - longint'(phase(tile)) +
          1000 * longint'(period);
      return since / period - 1000;
    endfunction

    function longint expected_difference(int tile_a, int tile_b, longint at_time);
      return count(tile_a, at_time) - count(tile_b, at_time);
    endfunction

    // Time between the edges of one scheduled hop of a given cycle count
    function longint hop_time(int tile_a, int tile_b, int cycles);
      return longint'(cycles) * period + longint'(phase(tile_b) - phase(tile_a));
    endfunction
  endclass

endpackage
