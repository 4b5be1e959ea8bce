-- Linyi-NoC two-bank table commit: epochs, drain, release, ordered requests

const
  RouterCount: 2;   -- the path from the NI's router to the destination
  PacketCount: 3;   -- packets in flight
  GenCount:    3;   -- table contents written so far, counted modulo
  DrainTicks:  3;   -- drain interval after the commit
  MaxAge:      2;   -- ticks a packet may spend in the network

  -- Experiment switches
  HoldOrdered:   true;   -- NI holds new-epoch ordered requests across T
  BoundLifetime: false;  -- no packet outlives the drain interval
  CountHeads:    true;   -- release waits until no old packet is at the router
  DropUntilLive: true;   -- a released bank drops its epoch until it is live again
  LeadCoversWait: true;  -- the guard sees a packet within the commit lead

type
  Router: 0..RouterCount-1;
  Hop:    0..RouterCount;          -- RouterCount means delivered
  Bank:   0..1;
  Gen:    0..GenCount-1;
  Slot:   0..PacketCount-1;
  Age:    0..MaxAge;
  Order:  0..PacketCount;

  BankState: enum { BANK_FREE, BANK_WRITING, BANK_ARMED, BANK_LIVE,
                    BANK_DRAINING };

  Tables: record
    state: array [Bank] of BankState;
    gen:   array [Bank] of Gen;
    epoch: Bank;
  end;

  Phase: enum { PHASE_WRITE, PHASE_ARMED, PHASE_AT_T, PHASE_DRAIN };

  Packet: record
    busy:  boolean;
    hop:   Hop;
    epoch: Bank;
    gen:   Gen;     -- contents of the tables the packet was stamped for
    order: Order;   -- issue order among packets in flight
    age:   Age;
    late:  boolean; -- reached its router after that router was armed
    wire:  boolean; -- on the link into its router, not yet counted there
  end;

var
  tables:     array [Router] of Tables;
  phase:      Phase;
  writing:    Gen;               -- generation software is writing
  drain:      0..DrainTicks;
  packet:     array [Slot] of Packet;
  issued:     Order;             -- ordered packets issued and not yet done
  delivered:  Order;             -- of those, delivered and not yet done

-- Helpers

function all_committed(): boolean;
begin
  for r: Router do
    if tables[r].state[1 - tables[r].epoch] = BANK_ARMED then
      return false;
    end;
  end;
  return true;
end;

function packet_at(r: Router; e: Bank): boolean;
begin
  for p: Slot do
    if packet[p].busy & packet[p].hop = r & packet[p].epoch = e & !packet[p].wire then
      return true;
    end;
  end;
  return false;
end;

-- A packet of an earlier generation on a link into an armed router, or
-- one that reached it after the arm and waits there at the armed bank
function stale_waiting(): boolean;
var r: Router;
begin
  for p: Slot do
    if packet[p].busy & packet[p].hop < RouterCount then
      r := packet[p].hop;
      if (packet[p].late | packet[p].wire) & tables[r].state[packet[p].epoch] = BANK_ARMED
         & tables[r].gen[packet[p].epoch] != packet[p].gen then
        return true;
      end;
    end;
  end;
  return false;
end;

function old_epoch_busy(e: Bank): boolean;
begin
  for p: Slot do
    if packet[p].busy & packet[p].epoch = e then
      return true;
    end;
  end;
  return false;
end;

procedure retire(p: Slot);
var order: Order;
begin
  order := packet[p].order;
  if packet[p].hop = RouterCount then
    delivered := delivered - 1;
  end;
  undefine packet[p];
  packet[p].busy := false;
  for q: Slot do
    if packet[q].busy then
      if packet[q].order > order then
        packet[q].order := packet[q].order - 1;
      end;
    end;
  end;
  issued := issued - 1;
end;

-- Start

startstate "tables loaded"
begin
  for r: Router do
    tables[r].epoch := 0;
    tables[r].state[0] := BANK_LIVE;
    tables[r].gen[0] := 0;
    tables[r].state[1] := BANK_FREE;
    undefine tables[r].gen[1];
  end;
  phase := PHASE_WRITE;
  writing := 1;
  drain := 0;
  for p: Slot do
    undefine packet[p];
    packet[p].busy := false;
  end;
  issued := 0;
  delivered := 0;
end;

-- Software

-- Software may try to write either bank at any time. The router refuses
-- a write to a bank that is armed, live or draining.
ruleset r: Router; b: Bank do
  rule "software writes a bank"
    phase = PHASE_WRITE
  ==>
  begin
    if tables[r].state[b] = BANK_FREE | tables[r].state[b] = BANK_WRITING then
      tables[r].state[b] := BANK_WRITING;
      tables[r].gen[b] := writing;
    end;
  end;
end;

-- Software arms the routers one by one. With CountHeads a router refuses
-- the arm while a packet of the released epoch is in it.
ruleset r: Router do
  rule "software arms a router"
    phase = PHASE_WRITE
    & tables[r].state[1 - tables[r].epoch] = BANK_WRITING
    & (CountHeads -> !packet_at(r, 1 - tables[r].epoch))
  ==>
  var done: boolean;
  begin
    tables[r].state[1 - tables[r].epoch] := BANK_ARMED;
    done := true;
    for q: Router do
      if tables[q].state[1 - tables[q].epoch] != BANK_ARMED then
        done := false;
      end;
    end;
    if done then
      phase := PHASE_ARMED;
    end;
  end;
