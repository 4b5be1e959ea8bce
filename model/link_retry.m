-- Linyi-NoC link retry: go-back-N replay, positional acks, credits, retrain

const
  WireStages:  1;   -- cycles one way, TX register to RX check
  Window:      2;   -- replay window
  SeqCount:    4;   -- sequence space, twice the window as in the design
  BufferFlits: 2;   -- receive buffer per VC
  VcCount:     1;
  RetryLimit:  1;   -- rewinds without progress before link-down
  TagCount:    2;   -- flit tags for the order check
  PadMax:      1;   -- latency pad taps
  StallLimit:  12;  -- fault-free cycles a direction may go without a flit
  ReloadDelay: 4;   -- cycles in the reload step before the reload leaves

  -- Experiment switches
  DriftReload: false;  -- reload credits after a drift retrain
  PadChange:   false;  -- pad moves one tap while the link runs
  PadGuard:    true;   -- pad moves only over an idle word
  RtlReload:   true;   -- the RTL's reload timing: the delay above, and
                       -- queued credits held until this end is up

type
  Side:     0..1;
  Seq:      0..SeqCount-1;
  Fill:     0..Window;
  Tag:      0..TagCount-1;
  Vc:       0..VcCount-1;
  Choice:   0..VcCount;         -- a VC, or VcCount for none
  Level:    0..BufferFlits;
  Stage:    0..WireStages-1;
  AckStage: 0..2*WireStages-1;
  Tap:      1..PadMax;
  Retry:    0..RetryLimit;
  Delay:    0..ReloadDelay;
  Stall:    0..StallLimit;
  Choices:  array [Side] of Choice;
  Hits:     array [Side] of boolean;

  Kind: enum { WORD_IDLE, WORD_DATA, WORD_RELOAD };

  Word: record
    good:      boolean;
    kind:      Kind;
    ack:       boolean;
    seq:       Seq;
    has_flit:  boolean;
    vc:        Vc;
    tag:       Tag;
    has_credit: boolean;
    credit_vc: Vc;
    occupancy: array [Vc] of Level;
  end;

  Launch: record
    valid: boolean;
    seq:   Seq;
  end;

  PadWord: record
    full: boolean;
    vc:   Vc;
    tag:  Tag;
  end;

  Transmit: record
    next:         Seq;
    unacked:      Fill;
    send:         Seq;
    replay:       array [Seq] of Word;
    launch:       array [AckStage] of Launch;
    retry:        Retry;
    credit:       array [Vc] of Level;
    credit_valid: boolean;
    reload_due:   boolean;
    reload_wait:  Delay;
    returns:      array [Vc] of Level;
    tag:          array [Vc] of Tag;
  end;

  Receive: record
    expect:    Seq;
    pad:       array [Tap] of PadWord;
    depth:     Tap;
    occupancy: array [Vc] of Level;
    tag:       array [Vc] of Tag;
  end;

var
  tx:    array [Side] of Transmit;
  rx:    array [Side] of Receive;
  wire:  array [Side] of array [Stage] of Word;   -- wire[s] runs from s to its peer
  quiet: boolean;
  calm:  0..2*WireStages;         -- fault-free cycles, up to one round trip
  stall: array [Side] of Stall;   -- counted only once faults have stopped

-- Helpers

function peer(s: Side): Side;
begin
  return 1 - s;
end;

function seq_add(a: Seq; n: 0..SeqCount): Seq;
begin
  return (a + n) % SeqCount;
end;

function seq_diff(a: Seq; b: Seq): Seq;
begin
  return (a + SeqCount - b) % SeqCount;
end;

function base(s: Side): Seq;
begin
  return seq_diff(tx[s].next, tx[s].unacked);
end;

procedure clear_word(var w: Word);
begin
  undefine w;
  w.good := false;
end;

procedure clear_pad_word(var p: PadWord);
begin
  undefine p;
  p.full := false;
end;

function pad_flits(s: Side; v: Vc): Level;
var n: Level;
begin
  n := 0;
  for i: Tap do
    if i <= rx[s].depth & rx[s].pad[i].full then
      if rx[s].pad[i].vc = v then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function pad_empty(s: Side): boolean;
