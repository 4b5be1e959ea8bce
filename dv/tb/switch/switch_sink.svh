// Downstream receiver of one output: backpressure, credit return and the
// credit-rule check

class switch_sink;
  localparam int History = 4;

  int                  port;
  virtual tb_switch_if vif;
  switch_model         model;
  switch_scoreboard    sb;

  // Knobs
  int                  ready_rate;
  bit                  ready_low;
  int                  credit_rate;
  int                  credit_delay_min;
  int                  credit_delay_max;
  bit                  withhold;
  bit                  quiet_credits;

  // Flits held downstream, with the cycle each may be credited
  longint              release_at[VcCount][$];

  // The switch's view of this output, replayed two cycles late
  int                  view[VcCount];
  bit                  ready_sent[History];
  int                  credit_sent[History];
  bit                  reload_sent[History];
  int                  reload_value[History][VcCount];
  bit                  link_sent[History];

  // Reload request from a test. Ready is held low in the reload cycle and
  // the two before it, as the link holds it, so no grant is in flight that
  // the occupancy misses. The link can come up with the reload.
  int                  reload_countdown;
  bit                  raise_link;

  int                  received;
  longint              first_cycle;
  longint              last_cycle;

  function new(int port_value, virtual tb_switch_if vif_value, switch_model model_value,
               switch_scoreboard sb_value);
    port = port_value;
    vif = vif_value;
    model = model_value;
    sb = sb_value;
    ready_rate = 100;
    credit_rate = 100;
    credit_delay_min = 0;
    credit_delay_max = 0;
    reset();
  endfunction

  function void reset();
    foreach (release_at[v]) release_at[v].delete();
    foreach (view[v]) view[v] = 0;
    foreach (ready_sent[i]) begin
      ready_sent[i] = 1'b1;
      credit_sent[i] = -1;
      reload_sent[i] = 1'b0;
      link_sent[i] = 1'b1;
    end
    reload_countdown = 0;
    raise_link = 1'b0;
    ready_low = 1'b0;
    withhold = 1'b0;
    quiet_credits = 1'b0;
    received = 0;
  endfunction

  function int held(int vc);
    return release_at[vc].size();
  endfunction

  function int held_total();
    int count = 0;
    foreach (release_at[v]) count += release_at[v].size();
    return count;
  endfunction

  // Free slots without returning their credits, as if the credits were lost
  function void lose_credits(int vc, int count);
    repeat (count) if (release_at[vc].size() != 0) void'(release_at[vc].pop_front());
  endfunction

  function void request_reload(bit bring_up = 1'b0);
    reload_countdown = 3;
    raise_link = bring_up;
  endfunction

  // A link that goes down loses what it holds, and it discards what it is
  // sent until it comes up again
  function bit link_up();
    return port == PORT_L || vif.link_up[port];
  endfunction

  function void link_lost();
    foreach (release_at[v]) release_at[v].delete();
  endfunction

  function bit send_allowed(int vc);
    int shared;
    // The NI's scheduled buffer holds the allocator's share and the bypass's
    if (port == PORT_L) return view[vc] < (vc == VcSched ? 2 * NiEjectDepth : NiEjectDepth);
    shared = 0;
    foreach (view[v]) if (view[v] > model.reserve[v]) shared += view[v] - model.reserve[v];
    return view[vc] < model.reserve[vc] || shared < model.pool();
  endfunction

  function void drive(bit ready, credit_t credit, bit reload, vc_occupancy_t occupancy);
    if (port == PORT_L) begin
      vif.eject_credit = credit;
    end else begin
      vif.out_ready[port] = ready;
      vif.credit_in[port] = credit;
      vif.reload[port] = reload;
      vif.reload_occupancy[port] = occupancy;
      if (reload && raise_link) begin
        vif.link_up[port] = 1'b1;
        model.link_up[port] = 1'b1;
        raise_link = 1'b0;
      end
    end
  endfunction

  function void drive_idle();
    drive(1'b1, '0, 1'b0, '0);
  endfunction

  function void step(longint cycle);
    bit            valid;
    flit_t         flit;
    int            grant;
    int            vc;
    bit            ready;
    credit_t       credit;
    int            choices[$];
    vc_occupancy_t occupancy;
    bit            reload_now;

    // Flit out now was granted two cycles ago
    grant = int'((cycle + History - 2) % History);
    valid = port == PORT_L ? vif.eject_valid : vif.out_valid[port];
    flit = port == PORT_L ? vif.eject_flit : vif.out_flit[port];
    vc = -1;
    if (valid) begin
      vc = int'(flit.vc);
      if (vc >= VcCount) begin
        fail($sformatf("output %s: flit on VC %0d", port_name(port), vc));
        vc = -1;
      end else begin
        if (!ready_sent[grant])
          fail($sformatf("output %s: flit granted in a cycle with out_ready_i low", port_name(port)));
        if (link_sent[grant] && !send_allowed(vc))
          fail($sformatf("output %s: flit on VC %0d without a credit (%0d held, reserve %0d)",
                         port_name(port), vc, view[vc], model.reserve[vc]));
        sb.receive(port, flit, cycle);
        if (link_up())
          release_at[vc].push_back(cycle + longint'($urandom_range(credit_delay_max,
                                                                   credit_delay_min)));
        if (received == 0) first_cycle = cycle;
        last_cycle = cycle;
        received++;
      end
    end

    // Replay the grant cycle on the switch's counters, which stay at zero
    // from the cycle after the link went down until a reload
    if (reload_sent[grant]) begin
      foreach (view[v]) view[v] = reload_value[grant][v];
      if (vc >= 0) view[vc]++;
    end else begin
      if (vc >= 0) view[vc]++;
      if (credit_sent[grant] >= 0) view[credit_sent[grant]]--;
      if (!link_sent[(grant + History - 1) % History]) foreach (view[v]) view[v] = 0;
    end

    // This cycle's ready, credit and reload
    reload_now = reload_countdown == 1;
    ready = !ready_low && reload_countdown == 0 && $urandom_range(99) < ready_rate;
    if (reload_countdown > 0) reload_countdown--;
    credit = '0;
    if (reload_now) begin
      foreach (occupancy[v]) occupancy[v] = occupancy_t'(release_at[v].size());
    end else begin
      occupancy = '0;
      if (!withhold && !quiet_credits && $urandom_range(99) < credit_rate) begin
        foreach (release_at[v]) if (release_at[v].size() != 0 && release_at[v][0] <= cycle)
          choices.push_back(v);
        if (choices.size() != 0) begin
          vc = choices[$urandom_range(choices.size() - 1)];
          void'(release_at[vc].pop_front());
          credit.valid = 1'b1;
          credit.vc = vc_t'(vc);
        end
      end
    end
    drive(ready, credit, reload_now, occupancy);

    grant = int'(cycle % History);
    ready_sent[grant] = port == PORT_L ? 1'b1 : ready;
    credit_sent[grant] = credit.valid ? int'(credit.vc) : -1;
    reload_sent[grant] = reload_now;
    link_sent[grant] = link_up();
    foreach (occupancy[v]) reload_value[grant][v] = int'(occupancy[v]);
  endfunction
endclass
