Network interface
=================

``lny_ni`` connects a tile to its router. The tile core issues AXI4
reads, writes and atomics on the subordinate port, and the NI turns each
one into a request packet, keeps a tag for it and returns the response
on AXI in the order AXI requires. Requests that arrive from the network
are executed on tile SRAM through the manager port, and their responses
are sent back as packets. Both directions inject and eject one flit per
cycle.

The figures below are for the large build. The small build differs only
where ``lny_pkg`` differs (128-bit data, 5-bit coordinates, one adaptive
VC per class, 32-flit router input buffers).

Ports
-----

All signals run on ``clk_i`` with the active-low asynchronous reset
``rst_ni``. Types come from ``lny_pkg``. The two AXI ports use the type
parameters ``axi_req_t`` and ``axi_rsp_t``, and the register bus
``reg_req_t`` and ``reg_rsp_t``. The defaults are the ``lny_pkg`` types of
the same names, and a replacement must keep their field names and
widths.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``
     - in
     - ``logic``
     - core clock
   * - ``rst_ni``
     - in
     - ``logic``
     - active-low asynchronous reset, released synchronously
   * - ``tile_xy_i``
     - in
     - ``tile_xy_t``
     - coordinates of this tile, stable after reset
   * - ``mesh_max_i``
     - in
     - ``tile_xy_t``
     - coordinates of the south-east tile of the mesh, stable after reset
   * - ``core_req_i``, ``core_rsp_o``
     - in, out
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 subordinate port from the tile core
   * - ``mem_req_o``, ``mem_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager port into tile SRAM
   * - ``inject_valid_o``, ``inject_flit_o``
     - out
     - ``logic``, ``flit_t``
     - a flit into the router's local input port, on the VC named in
       the flit. Driven from flops.
   * - ``inject_credit_i``
     - in
     - ``credit_t``
     - a slot freed in the router's local input buffer
   * - ``inject_reserve_i``
     - in
     - ``vc_occupancy_t``
     - the switch's RESERVE of every VC, which the local input buffer
       keeps for that VC
   * - ``eject_valid_i``, ``eject_flit_i``
     - in
     - ``logic``, ``flit_t``
     - a flit from the router's local output
   * - ``eject_credit_o``
     - out
     - ``credit_t``
     - one flit of the ejection buffer credited back (see `Flow
       control`_). Driven from flops.
   * - ``guard_error_valid_i``, ``guard_error_head_i``, ``guard_error_ready_o``
     - in, in, out
     - ``logic``, ``head_t``, ``logic``
     - head of a request dropped by the router's guard. The NI answers
       it with an error response. Transferred when valid and ready are
       both high.
   * - ``epoch_i``
     - in
     - ``logic``
     - current epoch, taken by every request at its AR or AW handshake
       and by every response at injection
   * - ``old_bank_released_i``
     - in
     - ``logic``
     - high while the table bank of epoch ``!epoch_i`` is released on
       every router. Must be low from the cycle ``epoch_i`` changes
       until that release.
   * - ``time_i``, ``time_valid_i``, ``time_load_i``
     - in
     - ``logic [63:0]``, ``logic``, ``logic``
     - time base. Its low 32 bits stamp requests, and no request is
       taken while it is not valid (see `Packet lifetime`_). The
       scheduled stream uses all 64 bits (see :doc:`slots`).
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus, block 0x0300 to 0x03FF (see :doc:`regs_ni`)
   * - ``event_o``
     - out
     - ``log_event_t``
     - timeouts and poisoned requests for the error log and counters.
       Driven from flops.

Address map
-----------

The AXI address on the subordinate port selects the tile and the byte
inside its SRAM.

.. list-table::
   :header-rows: 1

   * - address bits (large)
     - address bits (small)
     - meaning
   * - 39:38
     - 39:34
     - must be zero
   * - 37:31
     - 33:29
     - destination y
   * - 30:24
     - 28:24
     - destination x
   * - 23:0
     - 23:0
     - byte offset in the destination tile's SRAM

In ``lny_pkg`` terms x is ``addr[OffsetBits +: CoordBits]`` and y is
``addr[OffsetBits+CoordBits +: CoordBits]``. A destination is valid
when the upper bits are zero, x is at most ``mesh_max_i.x`` and y is at
most ``mesh_max_i.y``. Requests to the NI's own tile go through the
router like any other.

On the manager port the NI issues the byte offset, zero-extended to the
full address width. Its own tile's SRAM therefore sees addresses 0 to
2^24 - 1.

Subordinate port
----------------

Supported transactions
~~~~~~~~~~~~~~~~~~~~~~

The NI carries INCR bursts of 1 to 16 beats of full width (AxSIZE equal
to ``SizeFull``, 32 bytes large and 16 bytes small). AWUSER selects a
plain write (``ATOMIC_NONE``) or an atomic. AxLOCK, AxCACHE, AxPROT,
AxQOS and AxREGION are not part of the port. Every other transaction
completes locally with an error and never enters the network:

.. list-table::
   :header-rows: 1

   * - case
     - AXI response
   * - destination not valid (see above)
     - DECERR
   * - AxLEN above 15, AxSIZE other than ``SizeFull``, or AxBURST other
       than INCR
     - SLVERR
   * - atomic with AWLEN other than 0
     - SLVERR
   * - AWUSER equal to 3
     - SLVERR

When a transaction matches more than one row, DECERR wins. A read that
ends with an error returns AxLEN + 1 beats, all with that response,
RDATA zero and RLAST on the last. A write that ends with an error takes
every W beat up to WLAST before its B is sent.

Every AW with AWUSER other than ``ATOMIC_NONE`` is answered as an
atomic, and that includes the reserved value 3. We do this because a
core that sets AWUSER waits for an R beat. An atomic that ends with an
error, whatever its AWLEN, takes every W beat up to WLAST and then
returns one R beat (RDATA zero, RLAST set) and one B, both with the
error. For example, a fetch-add with AWLEN 3 takes four W beats and
returns one SLVERR R beat and one SLVERR B.

Tags and reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~

Every AR gets one of 64 read tags and every AW one of 64 write tags.
An atomic takes one of each. Tags come from two free lists in FIFO
order (after reset tags 0 to 63 are handed out in order first). The AR
and AW channels each have a one-entry input register, and a request
waiting there counts as holding its tags. AR handshakes stop while no
read tag is free. AW handshakes stop while no write tag is free. AR
handshakes also stop while a read in the AR register waits for room in
the two-entry queue of read heads behind it, and AW handshakes while the
two-entry queue of AWs waiting for their W beats is full. Read heads
leave that queue only as they are injected, and an AW leaves its queue
once its last W beat is in the write buffer, which needs a free slot
(see `Write data`_). While requests cannot be injected the NI therefore
stops taking ARs and AWs with most tags still free. Neither ready
depends on a valid. An atomic taken while no read tag is free
waits in the AW register until one frees, and AR handshakes stop while
it waits there. When an AR and an atomic AW are taken together, the AR
gets its read tag first.

A read tag comes back once the last beat of its burst has left the ROB
for the NI's four-beat R output queue, and a write tag once its B is in
the two-entry B queue. While no response has reached the NI, a core
can therefore have exactly 64 ARs and 64 AWs taken. With RREADY and
BREADY held low it can have 64 reads taken plus one for each burst whose
last beat is in the R queue (68 with one-beat reads), and 66 writes and
atomics. In either case the last atomic among the AWs may still be
waiting for its read tag.

Read tag t owns ROB beats 16t to 16t + 15, so a response always has
room. The ROB is a 1,024-beat 1R1W RAM.

At full rate the ejection port delivers 16 beats of a 16-beat read in
17 flits, so reads return at most 16/17 of a beat per cycle. With 64
tags of 16 beats that rate holds while the round trip, from the request
head leaving the NI to the last beat leaving on R, is at most 1,088
cycles. These figures hold for responses from one tile. When responses
from several tiles meet at the ejection port and on R, the rate is free.

Ordering
~~~~~~~~

R bursts of one ID come back in the order of their requests, each burst
whole. Bursts of different IDs come back in any order, but never
interleaved. B responses of one ID come back in AW order. An atomic
takes a place in both orders of its AWID. Its place in the read order
is fixed at its AW handshake. ARs of that ID accepted in an earlier
cycle or in the same cycle come first, and ARs accepted later come
after. To keep this, AR handshakes wait while an accepted atomic has
not yet been given its read tag. Nothing is ordered between different
IDs.

Since the NI restores the B order itself, the network only has to keep
the order of writes and atomics that share an AWID and a destination
tile (a pair below). Reads, and writes that need no order, are sent
adaptive. A write that must stay behind an earlier one of its pair is
sent ordered, which means ``ordered`` is set in its head, it takes the
request escape VC, and every router keeps it on the primary port. Two
ordered requests of one epoch from one NI to one tile therefore arrive
in the order they were sent. In this section a write is a write or an
atomic.

Decision
^^^^^^^^

Writes pass one decision stage in AW order, once the whole burst is in
the write buffer. The stage looks at the write tags and at a mode bit
per AWID and sends each write one of three ways. In the rules below e is
the write's own epoch, taken at its AW handshake (see `Epoch hold`_),
and a write of the pair is outstanding from its own decision until it
completes (see below).

1. If an outstanding write of the pair went adaptive, or went ordered
   with epoch !e, the write waits in the park buffer. It leaves when no
   such write is left, goes ordered with its own epoch e, and sets its
   AWID's mode bit.
2. Otherwise it goes ordered if its AWID's mode bit is set, if an
   outstanding write of the pair went ordered with epoch e, or if the
   next write queued behind it belongs to the same pair.
3. Otherwise it goes adaptive, with ``ordered`` clear, like a read.