begin
  for v: Vc do
    if pad_flits(s, v) > 0 then
      return false;
    end;
  end;
  return true;
end;

-- Flits from s on VC v that the peer has not accepted yet
function flits_in_flight(s: Side; v: Vc): 0..Window;
var n: 0..Window;
    q: Seq;
begin
  n := 0;
  q := rx[peer(s)].expect;
  while q != tx[s].next do
    if tx[s].replay[q].kind = WORD_DATA then
      if tx[s].replay[q].has_flit then
        if tx[s].replay[q].vc = v then
          n := n + 1;
        end;
      end;
    end;
    q := seq_add(q, 1);
  end;
  return n;
end;

-- Credits from s for VC v that the peer has not accepted yet
function credits_in_flight(s: Side; v: Vc): 0..Window;
var n: 0..Window;
    q: Seq;
begin
  n := 0;
  q := rx[peer(s)].expect;
  while q != tx[s].next do
    if tx[s].replay[q].kind = WORD_DATA then
      if tx[s].replay[q].has_credit then
        if tx[s].replay[q].credit_vc = v then
          n := n + 1;
        end;
      end;
    end;
    q := seq_add(q, 1);
  end;
  return n;
end;


-- Sequence numbers and tags only matter relative to what the receiver
-- expects next, so every state is rotated until that is zero. This folds
-- SeqCount times TagCount copies of each state into one.
procedure rotate_sequence(s: Side);
var shift:  Seq;
    replay: array [Seq] of Word;
begin
  shift := rx[peer(s)].expect;
  if shift != 0 then
    tx[s].next := seq_diff(tx[s].next, shift);
    tx[s].send := seq_diff(tx[s].send, shift);
    for q: Seq do
      replay[seq_diff(q, shift)] := tx[s].replay[q];
      if tx[s].replay[q].good then
        replay[seq_diff(q, shift)].seq := seq_diff(q, shift);
      end;
    end;
    tx[s].replay := replay;
    for i: AckStage do
      if tx[s].launch[i].valid then
        tx[s].launch[i].seq := seq_diff(tx[s].launch[i].seq, shift);
      end;
    end;
    for i: Stage do
      if wire[s][i].good then
        if wire[s][i].kind != WORD_IDLE then
          wire[s][i].seq := seq_diff(wire[s][i].seq, shift);
        end;
      end;
    end;
    rx[peer(s)].expect := 0;
  end;
end;

function tag_diff(a: Tag; b: Tag): Tag;
begin
  return (a + TagCount - b) % TagCount;
end;

procedure rotate_tags(s: Side);
var shift: Tag;
    r:     Side;
begin
  r := peer(s);
  for v: Vc do
    shift := rx[r].tag[v];
    if shift != 0 then
      tx[s].tag[v] := tag_diff(tx[s].tag[v], shift);
      for q: Seq do
        if tx[s].replay[q].good then
          if tx[s].replay[q].kind = WORD_DATA then
            if tx[s].replay[q].has_flit & tx[s].replay[q].vc = v then
              tx[s].replay[q].tag := tag_diff(tx[s].replay[q].tag, shift);
            end;
          end;
        end;
      end;
      for i: Stage do
        if wire[s][i].good then
          if wire[s][i].kind = WORD_DATA then
            if wire[s][i].has_flit & wire[s][i].vc = v then
              wire[s][i].tag := tag_diff(wire[s][i].tag, shift);
            end;
          end;
        end;
      end;
      for i: Tap do
        if rx[r].pad[i].full & rx[r].pad[i].vc = v then
          rx[r].pad[i].tag := tag_diff(rx[r].pad[i].tag, shift);
        end;
      end;
      rx[r].tag[v] := 0;
    end;
  end;
end;

procedure normalize();
begin
  for s: Side do
    rotate_sequence(s);
    rotate_tags(s);
  end;
end;

-- Link-down and training

