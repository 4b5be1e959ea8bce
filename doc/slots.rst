Scheduled traffic and slots
===========================

The compiler plans bulk transfers as flits that leave each router on a
fixed cycle. Such a flit travels on the scheduled VC and, when it arrives
on its slot, takes a two-cycle bypass around the input buffer and the
allocators, so every hop takes exactly 2 + L cycles. A flit that misses
its slot is demoted. It then travels as best effort on the scheduled VC
and still reaches its destination, only later.

The slot logic is ``lny_tdm``. It sits inside ``lny_switch`` next to the
allocator and holds the slot tables, one slot counter per table, the
remainder units that start the counters, the bypass decision and the
slot register block. The switch owns the bypass datapath and the credit
merge. The network interface (``lny_ni_sched``) injects scheduled flits
on their planned cycle and delivers arriving ones to the tile core.

Ports
-----

The slot logic adds these ports to ``lny_switch``. The time base ports
follow ``lny_time``. Until the time base is part of ``lny_router``, the
router ties ``time_valid_i`` low, so every scheduled flit is demoted.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``in_early_valid_i``, ``in_early_flit_i``
     - in ``[4]``
     - ``logic``, ``flit_t``
     - link ``rx_early_valid_o``, ``rx_early_flit_o``: the values that
       ``in_valid_i`` and ``in_flit_i`` take in the next cycle
   * - ``time_i``
     - in
     - ``logic [63:0]``
     - the time, advancing by one every cycle
   * - ``time_valid_i``
     - in
     - ``logic``
     - the time has been set by a sync
   * - ``time_load_i``
     - in
     - ``logic``
     - one-cycle pulse in the first cycle in which ``time_i`` shows a
       loaded or stepped value
   * - ``epoch_i``
     - in
     - ``logic``
     - the current epoch. A flit with the other epoch is old.
   * - ``slot_reg_req_i``, ``slot_reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register target ``RegTargetSlot`` (see :doc:`regs_slot`)
   * - ``sched_injected_i``, ``sched_late_i``, ``sched_delivered_i``
     - in
     - ``logic``
     - one-cycle pulses from the NI, counted in the slot registers
   * - ``sched_event_o``
     - out ``[5]``
     - ``log_event_t``
     - ``EVENT_DEMOTION`` per input, valid for one cycle per demotion

The NI adds the scheduled stream ports of ``lny_router`` (see
:doc:`interface`), the time inputs ``time_i``, ``time_valid_i`` and
``time_load_i``, and the three count pulses.

Slot tables
-----------

Every output (N, E, S, W and the local ejection port L) has a slot table
in each of two banks. A table has ``SlotEntries`` entries (128 large, 32
small). Entry ``s`` of the table of output ``o`` names the input that owns
``o`` in slot ``s``, or none. Each bank and output also has a length ``n``
(1 to ``SlotEntries``) and an offset ``f`` (0 to ``n - 1``).

The slot index of bank ``b`` and output ``o`` in a cycle is

   s = (time - f) mod n

where time is the value of ``time_i`` in that cycle. A counter per bank
and output keeps this index. It advances by one every cycle and wraps
from ``n - 1`` to 0, so no divide is needed in the running state. The
counter keeps advancing across the 64-bit wrap of the time, so the index
there is the one an unbounded time would give.

A scheduled flit belongs to the slot of the cycle in which it arrives at
the input boundary of the router (``in_valid_i`` high, or for the local
input the cycle after ``inject_valid_i``). It uses the bank named by its
own epoch bit and the table of its primary output (``route.primary`` in
its header, the lookahead route that the upstream router wrote). Because
each flit carries its epoch, flits launched before a commit keep using
the old bank while new ones use the new bank.

Example: length 100, offset 7, and a flit arriving on input W when
``time_i`` is 1,000,057. The index is (1,000,057 - 7) mod 100 = 50, so
the flit takes the bypass when entry 50 of its primary output's table
names W.

Starting a counter
------------------

A counter is started by a bit-serial remainder unit (``lny_tdm_rem``),
one per bank and output. A start in cycle ``c`` takes the time of cycle
``c`` plus a fixed lead, and the unit reduces this 64-bit value modulo
``n`` from cycle ``c + 2`` on, one bit per cycle from the top:

   r = 2r + bit, and if r >= n then r = r - n

After 64 steps the offset is taken off the remainder (adding ``n`` when
it would go below zero), which gives the same index because the offset is
below ``n``. The counter is loaded so that flits arriving from cycle
``c + 70`` on use the new index. A counter is started