A write counts as outstanding from the cycle after its decision, before
its head has been injected, so a write decided in the next cycle
already sees it. For ordering, a write or atomic completes when its
response packet has arrived at the NI, when it is answered by an error
response, or when it times out, whichever comes first. For an atomic
the response packet is the one that carries its old value, so it
completes here before its R beat and its B reach the core. We stop the
count there on purpose, because the R beat can wait in its ID's read
order behind a later atomic of the same AWID that is itself parked
behind this one. A timed-out write stops counting at its timeout even if
it is still in the network, because its destination discards it once it
is older than TIMEOUT - 64 cycles (see `Packet lifetime`_). The pair
compare and the park buffer see a completion at most two cycles after
the response's last flit is taken or the timeout is declared, and the
epoch hold one cycle later.

The next write queued behind a write is the next AW the NI accepted
that goes to the network (an AW answered locally with an error is
skipped). It counts when its AW handshake came before the handshake of
the first write's last W beat, unless it is an atomic still waiting in
the AW stage for a read tag. One that came later counts only if its
write tag was given out at least a cycle before the first write's
decision, which the core cannot see, so a test must accept either way
for it.

The mode bit of an AWID is set when a parked write of that AWID leaves
the park buffer. It is cleared once the NI holds no write of that AWID,
that is, the B of every write and atomic it accepted with that AWID has
been queued for the core. An atomic whose response has arrived
therefore keeps the mode bit set until its B is queued, although it no
longer counts for ordering.

``ordered`` is fixed at the decision. ``base.epoch`` of every request
was fixed at its handshake and is not changed by the decision, the
park buffer, the epoch hold or a quiet drain. That same value selects
the epoch hold below, and the router looks up the own table of the tile
in the bank it names.

Park buffer
^^^^^^^^^^^

The park buffer holds two writes with their data. Writes of other pairs
pass a parked write, so a write that waits for a lost or slow
predecessor does not hold up unrelated traffic. A write whose pair
matches a parked write also parks, behind it, and writes of one pair
leave the park buffer in AW order. When a write has to park and both
entries are taken, the decision stage stops and the writes behind it
wait as well. From the cycle after it stops until it moves again the NI
takes no AW, so a request that the core offers meanwhile starts its
deadline only when it is taken. A write or atomic taken before the stop
and queued behind it can still time out. A parked write that can leave
goes ahead of the next decision in that cycle. The write buffer holds four bursts in all, so
two can stream while two are parked.

After a write has been decided, writes and atomics go to the network in
decision order. A parked write therefore rejoins behind the writes
decided while it waited.

Examples
^^^^^^^^

In these examples the round trip R is the time from a write's decision
to its completion, and writes are 16-beat bursts (17 flits).

* Writes W1, W2, W3 with AWID 3 to tile D, with W2's AW accepted
  before W1's last W beat. W1 goes ordered because W2 is queued behind
  it, W2 goes ordered because W1 is outstanding and ordered, and so on.
  Nothing waits.
* The same, but W2's AW arrives well after W1's last beat. W1 goes
  adaptive. W2 parks until W1's B arrives, goes ordered and sets mode
  bit 3. Every later write of AWID 3 goes ordered while any write of
  AWID 3 is left in the NI.
* AWID 3 alternates between tiles A and B (A1, B1, A2, B2 and so on),
  back to back. A1 and B1 go adaptive, A2 and B2 park, and A3 stops the
  decision stage because it must park behind A2. When A1 completes A2
  leaves ordered and sets mode bit 3, B2 leaves when B1 completes, and
  from then on every write goes ordered.
* AWID 3 rotates over tiles A, B, C and D. A1 to D1 go adaptive, A2 and
  B2 park, and C2 stops the decision stage. A2 and B2 leave as A1 and
  B1 complete, and C2 and D2 wait for C1 and D1 in turn, ordered
  because the mode bit is set by then.
* Writes with AWIDs 0 to 15, each to its own tile, or one AWID whose
  writes never follow another of the same pair, all go adaptive and
  none waits.
* At T the epoch changes from 0 to 1. W1 (AWID 3, D) was accepted
  before T, went ordered with epoch 0 and is outstanding. W2 of the same
  pair, accepted after T, has epoch 1 and parks until W1 completes, then
  goes ordered with epoch 1. A write accepted before T but decided after
  it keeps epoch 0, so it follows W1 ordered without parking. A write to
  another tile goes ordered or adaptive by the rules and is not parked.
* AWID 2 sends atomic X1 to tile B, which goes adaptive and is held in
  the network, then atomic X2 to B, which parks behind X1. Atomic Y to
  tile A, with a write of the same pair right behind it, goes ordered
  with epoch 0. Y's response packet arrives and Y completes for
  ordering, although its R beat waits in AWID 2's read order behind X1
  and X2 and its B waits for that R beat. X1's response arrives, so X2
  leaves ordered with epoch 0, the epoch of its handshake. No head waits
  for the epoch hold here, because Y no longer counts. If the epoch
  has changed to 1 meanwhile, an ordered request accepted after the
  change waits at injection until the responses of Y and X2 have
  arrived, and never for an R beat or a B.

Write rate
^^^^^^^^^^

The table gives the rate at which one core can keep writing once the
first round trip of a period of activity is over. A period of activity
of an AWID starts when its mode bit is clear. The NI sends at most one
flit per cycle, which is 16/17 of a beat per cycle for 16-beat writes,
and keeps 64 writes outstanding, so a round trip above 1,088 cycles
limits every pattern to 64 writes per round trip.