procedure reset_transmit(s: Side);
begin
  tx[s].next := 0;
  tx[s].unacked := 0;
  tx[s].send := 0;
  for q: Seq do
    clear_word(tx[s].replay[q]);
  end;
  for i: AckStage do
    undefine tx[s].launch[i];
    tx[s].launch[i].valid := false;
  end;
  tx[s].retry := 0;
  undefine tx[s].credit;
  tx[s].credit_valid := false;
  tx[s].reload_due := true;
  tx[s].reload_wait := 0;
  for v: Vc do
    tx[s].returns[v] := 0;
  end;
end;

-- Everything in flight is lost except flits already in the pad. The sender's
-- tags are renumbered to follow them, so the order check stays exact.
procedure link_down();
begin
  for s: Side do
    for v: Vc do
      tx[peer(s)].tag[v] := (rx[s].tag[v] + pad_flits(s, v)) % TagCount;
    end;
  end;

  for s: Side do
    reset_transmit(s);
    rx[s].expect := 0;
    for i: Stage do
      clear_word(wire[s][i]);
    end;
  end;
end;

-- Replay state

procedure rewind(s: Side; q: Seq; var down: boolean);
begin
  if calm = 2*WireStages then
    error "rewind a round trip after the last fault";
  end;
  tx[s].send := q;
  for i: AckStage do
    undefine tx[s].launch[i];
    tx[s].launch[i].valid := false;
  end;

  if tx[s].retry = RetryLimit then
    down := true;
  else
    tx[s].retry := tx[s].retry + 1;
  end;
end;

procedure acknowledge(s: Side; q: Seq);
var first: Seq;
    offset: Seq;
begin
  first := base(s);
  offset := seq_diff(q, first);
  assert offset < tx[s].unacked "ack outside the replay window";
  assert seq_diff(tx[s].send, first) > offset "ack for a word not yet resent";

  for k := 0 to offset do
    clear_word(tx[s].replay[seq_add(first, k)]);
  end;
  tx[s].unacked := tx[s].unacked - (offset + 1);
  tx[s].retry := 0;
end;

-- One clock cycle on both ends

procedure cycle(offer: Choices; drain: Choices; hit: Hits);
var arrive:  array [Side] of Word;
    ack_out: array [Side] of boolean;
    flit_in: array [Side] of PadWord;
    out:     PadWord;
    w:       Word;
    slot:    Launch;
    diff:    Seq;
    down:    boolean;
    moved:   array [Side] of boolean;
    v:       Vc;
