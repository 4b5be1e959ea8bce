// Reference arithmetic of the time base and the commit

package tb_time_model;

  import lny_pkg::*;

  typedef longint unsigned time_t;

  // Phase in the root's window
  typedef struct {
    int wrap;
    int phase;
  } placement_t;

  function automatic placement_t place(int sender_phase, int offset, int cut);
    placement_t result;
    int delta;
    int reach;
    delta = ((offset % 256) + 256) % 256;
    reach = sender_phase + delta;
    result.wrap = (reach >= cut) ? 1 : 0;
    result.phase = reach - 256 * result.wrap;
    return result;
  endfunction

  // Our time in the arrival cycle
  function automatic time_t arrival_time(time_t launch, int latency, int wrap, int step);
    return launch + time_t'(latency + wrap + step);
  endfunction

  function automatic bit newer(int candidate, int current);
    int ahead;
    ahead = (candidate - current + 256) % 256;
    return ahead >= 1 && ahead <= 127;
  endfunction

  function automatic logic [1:0] pad_request(longint measured);
    if (measured > 0) return 2'b10;
    if (measured < 0) return 2'b01;
    return 2'b00;
  endfunction

  // Drain and release of the old bank
  class commit_model;
    bit    epoch;
    bit    locked;
    bit    armed;
    bit    draining;
    bit    released;
    time_t commit_time;
    time_t drain;
    time_t commit_cycle;
    int    heads[2];
    int    arrived_now[2];

    function new();
      epoch    = 0;
      locked   = 0;
      armed    = 0;
      draining = 0;
      released = 0;
      heads    = '{0, 0};
      drain    = 'h20000;
    endfunction

    function void arm(time_t at);
      armed       = 1;
      locked      = 1;
      commit_time = at;
    endfunction

    // Called once per cycle with the time shown in that cycle and the head
    // events of that cycle. Returns the state for the next cycle.
    function void step(time_t now, int arrive[2], int depart[2]);
      bit release_now;
      release_now = draining && (now + 1 >= commit_cycle + drain) &&
          heads[!epoch] == 0 && arrive[!epoch] == 0;
      for (int e = 0; e < 2; e++) heads[e] += arrive[e] - depart[e];
      if (armed && now + 1 == commit_time) begin
        epoch        = !epoch;
        armed        = 0;
        draining     = 1;
        released     = 0;
        commit_cycle = commit_time;
      end else if (release_now) begin
        draining = 0;
        released = 1;
      end
    endfunction

    function logic [1:0] live();
      logic [1:0] result;
      result = '0;
      result[epoch] = locked;
      result[!epoch] = armed || draining;
      return result;
    endfunction

    function logic [1:0] released_banks();
      logic [1:0] result;
      result = '0;
      result[!epoch] = released;
      return result;
    endfunction
  endclass

  // Parent choice and queries of one router, stepped once for each sync it
  // takes and each change of its links
  class parent_model;
    localparam int None = 7;
    localparam int NoHops = 255;

    bit                 root;
    bit                 valid;
    int                 generation;
    int                 parent;
    int                 hops;
    int                 query;
    int                 seen       [MeshPorts];
    bit                 seen_valid [MeshPorts];
    bit [MeshPorts-1:0] awaiting;
    bit [MeshPorts-1:0] up;

    // What the last step did
    bit                 reply;
    bit                 attached;
    bit                 detached;
    bit                 asked;

    function new();
      reset('1);
    endfunction

    function void reset(bit [MeshPorts-1:0] links_up);
      root       = 0;
      valid      = 0;
      generation = 0;
      parent     = None;
      hops       = NoHops;
      query      = 0;
      seen       = '{default: 0};
      seen_valid = '{default: 0};
      awaiting   = '0;
      up         = links_up;
    endfunction

    function void flood();
      valid      = 1;
      generation = (generation + 1) % 256;
      parent     = None;
      hops       = 0;
      awaiting   = '0;
    endfunction

    function void lose_parent();
      detached = 1;
      parent   = None;
      hops     = NoHops;
      query    = (query + 1) % 16;
      awaiting = up;
    endfunction

    function void links(bit [MeshPorts-1:0] links_up);
      bit waiting;
      waiting  = awaiting != '0;
      detached = 0;
      asked    = 0;
      up       = links_up;
      for (int port = 0; port < MeshPorts; port++) if (!up[port]) seen_valid[port] = 0;
      awaiting &= up;
      if (!root && parent != None && !up[parent]) begin
        lose_parent();
      end else if (waiting && awaiting == '0) begin
        asked = 1;
        query = (query + 1) % 16;
      end
    endfunction

    function void take(int port, sync_msg_t message);
      int                 sender;
      bit                 offers;
      bit                 is_new;
      bit                 same;
      bit                 complete;
      bit                 waiting;
      sender   = int'(message.hops);
      offers   = sender < NoHops - 1;
      is_new   = !root && (!valid || newer(int'(message.generation), generation));
      same     = int'(message.generation) == generation;
      reply    = (valid || root) && up[port] &&
          (!seen_valid[port] || int'(message.query) != seen[port]);
      attached = 0;
      detached = 0;
      waiting  = awaiting != '0;
      awaiting &= up;
      if (message.echo_valid && int'(message.echo) == query) awaiting[port] = 0;
      complete = awaiting == '0;
      asked    = (waiting && complete) || (is_new && !offers);

      if (is_new) begin
        valid      = 1;
        generation = int'(message.generation);
        parent     = offers ? port : None;
        hops       = offers ? sender + 1 : NoHops;
        awaiting   = '0;
        attached   = offers;
      end else if (!root && valid && same && port == parent) begin
        if (offers) hops = sender + 1;
        else lose_parent();
      end else if (!root && valid && same && up[port] && offers &&
                   (parent == None ? hops == NoHops && complete : sender + 2 < hops)) begin
        parent   = port;
        hops     = sender + 1;
        awaiting = '0;
        attached = 1;
      end else if (root && newer(int'(message.generation), generation)) begin
        generation = int'(message.generation);
      end
      if (asked) query = (query + 1) % 16;

      seen[port]       = int'(message.query);
      seen_valid[port] = up[port];
    endfunction
  endclass

endpackage