.. list-table::
   :header-rows: 1

   * - pattern
     - wait in a period of activity
     - rate after it
   * - one AWID, one tile
     - none if the second AW comes before the first write's last W
       beat, else one round trip before the second write
     - full injection rate
   * - one AWID rotating over two tiles
     - one round trip, from the third write on
     - full injection rate
   * - one AWID rotating over four tiles
     - one round trip, from the fifth write on, plus the time between
       the completions of the first and last write of the first round
     - full injection rate
   * - many AWIDs, no pair repeated while outstanding
     - none
     - full injection rate

Full injection rate here is the rate that the NI's injection port and
the router's local input grant, shared with reads and responses.

Timeouts and order
^^^^^^^^^^^^^^^^^^

A write behind a timed-out write of its pair stays parked until that
timeout, then goes ordered. Its own deadline runs from its own AW
handshake, so it can time out as well. When that happens before its
head has left, it still completes with SLVERR at its timeout, and its
packet is still sent when its turn comes and is discarded at the
destination as stale. For example, with TIMEOUT at 2,000, W1 (adaptive)
is lost in a dead tile, and W2 of the same pair is accepted 100 cycles
later. W1 times out between 2,000 and 2,130 cycles after its AW. W2
then leaves with at most 100 cycles of its own deadline left, or it has
already timed out, answered SLVERR, and is discarded at its
destination.

Where order is free
^^^^^^^^^^^^^^^^^^^

Writes of different AWIDs, and writes of one AWID to different tiles,
may be performed at their destinations in any order, and so may a read
and a write. The last write performed at an address wins. Only the B
order per ID, the R order per ID and the order of writes within a pair
are kept.

Write data
~~~~~~~~~~

The NI buffers a whole write burst before it injects the packet, so
W beats are accepted only for an AW that has been accepted, and a
write packet is sent without gaps. Four bursts can be buffered, two of
them parked (see `Park buffer`_). The core
may offer W beats before or together with their AW, but the first beat
of a burst is taken two cycles after the AW handshake at the earliest.

WSTRB is sent only when some strobe bit of the burst is clear. In that
case the head has ``strobed`` set and strobe flits follow it, before
the data. Strobe flit i holds the strobes of beats 8i to 8i + 7, beat
8i + j in ``data[j*StrbBits +: StrbBits]``, and unused positions are
zero. A burst of n beats has ((n - 1) / 8) + 1 strobe flits (integer
division), so one or two.

Atomics
~~~~~~~

An atomic is an AW with AWLEN 0 and AWUSER ``ATOMIC_FETCH_ADD`` or
``ATOMIC_CAS``, and one W beat. It works on the 64-bit little-endian
word at ``addr & ~7`` of the destination tile (address bits 2:0 are
ignored). WSTRB is ignored.

.. list-table::
   :header-rows: 1

   * - W beat bits
     - ``ATOMIC_FETCH_ADD``
     - ``ATOMIC_CAS``
   * - ``data[63:0]``
     - value to add
     - compare value
   * - ``data[127:64]``
     - ignored
     - swap value

Fetch-add writes old + add, modulo 2^64. Compare-swap writes the swap
value when the old value equals the compare value, and writes the old
value back otherwise. The old value is returned in either case, so
software compares it with its compare value to see whether the swap
took place.

The write always covers all eight bytes of the word, even when
compare-swap writes the old value back. Each new byte depends on the
whole old word, through the carry of fetch-add or the comparison of
compare-swap. When part of the old word is unknown, for example after a
write cut by reset or a write that completed with SLVERR, the whole word
is unknown after the atomic.

The old value returns as one R beat with RID equal to AWID, RDATA[63:0]
holding the old value, the other RDATA bits zero, and RLAST set. The
atomic also completes with one B with BID equal to AWID. Both carry the
same response. The R beat is sent in the ID's read order. The B is
released when the R beat enters the NI's R output queue and is then
sent in the ID's write order, so the B never comes before the R beat
has been queued, but either can reach the core first.

Timeout and generations
~~~~~~~~~~~~~~~~~~~~~~~

A request has a deadline from its AR or AW handshake. The deadline is
TIMEOUT cycles later (see :doc:`regs_ni`, 0 disables it), and it runs
while the request waits for W beats, in the park buffer or behind an
epoch hold. A sweep visits one tag per cycle, alternating between read
tags and write tags, so each tag is checked every 128 cycles. The check
is pipelined over three cycles (start time read, compare, time-out). A
request times out no earlier than TIMEOUT cycles after its handshake,
and normally within TIMEOUT + 130 cycles. The sweep pauses while a
timeout event waits to be reported, which can add a cycle per earlier
timeout. A request that times out completes with SLVERR (all beats of a
read, data zero) and the NI reports ``EVENT_TIMEOUT`` on ``event_o``.
An atomic is timed by its read tag, and its B completes with its R. A
request answered locally with an error (see `Supported transactions`_)
has no deadline.

A request that times out before its head has been injected is still
sent when its turn comes. Its stamp is then older than TIMEOUT, so its
destination discards it (see `Packet lifetime`_), and no response
comes back.