begin
  down := false;
  for s: Side do
    arrive[s] := wire[peer(s)][WireStages-1];
    moved[s] := false;
  end;

  -- Consumer frees a slot
  for s: Side do
    if drain[s] != VcCount then
      v := drain[s];
      rx[s].occupancy[v] := rx[s].occupancy[v] - 1;
      tx[s].returns[v] := tx[s].returns[v] + 1;
    end;
  end;

  -- Receive and acknowledge
  for s: Side do
    ack_out[s] := false;
    clear_pad_word(flit_in[s]);
    w := arrive[s];

    if w.good then
      if w.kind != WORD_IDLE then
        diff := seq_diff(w.seq, rx[s].expect);
        if diff = 0 then
          ack_out[s] := true;
          rx[s].expect := seq_add(rx[s].expect, 1);

          if w.kind = WORD_RELOAD then
            if tx[s].credit_valid then
              error "reload while credits are valid";
            end;
            for u: Vc do
              tx[s].credit[u] := BufferFlits - w.occupancy[u];
            end;
            tx[s].credit_valid := true;
          else
            if w.has_flit then
              if tx[s].reload_due then
                error "flit before this end sent its reload";
              end;
              flit_in[s].full := true;
              flit_in[s].vc := w.vc;
              flit_in[s].tag := w.tag;
            end;
            if w.has_credit then
              if !tx[s].credit_valid then
                error "credit before reload";
              end;
              if tx[s].credit[w.credit_vc] = BufferFlits then
                error "credit counter overflow";
              end;
              tx[s].credit[w.credit_vc] := tx[s].credit[w.credit_vc] + 1;
            end;
          end;
        elsif diff >= SeqCount / 2 then
          ack_out[s] := true;
        end;
      end;
    end;

    -- Ack slot for the word this end launched one round trip ago
    slot := tx[s].launch[2*WireStages-1];
    if slot.valid then
      if !w.good then
        rewind(s, slot.seq, down);
      elsif !w.ack then
        rewind(s, slot.seq, down);
      else
        acknowledge(s, slot.seq);
      end;
    end;
  end;

  -- Pad and buffer write
  for s: Side do
    out := rx[s].pad[rx[s].depth];
    for i: Tap do
      if i > 1 then
        rx[s].pad[PadMax+2-i] := rx[s].pad[PadMax+1-i];
      end;
    end;
    rx[s].pad[1] := flit_in[s];

    if out.full then
      v := out.vc;
      if rx[s].occupancy[v] = BufferFlits then
        error "receive buffer overflow";
      end;
      if out.tag != rx[s].tag[v] then
        error "flit lost, repeated or out of order";
      end;
      rx[s].tag[v] := (rx[s].tag[v] + 1) % TagCount;
      rx[s].occupancy[v] := rx[s].occupancy[v] + 1;
      moved[peer(s)] := true;
    end;

  end;

  -- Transmit
  for s: Side do
    clear_word(w);
    w.good := true;
    w.kind := WORD_IDLE;
    undefine slot;
    slot.valid := false;

    if tx[s].send != tx[s].next then
      -- replay
      w := tx[s].replay[tx[s].send];
      slot.valid := true;
      slot.seq := tx[s].send;
      tx[s].send := seq_add(tx[s].send, 1);

    elsif tx[s].unacked < Window then
      if tx[s].reload_due then
        -- reload waits for the pad to empty into the buffer
        if RtlReload & tx[s].reload_wait < ReloadDelay then
          tx[s].reload_wait := tx[s].reload_wait + 1;
        elsif pad_empty(s) then
          w.kind := WORD_RELOAD;
          for u: Vc do
            w.occupancy[u] := rx[s].occupancy[u];
            tx[s].returns[u] := 0;
          end;
          tx[s].reload_due := false;
          undefine tx[s].reload_wait;
        end;
      else
        w.has_flit := false;
        w.has_credit := false;
        if offer[s] != VcCount & tx[s].credit_valid then
          v := offer[s];
          if tx[s].credit[v] > 0 then
            w.kind := WORD_DATA;
            w.has_flit := true;
            w.vc := v;
            w.tag := tx[s].tag[v];
            tx[s].tag[v] := (tx[s].tag[v] + 1) % TagCount;
            tx[s].credit[v] := tx[s].credit[v] - 1;
          end;
        end;
        for u: Vc do
          if !w.has_credit & tx[s].returns[u] > 0
             & (!RtlReload | tx[s].credit_valid) then
            w.kind := WORD_DATA;
            w.has_credit := true;
            w.credit_vc := u;
            tx[s].returns[u] := tx[s].returns[u] - 1;
          end;
        end;
        if w.kind = WORD_IDLE then
          undefine w.has_flit;
          undefine w.has_credit;
        end;
      end;

      if w.kind != WORD_IDLE then
        w.seq := tx[s].next;
        tx[s].replay[tx[s].next] := w;
        slot.valid := true;
        slot.seq := tx[s].next;
        tx[s].next := seq_add(tx[s].next, 1);
        tx[s].unacked := tx[s].unacked + 1;
        tx[s].send := tx[s].next;
      end;
    end;

    w.ack := ack_out[s];
    w.good := true;
    if hit[s] then
      clear_word(w);
    end;

    for i: Stage do
      if i > 0 then
        wire[s][WireStages-i] := wire[s][WireStages-i-1];
      end;
    end;
    wire[s][0] := w;

    for i := 2*WireStages-1 to 1 by -1 do
      tx[s].launch[i] := tx[s].launch[i-1];
    end;
    tx[s].launch[0] := slot;
  end;

  if down then
    link_down();
  end;
  normalize();

  -- Progress once faults have stopped
  if quiet then
    if calm < 2*WireStages then
      calm := calm + 1;
    end;
    for s: Side do
      if moved[s] then
        stall[s] := 0;
      elsif stall[s] = StallLimit then
        error "no flit delivered for StallLimit fault-free cycles";
      else
        stall[s] := stall[s] + 1;
      end;
    end;
  end;