* for both banks and every output, in a cycle in which ``time_load_i``
  is high (a sync or a step of the time). ``time_load_i`` is high in the
  first cycle in which ``time_i`` shows the new value;
* for both banks and every output, in the cycle in which
  ``time_valid_i`` rises;
* for one bank and output, in the cycle in which a write to its
  SLOT_LENGTH register takes effect.

A start during a computation restarts it. While ``time_valid_i`` is low,
and for flits arriving in cycles ``c + 1`` to ``c + 69`` after a start,
the counter is not ready, and a scheduled flit that names that bank and
output is demoted. A flit arriving in cycle ``c`` itself was decided a
cycle earlier on the previous counter. The SLOT_READY register shows the
ready bits, which rise in cycle ``c + 68``.

A commit starts nothing. The bank that a commit makes live was written
while it was not live, and its counters were started by those writes and
have been running since. Software must therefore write a bank's lengths
and offsets at least 70 cycles before its commit time T. A new-epoch flit
arriving in cycle T or later then uses index ``(time - f_new) mod n_new``
from its first slot on.

Length change at the wrap
~~~~~~~~~~~~~~~~~~~~~~~~~

A length change is always a change of bank, because the live bank cannot
be written. Take a commit at T that changes output E from length 128 in
bank 0 to length 100 in bank 1, where T is also the cycle in which bank
0's counter wraps from 127 to 0. The outcome does not depend on the wrap:

* an old-epoch flit arriving in cycle T uses bank 0, index 0;
* a new-epoch flit arriving in cycle T uses bank 1, index
  ``(T - f_1) mod 100``;
* both counters keep running through the drain, each with its own
  length.

The same holds for 128 to 64, 64 to 128 and any other pair of lengths.

Bypass
------

Take a flit on the scheduled VC that arrives in cycle t on input ``i``,
with epoch ``e`` and primary output ``o``. The link's early-arrival signal
(``rx_early_valid_o``, ``rx_early_flit_o``) shows it in cycle t-1, and for
the local input the injection stage does. In cycle t-1 the slot logic
looks up the owner of ``o`` in bank ``e`` for slot s(t) and registers its
claim. The flit takes the bypass when all of the following hold:

#. its late mark (the flit's ``tail`` bit) is clear;
#. the counter of bank ``e`` and output ``o`` is ready and
   ``bank_released_i[e]`` is low;
#. the entry of slot s(t) in that table names input ``i``;
#. ``o`` is not the input itself (for a mesh input the guard drops such
   a flit, and a flit from L to L is demoted);
#. no old-epoch flit claims ``o`` for the same cycle (see below);
#. ``o`` is not dead (software mask, link down, link mask or off the
   mesh);
#. the bypass count of ``o`` is below its limit (see `Credits`_) in
   cycle t;
#. ``out_ready_i`` of ``o`` is high in cycle t (always true for L);
#. no earlier flit of input ``i`` waits in the scheduled VC of ``lny_in``
   for its switch grant in cycle t (see `Order`_);
#. the flit is really there in cycle t (``in_valid_i``). The link's
   early signal can announce a word that then fails its CRC, and at a
   pad of 0 also one that fails its sequence check.

A flit that takes the bypass is kept away from ``lny_in`` and held in a
register per output. In cycle t+1 it passes the output register of the
crossbar instead of the crossbar's own choice, and it is presented on
``out_valid_o`` (or ``eject_valid_o``) in cycle t+2. On its way the head
gets the next router's route, looked up in table ``o`` of bank ``e`` as
for a best-effort head. A flit leaving on L keeps its route.

In cycle t the switch drives ``sched_in_mask`` bit ``i`` and
``sched_out_mask`` bit ``o`` of ``lny_alloc``, so no best-effort flit is
granted from that input or to that output in that cycle. The flit that
such a grant would have moved is the one that would traverse in cycle
t+1. The masks follow from conditions 1 to 7 and 9 alone, from
registers, so they are also set in a cycle in which the TX is not ready
(the allocator gives that output nothing then anyway) or in which the
early-arrival signal was not followed by a flit. In both cases no flit
takes the bypass and best effort loses that one cycle. When condition 9
fails the masks are not set, so the waiting flit can be granted in that
cycle.

Two flits can claim one output in one slot only when they name
different banks. The flit whose epoch differs from ``epoch_i`` (the old
one) wins, and the other is demoted. The compiler leaves a guard window
as long as its longest scheduled path around a commit, so this only
happens when a schedule breaks that rule.