Each tag has an 8-bit generation (``GenBits``), zero after reset, that
is sent in the request head and returned in the response. It advances by
one when the tag times out. A response whose tag is not waiting for a
response, or whose generation differs from the tag's, is dropped whole.
Every beat of a read response is checked against the generation again
before it is written to the ROB, so a response that is arriving when its
tag times out writes nothing after the timeout. Such a tag is not reused
until that packet's tail, or a poisoned tail, has been received.

A generation repeats only after 256 timeouts of one tag. Each of those
timeouts comes at least TIMEOUT cycles after the head it times out was
injected, and two timeouts of one tag are at least 128 cycles apart, so
a repeat takes at least 256 x max(TIMEOUT, 128) cycles. This is the
bound: a response that reaches the NI less than 256 x max(TIMEOUT, 128)
cycles after its request head was injected is matched to its own request
or dropped, and never completes another one. TIMEOUT here is the
smallest value programmed in that time. With TIMEOUT at 128 or below the
bound is 32,768 cycles, and with 2,000 it is 512,000 cycles. The drain
interval of the time unit, which bounds how long a packet can stay in
the network, must be shorter than this bound. For example, a 16-beat
read whose response is stuck behind a dead link while TIMEOUT is 1,000
can be answered up to 256,000 cycles later and is still dropped, because
its tag has moved on to a different generation.

Packet lifetime
~~~~~~~~~~~~~~~

Generations alone cannot tell a late response from a new one after a
reset, when every tag starts again at generation zero. The time base
can, because it keeps running through a tile reset and is loaded again
by the sync. Every request head therefore carries ``stamp``, the low 32
bits of the time (``time_i``, registered on entry) in the cycle of its
AR or AW handshake, and the tag keeps the same value. The response
returns it unchanged. The stamp and the deadline start together, so a
request is performed at its destination before its source can time it
out, or never.

The NI takes no request from the network until ``time_valid_i`` has
been high for a cycle after reset, and network requests wait in the
ejection buffer until then. It takes no AR or AW of its own core until
TIMEOUT cycles have passed since that cycle, as counted with the
TIMEOUT value of each cycle (HOLD bit 5). AR and AW readies stay low
until then. A request that the tile sent before its reset has by then
been performed or will be discarded at its destination, so no new
request can overtake it. With TIMEOUT at its reset value of 65,536
this wait is about 171 us at 384 MHz, and software that programs a
smaller TIMEOUT right after reset shortens it. With TIMEOUT at 0 the
readies rise one cycle after ``time_valid_i``. Once the wait has ended,
a later change of TIMEOUT, raised or lowered, does not start it again,
so the wait only covers the TIMEOUT values programmed while it ran.

Ages are taken modulo 2^32 as signed values, so a stamp up to 2^31 - 1
cycles old (5.6 s at 384 MHz) is read correctly, and one that is ahead
of the local time by the time base's one-cycle error reads as a
negative age. No packet lives that long, because the drain interval
bounds its time in the mesh and the checks below remove any request or
response older than TIMEOUT, which is at most 2^24 - 1. Two checks use
the stamp when TIMEOUT is not 0:

* A request from the network whose age at the NI is TIMEOUT - 64 or
  more is taken from the ejection buffer whole and dropped. It is never
  performed and never answered, and the NI counts it in STALE_REQUESTS
  and reports ``EVENT_STALE_REQUEST``. A request that passes the check
  joins the NI's request order at once, so it is performed before any
  request that its source issues after the request's own timeout. The
  64 cycles cover the one-cycle error of the time base, the registered
  time and the intake pipeline with a wide margin.
* A response whose stamp differs from its tag's stamp, or whose age is
  TIMEOUT or more, is dropped whole, like a response of the wrong
  generation, and writes nothing to the ROB. The NI counts it in
  STALE_RESPONSES and reports ``EVENT_STALE_RESPONSE``. Its tag goes on
  waiting and times out, so the core sees SLVERR.

Events for stale packets go out when no timeout or poisoned-request
event is waiting. One of each kind waits for its turn, and a further one
that comes while it waits is counted but not reported.

For example, with TIMEOUT at 1,500, a read from A to B that waits 2,000
cycles in B's SRAM returns to A with an age of about 2,000 and is
dropped, although its tag has not yet been reused, so the core sees
SLVERR from the timeout and never the old data. A write from A that is
delayed 1,450 cycles on the old tables before it reaches B is dropped
at B. If it had reached B after 1,400 cycles it would have been written
before any later write of A to the same address could arrive, since A
sends that write only after the first one's SLVERR.

Note that the age covers the whole round trip, including the time a
request waits at its destination behind earlier requests. A new read
that A queues at B behind reads held in B's SRAM also ends with SLVERR
if the SRAM lets go too late for the bursts ahead of it to leave within
the new read's own TIMEOUT. That is an ordinary timeout. The lifetime
rules only promise that no read completes with another request's data.

All NIs of a mesh must have the same TIMEOUT, because the remote NI
applies its own. TIMEOUT must be larger than 64 when it is not 0.

