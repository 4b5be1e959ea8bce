// One packet at an input, with its predicted fate

class switch_packet;
  int unsigned   id;
  int            port;
  vc_t           vc;
  head_t         head;
  flit_t         flits[$];
  bit            sched;
  int            arrival_index;

  // Scheduled flits: planned arrival cycle and the slot model's verdict
  longint        planned_cycle;
  bit            bypass;
  bit            demoted;

  // Prediction, made when the head enters the switch
  head_t         seen_head;
  event_reason_e drop;
  bit            error_head;
  bit            allowed[PortCount][VcCount];
  route_t        next_route[PortCount];
  int            escape_wait;

  // Progress
  int            sent;
  longint        sent_cycle[$];
  int            received;
  int            out_port;
  vc_t           out_vc;
  longint        out_cycle[$];
  longint        done_cycle;

  function new();
    drop = EVENT_NONE;
    out_port = -1;
    done_cycle = -1;
  endfunction

  function int length();
    return flits.size();
  endfunction

  function bit is_request();
    return head.base.kind < 4'd8;
  endfunction

  function int latency(int index);
    return int'(out_cycle[index] - sent_cycle[index]);
  endfunction

  function string describe();
    return $sformatf("packet %0d (in %s vc %0d, %0d flits, dst (%0d,%0d), set %b primary %s, kind %0d%s)",
                     id, port_name(port), vc, flits.size(), head.base.dst.x, head.base.dst.y,
                     seen_head.base.route.port_set, port_name(int'(seen_head.base.route.primary)),
                     head.base.kind, head.ordered ? " ordered" : "");
  endfunction
endclass
