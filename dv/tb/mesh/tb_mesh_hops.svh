// Escape-hop checks from the heads seen on every router output

class mesh_hop_checker;

  typedef struct {
    int input_port;
    int vc;
    int primary;
  } arrival_t;

  // Last arrival of each head at each tile, keyed by the head without its route
  arrival_t arrivals[int][head_t];
  int       escape_hops;
  int       checked_turns;
  int       fallbacks;
  int       turning_fallbacks;
  int       heads;

  function bit is_escape(int vc);
    return vc < 2 * VcsPerClass && vc % VcsPerClass == AdaptiveVcs;
  endfunction

  function bit is_adaptive(int vc);
    return vc < 2 * VcsPerClass && vc % VcsPerClass < AdaptiveVcs;
  endfunction

  // A head leaving tile on output port with the given VC
  function void head_out(int tile, int port, int vc, head_t head);
    head_t    key = head;
    int       next = map.neighbour(tile, port);
    arrival_t arrival;
    key.base.route = '0;
    heads++;

    if (arrivals.exists(tile) && arrivals[tile].exists(key)) begin
      arrival = arrivals[tile][key];
      arrivals[tile].delete(key);
      if (is_escape(vc)) begin
        escape_hops++;
        if (port != arrival.primary)
          fail($sformatf("tile %0d: escape hop of %h leaves on %s, primary %s", tile, key,
                         port_name(port), port_name(arrival.primary)));
        if (is_escape(arrival.vc)) begin
          checked_turns++;
          assert (!route.turn_mask[tile][4*arrival.input_port+port])
          else
            fail($sformatf("tile %0d: escape hop of %h turns %s to %s against mask %h", tile,
                           key, port_name(arrival.input_port), port_name(port),
                           route.turn_mask[tile]));
        end else if (is_adaptive(arrival.vc)) begin
          fallbacks++;
          if (route.turn_mask[tile][4*arrival.input_port+port]) turning_fallbacks++;
        end
      end
    end

    if (next >= 0) begin
      arrival.input_port = port ^ 2;
      arrival.vc = vc;
      arrival.primary = int'(head.base.route.primary);
      arrivals[next][key] = arrival;
    end
  endfunction

  function void report();
    $display("hops: %0d heads, %0d escape hops, %0d escape turns checked, %0d fall-backs (%0d at a masked turn)",
             heads, escape_hops, checked_turns, fallbacks, turning_fallbacks);
  endfunction

endclass