The stamp costs no flit. In the small build a head takes 122 of the 128
data bits: the 32-bit stamp fits because a request carries only the 24
byte-offset bits of its address, since the destination is already in
``base.dst``. The large build uses 130 of 256 bits.

Errors from the network
~~~~~~~~~~~~~~~~~~~~~~~

A transaction completes with SLVERR when its response is an error
response packet, a response with ``resp`` other than OKAY, or a
response closed by a poisoned tail (head and tail both set on a flit
inside an open packet). A read answered this way returns all its
beats with SLVERR and RDATA zero, including beats that arrived before
the poisoned tail.

A write or atomic that completes with SLVERR may have been performed
at its destination in whole, in part or not at all. A request lost in
the network is never performed, while a timed-out one can still be
performed after its SLVERR. Beyond the waits described under
`Ordering`_, the NI does not hold later requests of the same ID back
until such an error is known. An atomic issued behind a
failed write of its ID therefore works on whatever the word holds when
the atomic is performed, and the write's SLVERR can arrive after the
atomic's R beat.

Epoch hold
~~~~~~~~~~

The NI registers ``epoch_i`` on entry. Every request (read, write or
atomic) takes the registered epoch once, in the cycle of its AR or AW
handshake, together with its stamp and the start of its deadline, which
come from the registered time of that same cycle. That is ``epoch_i``
of the cycle before the handshake. The value goes into ``base.epoch``
of the head and is never sampled again, so the stamp, the epoch hold
and the bank of the own table always agree. For example, with the
registered epoch changing from 0 to 1 at cycle T, an AW taken at T - 1
is sent with epoch 0 even if its data arrives much later, and one taken
at T is sent with epoch 1.

Because the primary path can change with the epoch, an ordered request
of one epoch could overtake an earlier one of the other epoch. To avoid
this the NI counts its ordered requests per epoch from the injection of
their head until they complete (completion as defined under
`Decision`_), and holds an ordered request of epoch e at injection,
without stopping reads, while any ordered request of epoch !e is
counted. Adaptive writes are not counted and are not held themselves,
but they leave in decision order, so one behind a held ordered request
waits with it. The count starts at injection rather than at the
decision, so a held head never waits for one queued behind it. A
completion reaches these counts a cycle after it is seen by the pair
compare, so the hold can last a cycle longer than the last request it
waits for.

A write of a pair never leaves ahead of an earlier write of that pair
with the other epoch. Writes reach the decision in AW order and take
their epochs in that order. A write with epoch e behind an outstanding
write of its pair with epoch !e parks (rule 1), and it leaves only once
that write has completed. Writes of different pairs can leave with
mixed epochs, for example a parked write with epoch 0 behind a write
with epoch 1 decided while it waited, and the epoch hold then keeps
the later one back until the ordered requests of epoch 1 have
completed.

A request keeps its epoch however long it waits in the NI. The old bank
is released at least DRAIN cycles after the change, and DRAIN is at
least TIMEOUT, so a request of the old epoch whose head is still in the
NI at the release (one that waited for its W beats or in the park
buffer, for example) has passed its deadline. Its head is sent when its
turn comes, the router drops and logs it as a packet of a released
bank, and its timeout answers the core with SLVERR.

A timed-out ordered request may still be in the network or being
performed at its destination. When an ordered request of epoch e times
out after its head was injected, the NI also marks epoch e stale. While
epoch ``!epoch_i`` is stale, ordered requests are held until ``old_bank_released_i`` has
been high for SETTLE cycles in a row, and then the mark is cleared.
Release of the old bank means that no packet of that epoch is still
moving, and the destination NI performs requests in the order they
arrive, so SETTLE only has to cover a write that had already reached
its destination NI. It must be at least the time the destination takes
to perform its queued requests.

Quiet commit
~~~~~~~~~~~~

When the old and new tables together could close a cycle of escape
channel dependencies, software sets CONTROL.quiet on every NI before it
arms the commit (see :doc:`regs_ni`). The NI then keeps a drain flag,
which it sets in the cycle its registered epoch changes and clears in
the first cycle ``old_bank_released_i`` is high after that. While quiet
is set and the flag is set (HOLD bit 4):

* AR and AW readies are low, so no request of the new epoch is taken.
  W beats of writes already taken are still accepted;
* requests taken before the change are injected as usual, with the old
  epoch of their handshake, so every request in the network during the
  drain carries the old epoch;
* a response head keeps the epoch of the request it answers instead of
  taking ``epoch_i``, so responses travel on the old tables as well.
  An error response for a request dropped by the local guard also keeps
  that request's epoch.

The readies depend only on registered state. Because the flag and the
new registered epoch appear in the same cycle, the last request taken
before the drain has the old epoch and the first one taken after it has
the new one.

With DRAIN at least TIMEOUT, every request taken before the change has
passed its deadline by the release, so a request that is still
unanswered then has timed out at its source or will within the sweep's
130 cycles. Its late response carries the old epoch and is dropped by
the first released router on its way, or by the source as stale (see
`Packet lifetime`_). A request whose head is still in the NI at the
release is handled as described under `Epoch hold`_. Outside the drain,
and whenever quiet is clear, every head carries the epoch described
there.