end;

-- Time reaches T. Routers may see it in any order, which covers the time
-- base error between tiles.
ruleset r: Router do
  rule "router commits at T"
    phase = PHASE_AT_T
    & tables[r].state[1 - tables[r].epoch] = BANK_ARMED
  ==>
  begin
    tables[r].state[tables[r].epoch] := BANK_DRAINING;
    tables[r].epoch := 1 - tables[r].epoch;
    tables[r].state[tables[r].epoch] := BANK_LIVE;
    if all_committed() then
      phase := PHASE_DRAIN;
      drain := 0;
    end;
  end;
end;

ruleset r: Router do
  rule "router releases the old bank"
    phase = PHASE_DRAIN & drain = DrainTicks
    & tables[r].state[1 - tables[r].epoch] = BANK_DRAINING
    & (CountHeads -> !packet_at(r, 1 - tables[r].epoch))
  ==>
  var done: boolean;
  begin
    tables[r].state[1 - tables[r].epoch] := BANK_FREE;
    undefine tables[r].gen[1 - tables[r].epoch];
    done := true;
    for q: Router do
      if tables[q].state[1 - tables[q].epoch] = BANK_DRAINING then
        done := false;
      end;
    end;
    if done then
      phase := PHASE_WRITE;
      writing := (writing + 1) % GenCount;
      drain := 0;
    end;
  end;
end;

-- Time passes. A packet at MaxAge holds time back when lifetimes are
-- bounded, which is the assumption the drain interval rests on.
-- The commit lead (T at least CommitLead cycles after the arm) is taken
-- to be longer than a link flight plus the wait of a packet that arrives
-- after the arm before its guard check, so T does not come while such a
-- packet of an earlier generation is on the link or waits at the armed
-- bank. Packets that were in the router at the arm are kept out by
-- CountHeads instead.
rule "tick"
  (BoundLifetime ->
    forall p: Slot do !packet[p].busy | packet[p].age < MaxAge end)
  & (LeadCoversWait & phase = PHASE_ARMED -> !stale_waiting())
==>
begin
  if phase = PHASE_ARMED then
    phase := PHASE_AT_T;
  end;
  if phase = PHASE_DRAIN & drain < DrainTicks then
    drain := drain + 1;
  end;
  for p: Slot do
    if packet[p].busy & packet[p].age < MaxAge then
      packet[p].age := packet[p].age + 1;
    end;
  end;
end;

-- Network interface

-- Every injected packet is an ordered write with one AXI ID to one tile.
ruleset p: Slot do
  rule "NI injects an ordered request"
    !packet[p].busy & issued < PacketCount
    & (HoldOrdered -> !old_epoch_busy(1 - tables[0].epoch))
  ==>
  var e: Bank;
  begin
    e := tables[0].epoch;
    packet[p].busy := true;
    packet[p].hop := 0;
    packet[p].epoch := e;
    packet[p].gen := tables[0].gen[e];
    packet[p].order := issued;
    packet[p].age := 0;
    packet[p].late := false;
    packet[p].wire := false;
    issued := issued + 1;
  end;
end;

-- Routers

-- Packets of one epoch follow one escape path and keep their order. Packets
-- of different epochs may take different paths, so either may go first.
-- A hop takes longer than the time base's error, so a packet stamped with
-- the new tables never reaches a router before that router's own T. The
-- ghost generation stands for that timing here.
ruleset p: Slot do
  rule "router forwards a packet"
    packet[p].busy & packet[p].hop < RouterCount & !packet[p].wire
    & !(tables[packet[p].hop].state[packet[p].epoch] = BANK_ARMED
        & tables[packet[p].hop].gen[packet[p].epoch] = packet[p].gen)
    & forall q: Slot do
        !(packet[q].busy & packet[q].epoch = packet[p].epoch
          & packet[q].order < packet[p].order
          & packet[q].hop <= packet[p].hop)
      end
  ==>
  var r: Router;
      b: Bank;
  begin
    r := packet[p].hop;
    b := packet[p].epoch;
    if tables[r].state[b] = BANK_FREE | tables[r].state[b] = BANK_WRITING
       | (DropUntilLive & tables[r].state[b] = BANK_ARMED) then
      -- released bank, so the packet is dropped and logged
      retire(p);
    else
      if tables[r].gen[b] != packet[p].gen then
        error "packet routed with another generation's table";
      end;
      packet[p].hop := packet[p].hop + 1;
      if packet[p].hop < RouterCount then
        packet[p].wire := true;
      end;
      if packet[p].hop = RouterCount then
        if packet[p].order != delivered then
          error "ordered request overtook an earlier one";
        end;
        delivered := delivered + 1;
      end;
    end;
  end;
end;

-- The link delivers a packet into the next router, where it is counted
ruleset p: Slot do
  rule "packet crosses a link"
    packet[p].busy & packet[p].wire
  ==>
  begin
    packet[p].wire := false;
    packet[p].late := tables[packet[p].hop].state[packet[p].epoch] = BANK_ARMED;
  end;
end;

ruleset p: Slot do
  rule "destination completes a request"
    packet[p].busy & packet[p].hop = RouterCount & packet[p].order = 0
  ==>
  begin
    retire(p);
  end;
end;

-- Properties

invariant "one live bank per router"
  forall r: Router do
    tables[r].state[tables[r].epoch] = BANK_LIVE
    & tables[r].state[1 - tables[r].epoch] != BANK_LIVE
  end;
