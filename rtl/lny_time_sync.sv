// Sync flood: receive, compute, load, forward and pad steps
//
// Each link's sync waits in its own holding register, and one per cycle is
// taken round robin. The phase and the whole-cycle choice are worked out as
// the sync enters its holding register. Stage one adds the wait to the
// link's delay and takes the distance between our time and the sender's, by
// sections of 16 bits with their borrows left open; stage two joins the
// borrows, decides whether the sync starts a new flood, loads the time, and
// which way the link's pad should move. Syncs are forwarded on every link
// that is up. A sync from the parent of our own generation is worked out
// again whenever it arrives, and taken when it moves our time or phase, so
// a retrain anywhere above us reaches us down the flood tree. Each sync
// carries the sender's hops from the root. A router that loses its parent
// offers no hops and queries its neighbours, and it takes any neighbour that
// offers hops once every neighbour has answered, because by then none of
// them can still be its child. A router also leaves its parent for a
// neighbour nearer than that parent.

module lny_time_sync
  import lny_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic          [      TimeBits-1:0]      time_i,
    input  logic                                    time_valid_i,
    input  logic                                    other_load_i,
    input  logic                                    root_i,
    input  logic                                    flood_i,
    input  logic          [ PhaseFineBits-1:0]      cut_i,
    input  logic          [     MeshPorts-1:0]      link_up_i,
    input  logic          [     MeshPorts-1:0]      link_trained_i,
    input  clock_offset_t [     MeshPorts-1:0]      clock_offset_i,
    input  pad_step_t     [     MeshPorts-1:0]      pad_step_i,
    input  logic          [     MeshPorts-1:0][4:0] latency_i,
    output logic          [     MeshPorts-1:0]      sync_tx_valid_o,
    output sync_msg_t     [     MeshPorts-1:0]      sync_tx_msg_o,
    input  logic          [     MeshPorts-1:0]      sync_tx_ready_i,
    input  logic          [     MeshPorts-1:0]      sync_rx_valid_i,
    input  sync_msg_t     [     MeshPorts-1:0]      sync_rx_msg_i,
    output logic          [     MeshPorts-1:0][1:0] pad_adjust_o,
    output logic                                    load_o,
    output logic          [      TimeBits-1:0]      load_value_o,
    output logic                                    adopt_o,
    output logic signed   [ PhaseFineBits-1:0]      phase_o,
    output logic          [               2:0]      parent_o,
    output logic          [GenerationBits-1:0]      generation_o,
    output logic                                    received_o,
    output logic                                    lost_o,
    output logic                                    stepped_o
);

  localparam int PortBits = 2;
  localparam int AgeBits = 8;
  localparam int ExpectBits = 12;
  localparam int LowBits = 16;
  localparam int HighBits = TimeBits - LowBits;
  localparam int DistanceLowBits = 12;
  localparam int SectionBits = 16;
  localparam int Sections = TimeBits / SectionBits;
  localparam logic [2:0] ParentNone = 3'd7;
  localparam logic [HopBits-1:0] HopsNone = '1;
  localparam logic [HopBits-1:0] HopsOffered = HopsNone - 1'b1;
  localparam logic [1:0] AdjustLonger = 2'b01;
  localparam logic [1:0] AdjustShorter = 2'b10;
  localparam logic [DistanceLowBits-1:0] OneLate = DistanceLowBits'(1);
  localparam logic [DistanceLowBits-1:0] TwoLate = DistanceLowBits'(2);
  localparam logic [DistanceLowBits-1:0] OneEarly = '1;
  localparam logic [DistanceLowBits-1:0] TwoEarly = {{(DistanceLowBits - 1) {1'b1}}, 1'b0};
  localparam logic signed [PhaseFineBits:0] CycleFine = (PhaseFineBits + 1)'(256);

  typedef struct packed {
    logic [TimeBits-1:0]             time_value;
    logic [PhaseFineBits-1:0]        cut;
    logic [GenerationBits-1:0]       generation;
    logic [HopBits-1:0]              hops;
    logic [QueryBits-1:0]            query;
    logic [QueryBits-1:0]            echo;
    logic                            echo_valid;
    logic signed [PhaseFineBits-1:0] phase;
    logic signed [ExpectBits-1:0]    settled;
    logic signed [ExpectBits-1:0]    delay;
    logic [AgeBits-1:0]              age;
    logic [4:0]                      latency;
  } held_t;

  // A section of the distance, with the borrow out of its own difference on
  // top
  typedef logic [SectionBits:0] section_t;

  typedef struct packed {
    logic [PortBits-1:0]             port;
    logic [LowBits-1:0]              time_low;
    logic [HighBits-1:0]             time_high;
    logic signed [ExpectBits-1:0]    load_offset;
    section_t [Sections-1:0]         distance;
    logic [AgeBits:0]                arrival;
    logic signed [ExpectBits-1:0]    expected;
    logic signed [ExpectBits-1:0]    settled;
    logic signed [PhaseFineBits-1:0] phase;
    logic [PhaseFineBits-1:0]        cut;
    logic [GenerationBits-1:0]       generation;
    logic [HopBits-1:0]              hops;
    logic [QueryBits-1:0]            query;
    logic [QueryBits-1:0]            echo;
    logic                            echo_valid;
    logic                            offers;
    logic                            shorter;
  } stage_t;

  // Holding registers
  logic signed [    PhaseFineBits:0]      reach             [MeshPorts];
  logic        [      MeshPorts-1:0]      wrap;
  logic signed [     ExpectBits-1:0]      settled           [MeshPorts];
  logic        [      MeshPorts-1:0]      held_valid_q;
  held_t       [      MeshPorts-1:0]      held_q;
  logic        [      MeshPorts-1:0]      choice;
  logic                                   waiting;
  logic                                   stall;
  logic        [      MeshPorts-1:0]      grant;
  logic                                   granted;
  held_t                                  pick;
  logic        [       PortBits-1:0]      pick_port;

  // Stage one
  logic signed [     ExpectBits-1:0]      expected;
  logic                                   stage_valid_q;
  stage_t                                 stage_q;

  // Stage two
  logic        [       Sections-1:0]      section_zero;
  logic        [       Sections-1:1]      section_one;
  logic        [       Sections-1:1]      section_ones;
  logic        [       Sections-1:0]      borrow_in;
  logic        [       Sections-1:1]      joined_zero;
  logic        [       Sections-1:1]      joined_ones;
  logic        [    SectionBits-1:0]      top;
  logic                                   upper_zero;
  logic                                   upper_ones;
  logic                                   distance_negative;
  logic                                   distance_small;
  logic        [       TimeBits-1:0]      joined_distance;
  logic        [       TimeBits-1:0]      measured_distance;
  logic                                   measured_late;
  logic                                   measured_early;
  logic        [DistanceLowBits-1:0]      lateness;
  logic                                   slightly_off;
  logic signed [        LowBits+1:0]      load_low;
  logic        [       HighBits-1:0]      load_high;
  logic                                   newer;
  logic                                   is_new;
  logic                                   same_generation;
  logic                                   rederive;
  logic                                   drop;
  logic        [      MeshPorts-1:0]      answered;
  logic        [      MeshPorts-1:0]      awaiting_next;
  logic                                   complete;
  logic                                   attach;
  logic                                   follow;
  logic        [        HopBits-1:0]      hops_next;
  logic        [                2:0]      parent_next;
  logic                                   detach;
  logic                                   ask;
  logic                                   reply;
  logic                                   agrees;
  logic                                   changed;
  logic                                   answer;
  logic                                   load;
  logic                                   adopt;
  logic signed [     ExpectBits-1:0]      step_sign;

  // Flood state
  logic        [ GenerationBits-1:0]      generation_q;
  logic        [                2:0]      parent_q;
  logic        [        HopBits-1:0]      hops_q;
  logic        [      QueryBits-1:0]      query_q;
  logic        [      MeshPorts-1:0]      awaiting_q;
  logic        [      MeshPorts-1:0]      seen_valid_q;
  logic        [      MeshPorts-1:0][QueryBits-1:0] seen_q;
  logic signed [  PhaseFineBits-1:0]      phase_q;
  logic        [  PhaseFineBits-1:0]      cut_q;
  logic        [      MeshPorts-1:0]      send_q;
  logic        [      MeshPorts-1:0][1:0] adjust_q;

  function automatic logic is_newer(logic [GenerationBits-1:0] candidate,
                                    logic [GenerationBits-1:0] current);
    logic [GenerationBits-1:0] ahead;
    ahead = candidate - current;
    return (ahead != '0) && !ahead[GenerationBits-1];
  endfunction

  // Arrivals
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      for (int port = 0; port < MeshPorts; port++) begin
        if (sync_rx_valid_i[port] && (!held_valid_q[port] || grant[port])) begin
          held_valid_q[port] <= 1'b1;
        end else if (grant[port]) begin
          held_valid_q[port] <= 1'b0;
        end
      end
    end
  end

  // Phase in the root's window, taken on arrival so that it stays off the
  // path from the pick into stage one
  always_comb begin
    for (int port = 0; port < MeshPorts; port++) begin
      reach[port] = (PhaseFineBits + 1)'(sync_rx_msg_i[port].phase) +
          signed'({9'd0, unsigned'(clock_offset_i[port][7:0])});
      wrap[port] = reach[port] >= signed'({1'b0, sync_rx_msg_i[port].cut});
      settled[port] = signed'(ExpectBits'(wrap[port])) + ExpectBits'(signed'(pad_step_i[port]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < MeshPorts; port++) begin
      if (sync_rx_valid_i[port] && (!held_valid_q[port] || grant[port])) begin
        held_q[port].time_value <= sync_rx_msg_i[port].time_value;
        held_q[port].cut <= sync_rx_msg_i[port].cut;
        held_q[port].generation <= sync_rx_msg_i[port].generation;
        held_q[port].hops <= sync_rx_msg_i[port].hops;
        held_q[port].query <= sync_rx_msg_i[port].query;
        held_q[port].echo <= sync_rx_msg_i[port].echo;
        held_q[port].echo_valid <= sync_rx_msg_i[port].echo_valid;
        held_q[port].phase <= PhaseFineBits'(wrap[port] ? reach[port] - CycleFine : reach[port]);
        held_q[port].settled <= settled[port];
        held_q[port].delay <= settled[port] + signed'(ExpectBits'(latency_i[port]));
        held_q[port].age <= AgeBits'(1);
        held_q[port].latency <= latency_i[port];
      end else if (held_q[port].age != '1) begin
        held_q[port].age <= held_q[port].age + 1'b1;
      end
    end
  end

  assign received_o = |sync_rx_valid_i;
  assign lost_o     = |(sync_rx_valid_i & held_valid_q & ~grant);

  // Pick one. A load at the end of this cycle would make the distance stale,
  // so nothing is taken while stage two decides or a register load is due.
  // Waiting on the stage itself rather than on its decision keeps the 64-bit
  // compare out of the pick, at the cost of one sync every two cycles. The
  // stall applies to every link alike, so the arbiter chooses among the held
  // syncs alone and the stall only gates the grant. The pick then does not
  // wait for the stall.
  assign stall      = stage_valid_q || other_load_i;

  lny_rr_arb #(
      .Count(MeshPorts)
  ) u_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (held_valid_q),
      .priority_i('0),
      .advance_i (!stall),
      .grant_o   (choice),
      .granted_o (waiting)
  );

  assign grant   = choice & {MeshPorts{!stall}};
  assign granted = waiting && !stall;

  always_comb begin
    pick      = '0;
    pick_port = '0;
    for (int port = 0; port < MeshPorts; port++) begin
      if (choice[port]) begin
        pick      = held_q[port];
        pick_port = PortBits'(unsigned'(port));
      end
    end
  end

  // Stage one: expected arrival and the sender's distance
  assign expected = pick.delay + signed'(ExpectBits'(pick.age));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= granted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted) begin
      stage_q.port <= pick_port;
      stage_q.time_low <= pick.time_value[LowBits-1:0];
      stage_q.time_high <= pick.time_value[TimeBits-1:LowBits];
      stage_q.load_offset <= expected + ExpectBits'(3'sd2);
      for (int section = 0; section < Sections; section++) begin
        stage_q.distance[section] <= {1'b0, time_i[section*SectionBits+:SectionBits]} -
            {1'b0, pick.time_value[section*SectionBits+:SectionBits]};
      end
      stage_q.arrival <= (AgeBits + 1)'(pick.latency) + (AgeBits + 1)'(pick.age);
      stage_q.expected <= expected;
      stage_q.settled <= pick.settled;
      stage_q.phase <= pick.phase;
      stage_q.cut <= pick.cut;
      stage_q.generation <= pick.generation;
      stage_q.hops <= pick.hops;
      stage_q.query <= pick.query;
      stage_q.echo <= pick.echo;
      stage_q.echo_valid <= pick.echo_valid;
      stage_q.offers <= pick.hops < HopsOffered;
      // Outside stage two our hops only move to none, on a detach, and the
      // pick waits while stage two is full, so this compare still holds in
      // stage two while we have hops
      stage_q.shorter <= {1'b0, pick.hops} + 1'b1 < {1'b0, hops_q};
    end
  end

  // Stage two: join the sections
  // Each section of the distance is its plain difference less the borrow
  // from below. We never form that 64-bit sum, because synthesis makes one
  // ripple chain of it. Stage two only asks whether the bits above the low
  // ones are all zeros or all ones, and for the sign, and equality tests on
  // the plain differences answer that.
  assign section_zero[0] = stage_q.distance[0][SectionBits-1:0] == '0;
  assign borrow_in[0] = 1'b0;

  for (genvar section = 1; section < Sections; section++) begin : g_join
    assign section_zero[section] = stage_q.distance[section][SectionBits-1:0] == '0;
    assign section_one[section] = stage_q.distance[section][SectionBits-1:0] == SectionBits'(1'b1);
    assign section_ones[section] = stage_q.distance[section][SectionBits-1:0] == '1;
    assign borrow_in[section] = stage_q.distance[section-1][SectionBits] ||
        (borrow_in[section-1] && section_zero[section-1]);
    assign joined_zero[section] = borrow_in[section] ? section_one[section] : section_zero[section];
    assign joined_ones[section] = borrow_in[section] ? section_zero[section] : section_ones[section];
  end

  assign top = stage_q.distance[Sections-1][SectionBits-1:0];
  assign upper_zero = stage_q.distance[0][SectionBits-1:DistanceLowBits] == '0 && &joined_zero;
  assign upper_ones = stage_q.distance[0][SectionBits-1:DistanceLowBits] == '1 && &joined_ones;
  assign distance_negative = top[SectionBits-1] ^
      (borrow_in[Sections-1] && top[SectionBits-2:0] == '0);

  // Stage two: decide
  // The measured lateness is distance minus arrival, a small number unless
  // our time is far off. Only its sign is used, so we compare the low bits
  // and look at the rest whole.
  assign distance_small = upper_zero;
  assign measured_late = distance_small ?
      (stage_q.distance[0][DistanceLowBits-1:0] > DistanceLowBits'(stage_q.arrival)) :
      !distance_negative;
  assign measured_early = distance_small ?
      (stage_q.distance[0][DistanceLowBits-1:0] < DistanceLowBits'(stage_q.arrival)) :
      distance_negative;
  assign lateness = stage_q.distance[0][DistanceLowBits-1:0] - DistanceLowBits'(stage_q.arrival);
  assign slightly_off = distance_small && (lateness == OneLate || lateness == TwoLate ||
      lateness == OneEarly || lateness == TwoEarly);
  assign agrees = (stage_q.expected[ExpectBits-1] ? upper_ones : upper_zero) &&
      stage_q.distance[0][ExpectBits-1:0] == unsigned'(stage_q.expected);
  assign newer = is_newer(stage_q.generation, generation_q);
  assign is_new = !root_i && (!time_valid_i || newer);

  // Our parent's sync of our generation, worked out again. A parent that
  // offers no hops has lost its own parent, and we leave it.
  assign same_generation = stage_q.generation == generation_q;
  assign rederive = !root_i && time_valid_i && same_generation &&
      ({1'b0, stage_q.port} == parent_q);
  assign drop = stage_valid_q && rederive && !stage_q.offers;

  // Answers to our query. Each neighbour echoes the last query number it
  // took from us, and a link that goes down answers for its neighbour.
  for (genvar port = 0; port < MeshPorts; port++) begin : g_answered
    assign answered[port] = stage_valid_q && stage_q.port == PortBits'(unsigned'(port)) &&
        stage_q.echo_valid && stage_q.echo == query_q;
  end

  assign awaiting_next = awaiting_q & link_up_i & ~answered;
  assign complete = awaiting_next == '0;

  // Without a parent we take any neighbour that offers hops once every
  // neighbour has answered, and we leave our parent for a neighbour that is
  // nearer than the parent. Until the answers are in, a child of ours could
  // still offer hops that lead back to us.
  assign attach = !root_i && time_valid_i && same_generation && link_up_i[stage_q.port] &&
      ({1'b0, stage_q.port} != parent_q) && stage_q.offers &&
      (parent_q == ParentNone ? hops_q == HopsNone && complete : stage_q.shorter);
  assign follow = (rederive && stage_q.offers) || attach;
  assign hops_next = stage_q.offers ? stage_q.hops + 1'b1 : HopsNone;
  assign parent_next = stage_q.offers ? {1'b0, stage_q.port} : ParentNone;

  assign changed = !agrees || stage_q.phase != phase_q || stage_q.cut != cut_q ||
      hops_next != hops_q;
  assign load = stage_valid_q && ((is_new && !(time_valid_i && agrees)) || (follow && !agrees));
  assign adopt = stage_valid_q && (is_new || (follow && (changed || attach)));

  // We leave a parent that offers no hops, and one whose link went down,
  // because a reset router behind that link can take its time from us
  assign detach = !root_i && !adopt && parent_q != ParentNone &&
      (drop || !link_up_i[parent_q[PortBits-1:0]]);

  // Once the answers are in, and after a new generation without hops, we
  // query again, so that every neighbour sends what it offers now
  assign ask = (awaiting_q != '0 && complete) || (stage_valid_q && is_new && !stage_q.offers);

  // We answer every new query, and the first sync after the link came up
  assign reply = stage_valid_q && (time_valid_i || root_i) && link_up_i[stage_q.port] &&
      (!seen_valid_q[stage_q.port] || stage_q.query != seen_q[stage_q.port]);

  // A sync of our generation that shows one or two cycles off has stepped
  // our pad, and the sender's pad is most likely off the other way, so we
  // send one back for it to measure. Larger errors are left alone, because
  // a pad that has reached its end would keep two routers trading syncs.
  assign answer = stage_valid_q && time_valid_i && !adopt &&
      (stage_q.generation == generation_q) && slightly_off && link_up_i[stage_q.port];

  // After a load the arrival sits wrap + step cycles late
  always_comb begin
    step_sign = '0;
    if (load) begin
      step_sign = stage_q.settled;
    end else if (measured_early) begin
      step_sign = -ExpectBits'(1);
    end else if (measured_late) begin
      step_sign = ExpectBits'(1);
    end
  end

  assign load_o   = load;
  // Load value, with the carry into the high part chosen between the high
  // part and its neighbours, so that no 64-bit adder sits in front of the
  // time register
  assign load_low = signed'({2'b00, stage_q.time_low}) + (LowBits + 2)'(stage_q.load_offset);

  always_comb begin
    load_high = stage_q.time_high;
    if (load_low[LowBits+1]) load_high = stage_q.time_high - 1'b1;
    else if (load_low[LowBits]) load_high = stage_q.time_high + 1'b1;
  end

  assign load_value_o = {load_high, load_low[LowBits-1:0]};
  assign adopt_o = adopt;

  // Flood state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
      parent_q     <= ParentNone;
      hops_q       <= HopsNone;
      phase_q      <= '0;
      cut_q        <= PhaseFineBits'(128);
      send_q       <= '0;
      adjust_q     <= '0;
      query_q      <= '0;
      awaiting_q   <= '0;
      seen_valid_q <= '0;
      seen_q       <= '0;
    end else begin
      adjust_q <= '0;
      for (int port = 0; port < MeshPorts; port++) begin
        if (sync_tx_ready_i[port]) send_q[port] <= 1'b0;
        if (link_trained_i[port] && (time_valid_i || root_i)) send_q[port] <= 1'b1;
      end

      // Query numbers taken from each neighbour
      if (stage_valid_q) begin
        seen_q[stage_q.port]       <= stage_q.query;
        seen_valid_q[stage_q.port] <= 1'b1;
      end
      for (int port = 0; port < MeshPorts; port++) begin
        if (!link_up_i[port]) seen_valid_q[port] <= 1'b0;
      end

      awaiting_q <= awaiting_next;
      if (ask) begin
        query_q <= query_q + 1'b1;
        send_q  <= link_up_i;
      end

      // The root sends the cut of its own flood, so a CUT write waits for
      // the next flood
      if (flood_i) begin
        generation_q <= generation_q + 1'b1;
        parent_q     <= ParentNone;
        hops_q       <= '0;
        phase_q      <= '0;
        cut_q        <= cut_i;
        send_q       <= link_up_i;
        awaiting_q   <= '0;
      end else if (adopt) begin
        generation_q <= stage_q.generation;
        parent_q     <= parent_next;
        hops_q       <= hops_next;
        phase_q      <= stage_q.phase;
        cut_q        <= stage_q.cut;
        send_q       <= link_up_i;
        awaiting_q   <= '0;
      end else if (detach) begin
        parent_q   <= ParentNone;
        hops_q     <= HopsNone;
        query_q    <= query_q + 1'b1;
        awaiting_q <= link_up_i;
        send_q     <= link_up_i;
      end else if (stage_valid_q && root_i && newer) begin
        generation_q <= stage_q.generation;
      end
      if (answer || reply) send_q[stage_q.port] <= 1'b1;

      if (stage_valid_q && step_sign > 0) adjust_q[stage_q.port] <= AdjustShorter;
      if (stage_valid_q && step_sign < 0) adjust_q[stage_q.port] <= AdjustLonger;
    end
  end

  assign stepped_o = |adjust_q;

  // Outgoing syncs
  for (genvar port = 0; port < MeshPorts; port++) begin : g_send
    assign sync_tx_valid_o[port] = send_q[port];
    assign sync_tx_msg_o[port] = '{
            time_value: time_i,
            phase: root_i ? PhaseFineBits'(0) : phase_q,
            cut: cut_q,
            generation: generation_q,
            hops: root_i ? HopBits'(0) : hops_q,
            query: query_q,
            echo: seen_q[port],
            echo_valid: seen_valid_q[port],
            reserved: '0,
            kind: CTRL_SYNC
        };
  end

  assign pad_adjust_o = adjust_q;
  assign phase_o      = root_i ? PhaseFineBits'(0) : phase_q;
  assign parent_o     = parent_q;
  assign generation_o = generation_q;

  // Assertions
  function automatic logic [TimeBits-1:0] joined(section_t [Sections-1:0] sections);
    logic [TimeBits-1:0] value;
    value = '0;
    for (int section = 0; section < Sections; section++) begin
      value = value + (TimeBits'(sections[section][SectionBits-1:0]) << (section * SectionBits));
      if (section < Sections - 1) begin
        value = value - (TimeBits'(sections[section][SectionBits]) << ((section + 1) * SectionBits));
      end
    end
    return value;
  endfunction

  // No load falls between the pick and stage two, so our time has stepped
  // by exactly one since the distance was taken
  assign joined_distance   = joined(stage_q.distance);
  assign measured_distance = time_i - 1'b1 - {stage_q.time_high, stage_q.time_low};

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> joined_distance == measured_distance)
  else $error("lny_time_sync: distance sections do not join to the distance");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> upper_zero == (joined_distance[TimeBits-1:DistanceLowBits] == '0))
  else $error("lny_time_sync: high distance bits misjudged");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> distance_negative == joined_distance[TimeBits-1])
  else $error("lny_time_sync: distance sign misjudged");

  // Parameter check
  if (ExpectBits != DistanceLowBits || TimeBits % SectionBits != 0) begin : g_width_check
    $error("lny_time_sync: the expected arrival must be as wide as the low distance bits");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("lny_time_sync: more than one sync taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) granted |-> !load_o && !other_load_i)
  else $error("lny_time_sync: sync taken in a load cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> stage_q.phase >= signed'(stage_q.cut) - signed'(PhaseFineBits'(256)) &&
      stage_q.phase < signed'(stage_q.cut))
  else $error("lny_time_sync: phase outside the window");

  // Only a flood, a new sync or the root's catching up moves the generation
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flood_i && !(stage_valid_q && (is_new || (root_i && newer))) |=> $stable(
      generation_q
  ))
  else $error("lny_time_sync: generation moved by a re-derivation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> !load_o && !is_new)
  else $error("lny_time_sync: answer to a sync that was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && !root_i && hops_q != HopsNone |->
      stage_q.shorter == ({1'b0, stage_q.hops} + 1'b1 < {1'b0, hops_q}))
  else $error("lny_time_sync: hops moved between the pick and stage two");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && attach |-> stage_q.offers &&
      (parent_q == ParentNone ? awaiting_next == '0 : hops_next < hops_q))
  else $error("lny_time_sync: parent taken before the answers or not nearer");

  // A query is open only while we have no parent, and a detach and an ask
  // never fall together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awaiting_q != '0 |-> parent_q == ParentNone && hops_q == HopsNone)
  else $error("lny_time_sync: query open while attached");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(detach && ask))
  else $error("lny_time_sync: detach and ask together");

endmodule