For example, with quiet set, a commit at T = 50,000 and DRAIN 0x800,
a read accepted at 49,990 leaves during the drain with the old epoch
and is answered on the old tables, and its deadline runs from 49,990. A
read offered at 50,010 is not accepted until the first cycle after the
local release, at about 52,048, and then carries the new epoch, with
its stamp and deadline starting there. The write response for a write
that arrived from the network at 49,990 is injected at 50,030 with the
old epoch.

Manager port
------------

Requests from the network are taken from the ejection buffer one packet
at a time and issued to SRAM in that order, except for atomics, which
are described below. A read request becomes one AR. A write request is
buffered whole (two write packets can be buffered) and becomes one AW
and its W beats, with the strobes from its strobe flits or all ones.
The NI uses ID 0 and AxSIZE ``SizeFull``, INCR bursts with the request's
length, and expects responses in order.

At most four reads and four writes are in flight on the manager port,
each from its AR or AW until its last R beat or its B, and an atomic's
read and write count among them. A read response packet takes a cycle
for its head and one per beat, so 16-beat reads keep the full rate of
16 beats in 17 cycles as long as the SRAM returns the first R beat of a
burst at most 50 cycles after its AR handshake and the other beats back
to back.

Write bursts, once buffered, are written to SRAM without waiting for
earlier B responses. An atomic is taken out of the request order into
its own register, and later requests go on around it. The atomic waits
until every write issued before it has received its B. It then reads the
beat holding its word (AR at the offset with its low
``$clog2(StrbBits)`` bits cleared, one beat), computes the new value in
the cycle after the R beat, writes that beat with WSTRB set on the
word's 8 bytes only, and waits for the write's B. The atomic's AR and
AW go ahead of later requests on their channels.

Until that B has arrived, a later request whose beats include the beat
of the atomic's word waits, and so does every request behind it. The
next atomic is taken aside into a second register, where it counts the
writes issued before it, and starts once the one in progress has its
write's B, which it would need in any case. A third atomic waits in the
request order and holds up the requests behind it. So one atomic is in
progress at a time, while reads and writes to other beats keep several
transactions in flight. For example, with the stream fetch-add on X, read of Y,
write of Z, the read and the write are issued while the fetch-add waits
for earlier writes, and a following read of X waits until the
fetch-add's B.

Atomicity therefore holds against every network access to the tile. The
local core's own accesses to tile SRAM do not pass through the NI and
are not atomic against it.

A request with ``poison`` set in its head, or closed by a poisoned
tail, is dropped without touching SRAM. The NI answers it with an
error response and reports ``EVENT_POISONED_REQ``.

A read beat or B with a response other than OKAY makes the response
fail at the requester. For a B the write response carries SLVERR. For
a read beat the NI closes the response packet with a poisoned tail and
drops the rest of that burst.

Responses always sink at their source, because the ROB and the B state
were reserved at issue. The ejection side drains the response VCs
independently of the request VCs, and the injection side keeps one
open packet per message class, so a stalled request packet never holds
up a response.

Packets
-------

Every packet the NI sends or accepts uses ``head_t`` in the low bits of
its head flit. The NI sends the bits above ``head_t`` as zero and
ignores them on receipt. The route field is sent as zero and the
router fills it.