Order
-----

A demoted flit stays on the scheduled VC, and the router keeps the
packets of one input VC that go to one output VC in arrival order (see
Ordering in :doc:`router`). This holds for the bypass too, so the flits
of one flow reach every router and the destination NI in slot order. A
flit that arrives while a demoted flit of the same input still waits is
held back behind it and arrives late, rather than overtaking it. The tile
core receives scheduled flits with no sequence number, so it can place a
late flit only by its position in the flow.

Condition 9 keeps that order. A flit granted in cycle t-1 leaves in
cycle t+1, one cycle ahead of a bypass flit that arrived in cycle t, so
only a flit still waiting for its grant in cycle t would be overtaken. The
scheduled VC holds flits in arrival order, so we demote the new flit
whenever that VC holds any flit not yet granted, whatever its output.

Example: input L owns N in every other slot, and its flit arriving in
cycle 368 loses a clash with an old-epoch flit from E, so it is demoted.
With the allocator free it is granted in cycle 369 and leaves in cycle
371, and the next flit from L, arriving on its slot in cycle 370, takes
the bypass and leaves in cycle 372. Had best-effort traffic held the
demoted flit until cycle 370, the flit of cycle 370 would have been
demoted as well and would leave after it.

Note that a demoted flit needs at least three cycles and a bypass flit
two. When one input owns an output in consecutive slots, one demotion
therefore demotes the flits behind it until the scheduled VC of that
input has drained, which needs a slot in which the input receives no
flit. Every one of them is counted as a demotion and leaves with the late
mark.

Drops
~~~~~

A scheduled flit that the guard drops keeps its place in this order until
it is removed. The guard checks a head when it is a candidate at the front
of its VC (see Guard in :doc:`router`), so a flit whose primary port is
dead is dropped when it reaches the front of the scheduled VC, not at
arrival. On an empty VC that is the cycle after it arrives. A flit that
arrived while its primary port was still live and was demoted, for
example because the port's TX was not ready, waits like any demoted flit.
When the port dies it is routed again and dropped.

Until its removal the dropped flit counts as waiting for condition 9, so
the flits of that input that arrive in the meantime are demoted behind it.
The removal counts as the flit's departure. No flit behind it leaves
before it, and a flit that arrives after the removal may take the bypass.
Software sees the drop as an ``EVENT_DEAD_OUTPUT`` of that input with the
scheduled VC and the flit's head (source and destination), presented two
cycles after the removal, and in the DROPS count.

Example: the tile north of a router is reset. The N link stays up but
takes no flits, because it only goes down once the reset tile starts
training (see Reset in :doc:`link`). A flit for N arrives on input W
during the reset, cannot take the bypass because the link is not taking
flits, and is demoted. It waits at the front of W's scheduled VC until the
link goes down, some tens of cycles later, and is then routed again and
dropped. The
flits that arrive on W meanwhile are demoted behind it, whatever their
output, and the first one to arrive after the removal takes the bypass if
its slot allows.

Credits
-------

The bypass and the best-effort path share the scheduled VC of the
downstream buffer. We split it between them:

* the allocator sees a scheduled-VC reservation of ``min(R, 2)``, where
  ``R`` is the RESERVATION register of the scheduled VC, and uses the
  shared pool beyond it as for any VC;
* the bypass may have ``R - min(R, 2)`` flits outstanding per mesh
  output, and ``NiEjectDepth`` (4) on L. The NI's scheduled ejection
  buffer holds 8 flits, 4 for each path. The NI returns a scheduled credit
  on ``eject_credit_o`` ahead of those of the other VCs, so best-effort
  ejections never lengthen the loop on L.

The switch counts bypass flits per output. The count grows in the bypass
cycle t. A scheduled-VC credit on ``credit_in_i`` (``eject_credit_i`` for
L) is taken by this count while it is above zero and is passed to the
allocator only when it is zero. Any split keeps the sum right, because
both paths use one downstream VC, and the split keeps the downstream
buffer from overflowing. A credit reload (``reload_i``) clears the count
and hands the whole occupancy to the allocator. After reset ``R`` is 2,
so no flit takes the bypass until software raises it.

The credit of a flit that takes the bypass goes upstream at arrival. It
is presented on ``credit_out_o`` (``inject_credit_o`` for L) in cycle t+1
when the input buffer returns no credit in that cycle, and otherwise in
the next cycle in which it returns none. Each input keeps a small count of
such pending credits, and ``occupancy_o`` of the scheduled VC includes it
from cycle t+1 until the credit is presented, so a reload after a retrain
stays exact. A demoted flit returns its credit from the input buffer when
it leaves, like any flit.

