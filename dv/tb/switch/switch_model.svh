// Reference model of the switch configuration, routing and guard

class switch_model;
  tile_xy_t        here;
  tile_xy_t        mesh_max;
  int              reserve[VcCount];
  logic     [15:0] turn_mask[2][2];
  logic     [ 3:0] dead_software;
  int              escape_wait;
  logic     [ 3:0] link_up;
  logic     [ 3:0] link_masked;
  logic     [ 1:0] bank_live;
  logic     [ 1:0] bank_released;
  logic     [31:0] table_word[2][TableCount][RectCount][2];

  function new();
    reset_registers();
    link_up = '1;
    link_masked = '0;
    bank_live = '0;
    bank_released = '0;
  endfunction

  // Register and table reset values
  function void reset_registers();
    foreach (reserve[v]) reserve[v] = 2;
    foreach (turn_mask[b, c]) turn_mask[b][c] = 16'h0A0A;
    dead_software = '0;
    escape_wait = 0;
    foreach (table_word[b, t, e, w]) table_word[b][t][e][w] = '0;
  endfunction

  function int reserve_sum();
    int sum = 0;
    foreach (reserve[v]) sum += reserve[v];
    return sum;
  endfunction

  function int pool();
    return BufferFlits - reserve_sum();
  endfunction

  // A RESERVE write is judged on its listed bits. It is refused when the
  // reservations would no longer fit in the buffer, or when it leaves a VC
  // other than the scheduled one without a reserved flit.
  function bit reserve_accepts(int vc, logic [31:0] value);
    int flits;
    flits = int'(value[OccBits-1:0]);
    if (flits == 0 && !vc_is_sched(vc_t'(vc))) return 1'b0;
    return reserve_sum() - reserve[vc] + flits <= BufferFlits;
  endfunction

  function logic [3:0] dead_mask();
    logic [3:0] dead;
    dead = dead_software | ~link_up | link_masked;
    if (here.y == 0) dead[PORT_N] = 1'b1;
    if (here.x == mesh_max.x) dead[PORT_E] = 1'b1;
    if (here.y == mesh_max.y) dead[PORT_S] = 1'b1;
    if (here.x == 0) dead[PORT_W] = 1'b1;
    return dead;
  endfunction

  // Table words as stored: coordinates keep their low bits only
  static function logic [31:0] word_mask(int word);
    logic [7:0] coord_mask;
    coord_mask = 8'((1 << CoordBits) - 1);
    return word == 0 ? {4{coord_mask}} : 32'h8000_071F;
  endfunction

  static function reg_addr_t table_address(int bank, int table_index, int entry, int word);
    return RegTableBase + reg_addr_t'(((bank * TableCount + table_index) * RectCount + entry) * 2 + word);
  endfunction

  function void write_table(int bank, int table_index, int entry, int word, logic [31:0] value);
    table_word[bank][table_index][entry][word] = value & word_mask(word);
  endfunction

  // First valid rectangle holding dst, else XY from the owner's coordinates
  function route_t lookup(int table_index, bit epoch, tile_xy_t dst);
    tile_xy_t owner;
    route_t   route;
    for (int entry = 0; entry < RectCount; entry++) begin
      logic [31:0] bounds;
      logic [31:0] target;
      bounds = table_word[epoch][table_index][entry][0];
      target = table_word[epoch][table_index][entry][1];
      if (target[31] && dst.x >= coord_t'(bounds[7:0]) && dst.x <= coord_t'(bounds[15:8]) &&
          dst.y >= coord_t'(bounds[23:16]) && dst.y <= coord_t'(bounds[31:24])) begin
        route.port_set = target[4:0];
        route.primary = port_e'(target[10:8]);
        return route;
      end
    end
    owner = table_index == PORT_L ? here : neighbour_xy(here, port_e'(table_index));
    route.primary = xy_port(owner, dst);
    route.port_set = port_set_t'(1) << route.primary;
    return route;
  endfunction

  // Guard and output choice for a head entering at pkt.port
  function void predict(switch_packet pkt);
    head_t      head;
    msg_class_e cls;
    logic [3:0] dead;
    port_set_t  masked;
    int         primary;
    bit         escape;
    bit         primary_only;
    bit         primary_alive;

    head = pkt.head;
    if (pkt.port == PORT_L) head.base.route = lookup(PORT_L, head.base.epoch, head.base.dst);
    pkt.seen_head = head;
    foreach (pkt.allowed[o, v]) pkt.allowed[o][v] = 1'b0;
    cls = vc_class(pkt.vc);
    dead = dead_mask();
    primary = int'(head.base.route.primary);
    escape = vc_is_escape(pkt.vc);
    primary_only = escape || head.ordered || pkt.sched;
    primary_alive = primary == PORT_L || !dead[primary];
    masked = head.base.route.port_set & ~{1'b0, dead};
    masked[pkt.port] = 1'b0;

    if (bank_released[head.base.epoch]) pkt.drop = EVENT_RELEASED_BANK;
    else if (pkt.port != PORT_L && primary == pkt.port) pkt.drop = EVENT_TURN_DENIED;
    else if (escape && pkt.port != PORT_L && primary != PORT_L &&
             turn_mask[head.base.epoch][cls][4*pkt.port+primary])
      pkt.drop = EVENT_TURN_DENIED;
    else if (primary_only && !primary_alive) pkt.drop = EVENT_DEAD_OUTPUT;
    else if (masked == '0) pkt.drop = EVENT_EMPTY_SET;
    else pkt.drop = EVENT_NONE;
    pkt.error_head = pkt.drop != EVENT_NONE && pkt.is_request() && !pkt.sched;
    if (pkt.drop != EVENT_NONE) return;

    if (pkt.sched) begin
      pkt.allowed[primary][VcSched] = 1'b1;
    end else if (primary_only) begin
      pkt.allowed[primary][vc_escape(cls)] = 1'b1;
    end else begin
      for (int o = 0; o < PortCount; o++) begin
        if (masked[o]) begin
          for (int a = 0; a < AdaptiveVcs; a++) pkt.allowed[o][vc_adaptive(cls, a)] = 1'b1;
        end
      end
      if (primary_alive) pkt.allowed[primary][vc_escape(cls)] = 1'b1;
    end

    for (int o = 0; o < MeshPorts; o++) begin
      pkt.next_route[o] = lookup(o, head.base.epoch, head.base.dst);
    end
    pkt.next_route[PORT_L] = head.base.route;
  endfunction

  // An adaptive head that falls back to the escape VC leaves no earlier than
  // this, and exactly then when nothing else competes. The wait counts from
  // the cycle after the head reaches the input stage.
  function longint fallback_cycle(longint arrived);
    return arrived + 3 + longint'(escape_wait);
  endfunction

  // Ports on a minimal path from here to dst
  function port_set_t productive(tile_xy_t dst);
    port_set_t ports = '0;
    if (dst.x > here.x) ports[PORT_E] = 1'b1;
    if (dst.x < here.x) ports[PORT_W] = 1'b1;
    if (dst.y > here.y) ports[PORT_S] = 1'b1;
    if (dst.y < here.y) ports[PORT_N] = 1'b1;
    if (ports == '0) ports[PORT_L] = 1'b1;
    return ports;
  endfunction

  // A destination one XY step away through output, or this tile for L
  function tile_xy_t destination_through(int output_port);
    tile_xy_t dst;
    dst = here;
    case (output_port)
      PORT_N: dst.y = coord_t'($urandom_range(0, int'(here.y) - 1));
      PORT_E: dst.x = coord_t'($urandom_range(int'(here.x) + 1, int'(mesh_max.x)));
      PORT_S: dst.y = coord_t'($urandom_range(int'(here.y) + 1, int'(mesh_max.y)));
      PORT_W: dst.x = coord_t'($urandom_range(0, int'(here.x) - 1));
      default: ;
    endcase
    return dst;
  endfunction
endclass