.. list-table::
   :header-rows: 1

   * - kind
     - flits
     - message class and VC
   * - ``KIND_READ_REQ``
     - head only
     - request, adaptive
   * - ``KIND_WRITE_REQ``
     - head, strobe flits if ``strobed``, AWLEN + 1 data flits
     - request, escape if ordered, else adaptive
   * - ``KIND_ATOMIC_REQ``
     - head, one operand flit (the W beat's data unchanged)
     - request, escape if ordered, else adaptive
   * - ``KIND_READ_RSP``
     - head, ``len`` + 1 data flits
     - response, adaptive
   * - ``KIND_WRITE_RSP``
     - head only
     - response, adaptive
   * - ``KIND_ERROR_RSP``
     - head only
     - response, adaptive

An atomic's response is a ``KIND_READ_RSP`` with ``atomic_op`` set and
one data flit holding the old value in ``data[63:0]``. The NI picks an
adaptive VC of the class that has a credit. AXI packets never use the
scheduled VC.

Head fields sent by the NI:

.. list-table::
   :header-rows: 1

   * - field
     - requests
     - ``KIND_READ_RSP``, ``KIND_WRITE_RSP``
     - ``KIND_ERROR_RSP``
   * - ``base.epoch``
     - registered epoch at the AR or AW handshake (see `Epoch hold`_)
     - ``epoch_i``, the request's during a quiet drain
     - ``epoch_i``, the request's during a quiet drain
   * - ``base.src``
     - ``tile_xy_i``
     - ``tile_xy_i``
     - ``tile_xy_i``
   * - ``base.dst``
     - from the address
     - request's ``src``
     - request's ``src``
   * - ``ordered``
     - 0 read, write and atomic see `Decision`_
     - 0
     - 1 when it answers a write or atomic, else 0
   * - ``poison``
     - 0
     - 0
     - 0
   * - ``id``
     - ARID or AWID
     - request's ``id``
     - request's ``id``
   * - ``tag``, ``gen``
     - read tag (read, atomic) or write tag (write), its generation
     - request's ``tag``, ``gen``
     - request's ``tag``, ``gen``
   * - ``len``
     - AxLEN (0 for an atomic)
     - request's ``len`` (0 for a write)
     - 0
   * - ``strobed``
     - set if a strobe bit of the write burst is clear
     - 0
     - 0
   * - ``atomic_op``
     - AWUSER for an atomic, else ``ATOMIC_NONE``
     - request's ``atomic_op``
     - request's ``atomic_op``
   * - ``resp``
     - OKAY
     - OKAY or SLVERR
     - SLVERR
   * - ``addr``
     - AXI address bits 23:0 (the byte offset)
     - 0
     - 0
   * - ``stamp``
     - time of the AR or AW handshake (see `Packet lifetime`_)
     - request's ``stamp``
     - request's ``stamp``

On receipt the subordinate side finds the tag space of a response from
its kind. ``KIND_READ_RSP`` names a read tag, ``KIND_WRITE_RSP`` a write
tag, and ``KIND_ERROR_RSP`` a read tag when ``atomic_op`` is set or
``ordered`` is clear, else a write tag. An error response for an atomic
completes both its R and its B.

The router can deliver a response on any response VC, the escape VC
included, and a request on any request VC. The NI drains all of them.

Packets that do not fit their class are consumed and dropped: a
request kind on a response VC, a response kind on a request VC, and a
``KIND_SCHED`` packet on either. Flits on the scheduled VC go to the
core (see Scheduled ejection in :doc:`slots`). A guard head whose kind
is not a request is taken and not answered.

Flow control
------------

The NI keeps credit counters for the router's local input buffer as an
upstream router does. Each VC may hold the flits that RESERVE reserves
for it (``inject_reserve_i``), and beyond that flits are counted
against a shared pool of INJECT_SHARED flits (see :doc:`regs_ni`). Each
credit on ``inject_credit_i`` frees one flit of its VC. For example,
with RESERVE at 1 for every VC, INJECT_SHARED is 57, and the NI holds at
most 60 request flits (the shared 57 and one reserved flit on each of the
three request VCs) and 64 flits in all. The NI registers the
reservations, so it follows a write to RESERVE one cycle later. That is
harmless because RESERVE and INJECT_SHARED may only change while the NI
has no flit in the buffer.

The router may have ``NiEjectDepth`` (4) flits of each VC in the NI that
are not yet credited back. The NI returns one credit on
``eject_credit_o`` for every flit, at most one per cycle. On most VCs the
ejection buffer holds those four flits, and a flit is credited once it
has been taken out, two cycles later at the earliest. Counted from the
flit leaving the router, that loop takes six cycles, so one such VC alone
carries four flits in six cycles and a full-rate stream needs two VCs.

The request escape VC carries every ordered write to a tile, so a stream
of one AWID to one tile has no second VC. Its buffer therefore holds
``NiEjectDepth + NiEscapeSpare`` (6) flits, and its credits can go back
early. While fewer than ``NiEscapeSpare`` (2) flits in the buffer have been
credited, an arriving flit is credited in the next cycle, and a flit
that is taken out while some are credited ahead owes no credit of its
own. The loop then takes four cycles, so the VC carries one flit per
cycle as long as the flits are taken out at that rate. For example, a
write streaming in at one flit per cycle, each flit taken out in the
cycle after it arrives, has every flit credited in the cycle after its
arrival, and at most one flit in the buffer is counted ahead. An early
credit that cannot go out at once, because other credits are owed, waits
behind them, and the scheduled VC's credits go first.

Reset
-----

Reset clears every tag, counter and buffer of the NI. All AXI ready
signals, ``guard_error_ready_o`` and the register bus ``ready`` are low
during reset and in the first cycle after ``rst_ni`` rises. AR and AW
readies then wait for the time base and one TIMEOUT (see `Packet
lifetime`_). R, B, AR,
AW and W valids and ``inject_valid_o`` are low during reset.

Transactions in flight are forgotten. A W burst cut by reset is not
completed on the manager port, and SRAM may hold part of it. The NI
does not answer any request it took before reset. A response that
arrives after reset for a request issued before it can match a reused
tag with generation zero, but not its stamp, since the new request was
stamped later, and it is dropped as stale (see `Packet lifetime`_).
The link-mask fence still comes first. A tile reset takes the tile's
links down, and each neighbour sets the mask bit of its link to the
tile. The router treats a masked port as dead, so a packet that would
leave toward the reset tile is dropped at the neighbour (a response is
dropped and logged, a request is answered with an error). Software
clears those mask bits, with 0x5 to each link's CONTROL, once the drain
interval has passed since the end of the reset tile's bring-up (see
Link-down in :doc:`link`). A packet that already holds the neighbour's
output VC when the link goes down is discarded by the link to its tail,
even after the link comes back (see :doc:`link`).