With the credit back at arrival, the scheduled credit loop is L + 9
cycles at most (L + 8 at most phases): bypass in cycle t, arrival
downstream in t + 2 + L, the credit presented there in t + 3 + L, and back
in the count by t + L + 9 after the reverse link. Software sets R to 2
plus the largest number of slots owned on one mesh output in any window of
L + 9 consecutive slots of the schedule, and the slot logic can check this
(SLOT_CHECK).

Densities
~~~~~~~~~

The table gives the largest share of cycles that one output can spend on
scheduled flits with no demotion, for the largest R that leaves every
other VC its two reserved flits. In the large build that R leaves no
shared pool, so in practice software takes the smallest R that covers
the schedule.

.. list-table::
   :header-rows: 1

   * - build
     - largest R
     - bypass flits
     - L = 4 (window 13)
     - L = 8 (17)
     - L = 12 (21)
     - L = 16 (25)
   * - large
     - 52
     - 50
     - 100 %
     - 100 %
     - 100 %
     - 100 %
   * - small
     - 24
     - 22
     - 100 %
     - 100 %
     - 100 %
     - 22 of 25 (88 %)

The R a full-rate schedule needs is L + 11: 15 at L = 4 and 27 at L = 16.
In the large build that leaves a shared pool of 37 and 25 flits. The small
build reaches a full-rate schedule only up to L = 13 (R = 24), and then has
no shared pool, so demoted flits move only through the allocator's two
scheduled flits. These figures follow from the design and have not been
measured. The mesh runs of ``sched_exact`` use ``ring64.slt``, which owns
at most 6 of the 32 slots of any output (R = 6 at L = 4 and 8 at L = 16),
well inside every column of the table.

Demotion
--------

A scheduled flit that arrives without the late mark and does not take
the bypass is demoted. It enters ``lny_in`` on the scheduled VC and is
forwarded as best effort, through the scheduled VC's queue, the
allocators and the crossbar, on the scheduled VC of its primary output.
Its header is unchanged except that its route is rewritten for the next
router as for any head, and the late mark is set when it leaves, so no
later router tries to bypass it. It keeps its VC, its epoch and its
payload. The scheduled VC has its own credits, so a demoted flit never
waits for buffer space behind requests or responses, and it sinks at its
destination like a response.

Each demotion raises ``EVENT_DEMOTION`` on ``sched_event_o`` of the input
in cycle t+1, with the input VC and the flit's ``head_base_t``. A flit
that arrives with the late mark set, from an earlier demotion or from a
stall in the link, is forwarded the same way and raises no event. A
scheduled flit whose bank has been released is not bypassed. It enters
``lny_in`` and the guard drops and logs it.

Reservation check
-----------------

A write to SLOT_CHECK names a bank and a window W (1 to 63). The slot
logic then walks the tables of the four mesh outputs of that bank in
parallel, with each table's own length, and finds for every output the
largest number of owned entries in any W consecutive slots, counting
around the wrap as often as the window needs. The walk takes n + W + 2
cycles for the longest length n of the four. SLOT_PEAK then holds the four
peaks, and SLOT_CHECK shows a fail bit for each output whose peak is above
``R - min(R, 2)``. The check only reports, so software must not commit a
bank that fails it. Writing the bank during the walk makes the result
undefined. The L table is not checked, because its credit loop (the NI
buffer) is a few cycles long.

Example: length 64, output E owns slots 0 to 15, L = 16, W = 25. Every
window that covers slots 0 to 15 counts 16, so the peak is 16 and R must
be at least 18.

Scheduled injection
-------------------

The tile core hands scheduled flits to the NI on the ``sched_tx`` port of
``lny_router`` (valid and ready). Each carries its launch time T, its
destination and its payload (``sched_tx_t``). The NI keeps up to four in a
queue and injects them in the order they were taken. The flit at the
front enters the local input of the switch in the cycle in which
``time_i`` equals T, so if it takes the bypass there it leaves the router
in cycle T + 2. For that, the NI picks it two cycles ahead, with priority
over every other source and with a credit of the local scheduled VC.

