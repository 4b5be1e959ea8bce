// Reference model of one direction: delivery order, latency, packets and credits

class tb_link_flit_record;
  flit_t  flit;
  longint index;
  real    presented;
  bit     losable;
endclass

class tb_link_sync_record;
  sync_msg_t message;
  real       presented;
  bit        losable;
endclass

class tb_link_reference;

  string              name;
  int                 sender;
  int                 receiver;

  // The receiving side went down and has not come up since, so nothing
  // presented now can reach it
  bit                 receiver_down;
  tb_link_clock       clock;
  tb_link_scoreboard  board;

  // Latency in force, and the other legal value while a pad change is pending
  int  latency;
  int  trained_latency;
  int  next_latency;
  int  old_latency;
  real old_until;
  int  pad_target;
  bit  pad_pending;

  // Flits and syncs presented upstream and not yet delivered
  tb_link_flit_record expected[$];
  tb_link_sync_record syncs[$];
  longint             next_index;

  // Packet state at each end
  bit tx_open[VcCount];
  bit tx_discarding[VcCount];
  bit rx_open[VcCount];

  // Credit ledger of the sender's counters
  int in_flight[VcCount];
  int credits_flight[VcCount];
  int discard_credits[VcCount];
  bit awaiting_reload;
  int peak_since_down[VcCount];
  int returned_unsent[VcCount];

  // Back-to-back delivery chain and the periods that may delay a flit
  real last_arrival;
  bit  chain;
  real disturbed_from[$];
  real disturbed_to[$];
  bit  open_disturbance;
  real open_from;
  real faulted_from[$];
  real faulted_to[$];

  // Statistics
  int  presented_count;
  int  delivered;
  int  lost;
  int  discarded;
  int  poisoned;
  int  late;
  int  on_time;
  int  syncs_delivered;
  int  credits_returned;
  longint delivered_vc[VcCount];

  function new(string name, int sender, tb_link_clock clock, tb_link_scoreboard board);
    this.name     = name;
    this.sender   = sender;
    this.receiver = 1 - sender;
    this.clock    = clock;
    this.board    = board;
    latency         = LatencyMin;
    trained_latency = LatencyMin;
    next_index      = 0;
    reset_state();
  endfunction

  function void reset_state();
    foreach (tx_open[v]) begin
      tx_open[v]         = 1'b0;
      tx_discarding[v]   = 1'b0;
      rx_open[v]         = 1'b0;
      in_flight[v]       = 0;
      credits_flight[v]  = 0;
      discard_credits[v] = 0;
      peak_since_down[v] = 0;
      returned_unsent[v] = 0;
    end
    chain           = 1'b0;
    awaiting_reload = 1'b1;
    receiver_down   = 1'b0;
  endfunction

  function void set_latency(int value);
    latency         = value;
    trained_latency = value;
    next_latency    = value;
    old_latency     = value;
    old_until       = 0.0;
    pad_pending     = 1'b0;
  endfunction

  // Periods in which faults, syncs or training may hold flits back
  function void disturb(real from, real to);
    disturbed_from.push_back(from);
    disturbed_to.push_back(to);
    while (disturbed_to.size() > 64) begin
      void'(disturbed_from.pop_front());
      void'(disturbed_to.pop_front());
    end
  endfunction

  function void begin_disturbance(real now);
    if (!open_disturbance) begin
      open_disturbance = 1'b1;
      open_from        = now;
    end
  endfunction

  function void end_disturbance(real now, real tail);
    if (open_disturbance) begin
      disturb(open_from, now + tail);
      faulted_from.push_back(open_from);
      faulted_to.push_back(now + tail);
      if (faulted_to.size() > 64) begin
        void'(faulted_from.pop_front());
        void'(faulted_to.pop_front());
      end
      open_disturbance = 1'b0;
    end
  endfunction

  // Faults, trainings and resets only: the periods in which a sync may be lost
  function bit faulted(real from, real to);
    if (open_disturbance && open_from <= to) return 1'b1;
    foreach (faulted_from[i]) begin
      if (faulted_from[i] <= to && faulted_to[i] >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit disturbed(real from, real to);
    if (open_disturbance && open_from <= to) return 1'b1;
    foreach (disturbed_from[i]) begin
      if (disturbed_from[i] <= to && disturbed_to[i] >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function string flit_text(flit_t flit);
    return $sformatf("vc %0d head %0d tail %0d tag %0h", flit.vc, flit.head, flit.tail, flit.data[63:0]);
  endfunction

  // Sender side

  // Returns 1 when the flit is to be discarded by the link, so its credit comes back on credit_o
  function bit present(flit_t flit, real when, bit sender_up);
    bit discard;
    bit best_effort;
    best_effort = flit.vc != VcSched;
    presented_count++;
    discard = !sender_up || (best_effort && tx_discarding[flit.vc]);

    // A head discarded while down takes the rest of its packet with it
    if (best_effort) begin
      if (flit.head && !flit.tail) tx_discarding[flit.vc] = discard;
      if (flit.tail) tx_discarding[flit.vc] = 1'b0;
      tx_open[flit.vc] = !flit.tail;
    end

    if (discard) begin
      discarded++;
      discard_credits[flit.vc]++;
    end else begin
      tb_link_flit_record record;
      record           = new();
      record.flit      = flit;
      record.index     = next_index++;
      record.presented = when;
      record.losable   = receiver_down;
      expected.push_back(record);
      in_flight[flit.vc]++;
    end
    return discard;
  endfunction

  function void present_sync(sync_msg_t message, real when);
    tb_link_sync_record record;
    record           = new();
    record.message   = message;
    record.presented = when;
    record.losable   = 1'b0;
    syncs.push_back(record);
  endfunction

  // Flits still owed may be lost from here on
  function void link_down(int side);
    foreach (expected[i]) expected[i].losable = 1'b1;
    foreach (syncs[i]) syncs[i].losable = 1'b1;
    if (side == receiver) receiver_down = 1'b1;
    if (side == sender) begin
      foreach (tx_open[v]) begin
        if (tx_open[v]) tx_discarding[v] = 1'b1;
      end
    end
    chain           = 1'b0;
    awaiting_reload = 1'b1;
    foreach (peak_since_down[v]) peak_since_down[v] = 0;
    foreach (returned_unsent[v]) returned_unsent[v] = 0;
  endfunction

  // The sender's router was reset
  function void sender_reset();
    link_down(sender);
    foreach (tx_open[v]) begin
      tx_open[v]         = 1'b0;
      tx_discarding[v]   = 1'b0;
      discard_credits[v] = 0;
    end
  endfunction

  // The receiver's router was reset, emptying its input buffer
  function void receiver_reset();
    link_down(receiver);
    foreach (rx_open[v]) rx_open[v] = 1'b0;
  endfunction

  // Receiver side

  // Quantized codes allow 2/64 either way, and training cannot see half the
  // difference between the two flights
  function real tolerance();
    real skew;
    skew = real'(clock.flight[0] - clock.flight[1]) / (2.0 * clock.period);
    if (skew < 0) skew = -skew;
    return 2.0 / 64.0 + skew;
  endfunction

  // Flits presented before the latest training may still follow the one before it
  function real lateness(real presented, real arrived, int cycles);
    real x_new;
    real x_old;
    x_new = (arrived - presented) / clock.period - cycles - clock.drift_since_training(receiver);
    if (presented >= clock.mark_time[receiver]) return x_new;
    x_old = (arrived - presented) / clock.period - cycles - clock.drift_since_previous(receiver);
    if (x_old >= -tolerance() && x_old < 1.0 + tolerance()) return x_old;
    return x_new > x_old ? x_old : x_new;
  endfunction

  function bit within_rule(real presented, real arrived, int cycles);
    real x;
    x = lateness(presented, arrived, cycles);
    return x >= -tolerance() && x < 1.0 + tolerance();
  endfunction

  function void receive(flit_t flit, real when);
    tb_link_flit_record record;
    bit                 best_effort;
    best_effort = flit.vc != VcSched;

    if (flit.vc >= VcCount) begin
      board.fail($sformatf("%s: flit on VC %0d, which does not exist", name, flit.vc));
      return;
    end

    // Poisoned tail: head and tail inside an open best-effort packet
    if (best_effort && flit.head && flit.tail && rx_open[flit.vc]) begin
      poisoned++;
      board.saw("poisoned tail");
      if (flit.data != '0) board.fail($sformatf("%s: poisoned tail on VC %0d with nonzero data", name, flit.vc));
      for (int i = 0; i < expected.size(); i++) begin
        if (expected[i].flit.vc == flit.vc) begin
          if (expected[i].flit.head) break;
          if (!expected[i].losable) begin
            board.fail($sformatf("%s: poisoned tail on VC %0d while flit %0d of the packet is still owed",
                                 name, flit.vc, expected[i].index));
          end
          in_flight[flit.vc]--;
          lost++;
          expected.delete(i);
          i--;
        end
      end
      rx_open[flit.vc] = 1'b0;
      return;
    end

    // Flits lost at a link-down come off the front, in order
    while (expected.size() > 0 && expected[0].losable && !same_flit(expected[0].flit, flit)) begin
      in_flight[expected[0].flit.vc]--;
      lost++;
      void'(expected.pop_front());
    end

    // A flit owed ahead of this one is lost: report it once and resynchronize
    if (expected.size() == 0 || !same_flit(expected[0].flit, flit)) begin
      int found;
      found = -1;
      foreach (expected[i]) begin
        if (same_flit(expected[i].flit, flit)) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        board.fail($sformatf("%s: unexpected flit %s (duplicate or corrupted), %s", name, flit_text(flit),
                             expected.size() == 0 ? "nothing was owed" :
                             $sformatf("owed %s (index %0d)", flit_text(expected[0].flit), expected[0].index)));
        return;
      end
      board.fail($sformatf("%s: %0d flits lost before %s (index %0d), the first %s (index %0d)", name, found,
                           flit_text(flit), expected[found].index, flit_text(expected[0].flit), expected[0].index));
      // Excuse the delay the loss may have caused, so it is reported once
      disturb(expected[0].presented, when);
      repeat (found) begin
        in_flight[expected[0].flit.vc]--;
        lost++;
        void'(expected.pop_front());
      end
    end

    record = expected.pop_front();
    in_flight[flit.vc]--;
    delivered++;
    delivered_vc[flit.vc]++;

    // Packet framing at the receiver
    if (best_effort) begin
      if (flit.head && rx_open[flit.vc]) board.fail($sformatf("%s: head inside an open packet on VC %0d", name, flit.vc));
      if (!flit.head && !rx_open[flit.vc]) board.fail($sformatf("%s: body or tail outside a packet on VC %0d", name, flit.vc));
      rx_open[flit.vc] = !flit.tail;
    end

    check_latency(record, flit, when);
  endfunction

  // The scheduled VC's tail is the late mark, which the link may set
  function bit same_flit(flit_t sent, flit_t seen);
    if (sent.vc == VcSched && seen.vc == VcSched) begin
      return sent.head == seen.head && sent.data == seen.data && (seen.tail || !sent.tail);
    end
    return sent == seen;
  endfunction

  function void check_latency(tb_link_flit_record record, flit_t flit, real when);
    bit  ok_now;
    bit  ok_alt;
    bit  back_to_back;
    bit  was_late;
    real x;

    if (record.losable) begin
      chain        = 1'b1;
      last_arrival = when;
      return;
    end

    ok_now = within_rule(record.presented, when, latency) ||
             (record.presented < old_until && within_rule(record.presented, when, old_latency));
    ok_alt = pad_pending && within_rule(record.presented, when, pad_target);
    if (ok_alt && !ok_now) begin
      latency     = pad_target;
      pad_pending = 1'b0;
      ok_now      = 1'b1;
    end
    x = lateness(record.presented, when, latency);
    back_to_back = chain && (when - last_arrival) < 1.5 * clock.period;

    if (x < -tolerance() && !(pad_pending && lateness(record.presented, when, pad_target) >= -tolerance()) &&
        !(record.presented < old_until && lateness(record.presented, when, old_latency) >= -tolerance())) begin
      board.fail($sformatf("%s: flit %0d early, %0.3f cycles against L = %0d (%s)",
                           name, record.index, x, latency, clock.describe()));
    end else if (ok_now) begin
      on_time++;
    end else if (back_to_back || disturbed(record.presented, when)) begin
      late++;
    end else begin
      board.fail($sformatf("%s: flit %0d late by %0.3f cycles against L = %0d with no stall, replay or sync (%s)",
                           name, record.index, x, latency, clock.describe()));
    end

    // A scheduled flit carries tail exactly when it waited in the link. A flit
    // presented before the latest retrain is judged against the L it was sent under.
    if (record.presented < old_until) x = lateness(record.presented, when, old_latency);
    was_late = x >= 1.0 + tolerance();
    if (flit.vc == VcSched && !record.flit.tail) begin
      if (was_late && !flit.tail) begin
        board.fail($sformatf("%s: scheduled flit %0d arrived %0.3f cycles late against L = %0d without the late mark",
                             name, record.index, x, record.presented < old_until ? old_latency : latency));
      end
      if (x < 1.0 - tolerance() && flit.tail) begin
        board.fail($sformatf("%s: scheduled flit %0d on time but marked late", name, record.index));
      end
    end

    chain        = 1'b1;
    last_arrival = when;
  endfunction

  function void receive_sync(sync_msg_t message, real when);
    int found;
    while (syncs.size() > 0 && syncs[0].losable && syncs[0].message != message) void'(syncs.pop_front());
    found = -1;
    foreach (syncs[i]) begin
      if (syncs[i].message == message) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      board.fail($sformatf("%s: unexpected sync message, time %0h", name, message.time_value));
      return;
    end
    // A sync is not sequenced, so one that met a fault may be gone
    for (int i = 0; i < found; i++) begin
      if (!faulted(syncs[i].presented, syncs[i].presented + (latency + 2) * clock.period)) begin
        board.fail($sformatf("%s: sync with time %0h lost on a clean link", name, syncs[i].message.time_value));
      end
    end
    repeat (found) void'(syncs.pop_front());
    if (!syncs[0].losable && !within_rule(syncs[0].presented, when, latency) &&
        !(syncs[0].presented < old_until && within_rule(syncs[0].presented, when, old_latency)) &&
        !(pad_pending && within_rule(syncs[0].presented, when, pad_target))) begin
      board.fail($sformatf("%s: sync arrived %0.3f cycles off against L = %0d", name,
                           lateness(syncs[0].presented, when, latency), latency));
    end
    syncs_delivered++;
    void'(syncs.pop_front());
  endfunction

  // A training applies LATENCY as written, and flits presented before it may keep the old value
  function void retrained(real now);
    old_latency     = latency;
    old_until       = now;
    trained_latency = next_latency;
    latency         = next_latency;
    pad_pending     = 1'b0;
    chain           = 1'b0;
  endfunction

  function void pad_request(int step);
    int base;
    base        = pad_pending ? pad_target : latency;
    pad_target  = base + step;
    pad_pending = 1'b1;
  endfunction

  // Credits

  function void credit_issued(int vc);
    credits_flight[vc]++;
  endfunction

  function void credit_returned(int vc, bit sender_up);
    credits_returned++;
    // Flits still queued in TX at a link-down may come back as discards too
    if (!sender_up || awaiting_reload) begin
      if (discard_credits[vc] > 0) discard_credits[vc]--;
      else if (credits_flight[vc] > 0) credits_flight[vc]--;
      else if (returned_unsent[vc] < in_flight[vc]) returned_unsent[vc]++;
      else board.fail($sformatf("%s: credit on VC %0d with none owed (link down)", name, vc));
      return;
    end
    if (credits_flight[vc] > 0) credits_flight[vc]--;
    else if (discard_credits[vc] > 0) discard_credits[vc]--;
    else board.fail($sformatf("%s: credit on VC %0d with none owed", name, vc));
  endfunction

  function void note_occupancy(int vc, int occupancy);
    if (occupancy > peak_since_down[vc]) peak_since_down[vc] = occupancy;
  endfunction

  // The sender's counters load from the reported occupancy
  function void reload(vc_occupancy_t reported, int occupancy[VcCount]);
    for (int i = 0; i < expected.size(); i++) begin
      if (expected[i].losable) begin
        in_flight[expected[i].flit.vc]--;
        lost++;
        expected.delete(i);
        i--;
      end
    end
    foreach (syncs[i]) begin
      if (!syncs[i].losable) board.fail($sformatf("%s: sync owed at credit reload", name));
    end
    syncs.delete();
    foreach (credits_flight[v]) begin
      if (discard_credits[v] != 0) begin
        board.fail($sformatf("%s: %0d credits of discarded flits on VC %0d not returned before reload",
                             name, discard_credits[v], v));
      end
      if (in_flight[v] != 0) begin
        board.fail($sformatf("%s: %0d flits on VC %0d presented while up and still owed at reload",
                             name, in_flight[v], v));
      end
      if (int'(reported[v]) < occupancy[v]) begin
        board.fail($sformatf("%s: reload reports %0d on VC %0d, the buffer holds %0d",
                             name, reported[v], v, occupancy[v]));
      end
      if (int'(reported[v]) > peak_since_down[v] && int'(reported[v]) > occupancy[v]) begin
        board.fail($sformatf("%s: reload reports %0d on VC %0d, above the %0d held since the link-down",
                             name, reported[v], v, peak_since_down[v]));
      end
      credits_flight[v]  = int'(reported[v]) - occupancy[v];
      discard_credits[v] = 0;
      in_flight[v]       = 0;
      returned_unsent[v] = 0;
    end
    awaiting_reload = 1'b0;
    chain           = 1'b0;
    board.saw("credit reload");
  endfunction

  // Per VC: sender counter = flits in flight + receiver occupancy + credits in flight
  function void check_conservation(int sender_count[VcCount], int occupancy[VcCount], string when);
    if (awaiting_reload) return;
    foreach (sender_count[v]) begin
      int sum;
      sum = in_flight[v] + occupancy[v] + credits_flight[v] + discard_credits[v];
      if (sender_count[v] != sum) begin
        board.fail($sformatf("%s %s: VC %0d sender counter %0d, but %0d in flight + %0d held + %0d credits + %0d discards",
                             name, when, v, sender_count[v], in_flight[v], occupancy[v],
                             credits_flight[v], discard_credits[v]));
        awaiting_reload = 1'b1;
      end
    end
  endfunction

  function int owed();
    int count;
    count = 0;
    foreach (expected[i]) if (!expected[i].losable) count++;
    return count;
  endfunction

  function int syncs_owed(real now);
    int count;
    count = 0;
    foreach (syncs[i]) begin
      if (!syncs[i].losable && !faulted(syncs[i].presented, syncs[i].presented + (latency + 2) * clock.period)) count++;
    end
    return count;
  endfunction

  function string summary();
    return $sformatf("%s: %0d presented, %0d delivered (%0d on time, %0d late), %0d lost at link-down, %0d discarded, %0d poisoned tails, %0d syncs, %0d credits",
                     name, presented_count, delivered, on_time, late, lost, discarded, poisoned,
                     syncs_delivered, credits_returned);
  endfunction

endclass