end;

-- Start

startstate "trained"
begin
  for s: Side do
    for v: Vc do
      tx[s].tag[v] := 0;
      rx[s].tag[v] := 0;
      rx[s].occupancy[v] := 0;
    end;
    rx[s].depth := 1;
    for i: Tap do
      clear_pad_word(rx[s].pad[i]);
    end;
  end;
  link_down();
  normalize();
  quiet := false;
  calm := 0;
  for s: Side do
    stall[s] := 0;
  end;
end;

-- Clock

-- Choices that would change nothing are left out. The router offers a flit
-- only against a credit it held at the start of the cycle.
function can_drain(s: Side; c: Choice): boolean;
begin
  if c = VcCount then
    return true;
  end;
  return rx[s].occupancy[c] > 0;
end;

function can_offer(s: Side; c: Choice): boolean;
begin
  if c = VcCount then
    return true;
  end;
  if !tx[s].credit_valid then
    return false;
  end;
  return tx[s].credit[c] > 0 & tx[s].send = tx[s].next;
end;

-- Once faults stop, the router offers and drains whenever it can
function first_offer(s: Side): Choice;
begin
  for v: Vc do
    if can_offer(s, v) then
      return v;
    end;
  end;
  return VcCount;
end;

function first_drain(s: Side): Choice;
begin
  for v: Vc do
    if can_drain(s, v) then
      return v;
    end;
  end;
  return VcCount;
end;

ruleset offer_a: Choice; offer_b: Choice;
        drain_a: Choice; drain_b: Choice;
        hit_a: boolean; hit_b: boolean do
  rule "cycle"
    can_drain(0, drain_a) & can_drain(1, drain_b)
    & can_offer(0, offer_a) & can_offer(1, offer_b)
    & (quiet -> (!hit_a & !hit_b
                 & offer_a = first_offer(0) & offer_b = first_offer(1)
                 & drain_a = first_drain(0) & drain_b = first_drain(1)))
  ==>
  var offer: Choices;
      drain: Choices;
      hit:   Hits;
  begin
    offer[0] := offer_a;
    offer[1] := offer_b;
    drain[0] := drain_a;
    drain[1] := drain_b;
    hit[0] := hit_a;
    hit[1] := hit_b;
    cycle(offer, drain, hit);
  end;
end;

-- Environment

rule "wire fault takes the link down"
  !quiet
==>
begin
  link_down();
  normalize();
end;

-- Training after drift flushes the wires and re-measures the round trip, so
-- every end rewinds to its oldest unacknowledged word and drops its ack slots.
rule "drift retrain"
  !quiet
==>
begin
  for s: Side do
    for i: Stage do
      clear_word(wire[s][i]);
    end;
    tx[s].send := base(s);
    for i: AckStage do
      undefine tx[s].launch[i];
      tx[s].launch[i].valid := false;
    end;
  end;

  if DriftReload then
    for s: Side do
      if tx[s].credit_valid then
        for v: Vc do
          tx[s].credit[v] := BufferFlits - rx[peer(s)].occupancy[v];
        end;
      end;
    end;
  end;
end;

ruleset s: Side do
  rule "pad moves one tap"
    PadChange & (PadGuard -> !rx[s].pad[PadMax].full)
  ==>
  begin
    rx[s].depth := (rx[s].depth = 1) ? PadMax : 1;
  end;
end;

rule "faults stop"
  !quiet
==>
begin
  quiet := true;
end;

-- Properties

ruleset s: Side; v: Vc do
  invariant "credit conservation"
    tx[s].credit_valid ->
      tx[s].credit[v] + flits_in_flight(s, v) + pad_flits(peer(s), v)
        + rx[peer(s)].occupancy[v] + tx[peer(s)].returns[v]
        + credits_in_flight(peer(s), v) = BufferFlits;
end;

ruleset s: Side do
  invariant "receiver inside the replay window"
    seq_diff(rx[peer(s)].expect, base(s)) <= tx[s].unacked;

  invariant "send point inside the replay window"
    seq_diff(tx[s].send, base(s)) <= tx[s].unacked;
end;