A flit is late when it is at the front of the queue and T is less than
the time two cycles ahead, or when the local scheduled VC has no credit in
the cycle it is due. A late flit is injected as soon as it can be, with
the late mark set, and is counted in SCHED_LATE. It then travels as best
effort. While ``time_valid_i`` is low every flit is late. In the two
cycles after a time load (``time_load_i`` high and the cycle after) no
flit is due or late, because the NI's copy of the time two cycles ahead
is being rebuilt from the new value. To be on time a
flit must be taken at least three cycles before T, and flits must be
presented in increasing order of T, at most one per cycle of T.

T and the time are compared as unsigned 64-bit numbers, so launch times
must not cross the wrap of the time. A flit whose T lies just past the
wrap while the time is still below it counts as late and is injected at
once, ahead of its launch time.

Flits of the core that wait at the local input keep their credits. The NI
can send on the scheduled VC while fewer of its flits are in that VC than
the VC's RESERVE, or the shared pool has room (see Flow control in
:doc:`ni`), so under best-effort load RESERVE waiting flits leave the next
flit without a credit in its due cycle, and that flit is late too.

Example: a late flit of the core enters the local input in cycle 2085 and
waits there for its grant until cycle 2123. The flit due in cycle 2113
arrives on its slot and is demoted behind it (see `Order`_). The flit due
in cycle 2114 finds both credits of a reservation of two taken and the
pool full, so it enters in
cycle 2117 with the late mark and is counted in SCHED_LATE, not in
DEMOTIONS.

The NI sets the head fields: kind ``KIND_SCHED``, source, destination,
the current epoch and the route written by the injection stage. SCHED_INJECTED
counts every scheduled flit injected, on time or late.

Scheduled ejection
------------------

A scheduled flit that leaves on L enters the NI's scheduled ejection
buffer (8 flits) and is handed to the tile core on the ``sched_rx`` port
in arrival order (``sched_rx_t``: late mark, epoch, source and payload).
The buffer's credit returns when the core takes the flit, so a core that
stops taking holds flits back in the mesh, and no flit is ever dropped.
SCHED_DELIVERED counts every flit handed over.

Reset
-----

Reset clears every table entry to none, sets every length to
``SlotEntries`` and every offset to 0, marks every counter not ready,
empties the bypass registers, clears the bypass and pending-credit counts,
and empties the NI's scheduled queues. No bypass takes place until the
time is valid, the counters are started and R is raised.

A reset of one tile also affects its neighbours' flows. Their links to it
go down once they see it fail or train (see Reset in :doc:`link`), and
the neighbours treat those ports as dead until software has cleared their
mask bits. Flits sent on such a link before it goes down are lost with
its replay buffer. A scheduled
flit whose primary port is dead is dropped by guard rule 4 (see
:doc:`router`) when it reaches the front of the scheduled VC, and a flit
that waits for the port when it dies is dropped then (see `Drops`_). Flows
through the reset tile therefore lose flits until the masks are cleared.
Scheduled flits of other flows that wait behind such a flit in an NI's
queue or a router input's scheduled VC can arrive late with the late mark,
but they are not lost. Flows that share no input with a flow through the
reset tile keep their exact timing throughout.

Schedule files
--------------

``make sim`` and the mesh testbench read a schedule from a text file
(suffix ``.slt``). A line holds one keyword and its numbers, separated by
spaces. ``#`` starts a comment, and empty lines are ignored.

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - ``length N``
     - slot table length of every output of every router, 1 to
       ``SlotEntries``. Must come first.
   * - ``flow SX SY DX DY S``
     - the core of tile (SX, SY) sends one flit to tile (DX, DY) every N
       cycles, with launch time T where T mod N equals S (0 to N - 1)

Every offset is 0 and both banks get the same schedule. The testbench
derives the slot tables from the flows and the run's link latency L. A
flow's path is the sequence of primary ports that the routing tables give
(XY on a mesh without faults). At hop h (h = 0 at the source router,
whose input is L) the flow owns its output at that router in slot
``(S + h x (2 + L)) mod N``, with the input it arrives on. The last hop's
output is L. Two flows that claim one output of one router in one slot
make the file invalid, and the testbench stops with an error that names
both lines. RESERVATION of the scheduled VC is set to 2 plus the largest
peak of any mesh output over windows of L + 9 slots. When that exceeds
what the build can give (see `Densities`_), the testbench stops with an
error.

Example, a flow from (0, 0) to (2, 0) in slot 5 of 64 at L = 4 owns E at
(0, 0) in slot 5 with input L, E at (1, 0) in slot 11 with input W, and L
at (2, 0) in slot 17 with input W.
