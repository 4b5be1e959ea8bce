Time base and commit
====================

``lny_time`` keeps the tile's 64-bit time, which advances by one every
core cycle. One router, the root, is chosen by software (normally the
one nearest the mesh centre). It floods sync words over the links, and
every other router sets its time from the first sync of a new flood so
that all counters in the mesh agree within one cycle. The same unit
holds the epoch that the network interface stamps on new packets,
switches it at a programmed commit time T, and releases the old table
bank once a drain interval has passed and no packet of the old epoch is
left in the router.

The register map is in :doc:`regs_time`. In ``lny_router`` the unit is
the instance ``u_time``, so a testbench can read ``u_time.time_o`` and
the other outputs below at every tile.

Ports
-----

All signals run on ``clk_i`` with the active-low asynchronous reset
``rst_ni``. Arrays marked ``[4]`` are indexed by mesh port (N 0, E 1,
S 2, W 3) and arrays marked ``[5]`` by router port (L is 4).

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``time_o``
     - out
     - ``logic [63:0]``
     - the time, registered
   * - ``time_valid_o``
     - out
     - ``logic``
     - the time has been set by a sync, or this router is the root
   * - ``time_load_o``
     - out
     - ``logic``
     - high in the first cycle in which ``time_o`` shows a value that
       was loaded rather than reached by the +1 step
   * - ``epoch_o``
     - out
     - ``logic``
     - the epoch of new packets
   * - ``commit_o``
     - out
     - ``logic``
     - high in the cycle in which the commit takes effect
   * - ``bank_live_o``
     - out
     - ``logic [1:0]``
     - bank ``b`` is live or armed and refuses table writes
   * - ``bank_released_o``
     - out
     - ``logic [1:0]``
     - bank ``b`` has been released, so a packet whose epoch names it
       is dropped
   * - ``old_bank_released_o``
     - out
     - ``logic``
     - no drain is running. Goes to the network interface.
   * - ``link_up_i``
     - in ``[4]``
     - ``logic``
     - the link carries traffic
   * - ``link_trained_i``
     - in ``[4]``
     - ``logic``
     - one-cycle pulse when the link resumes after any training
   * - ``clock_offset_i``
     - in ``[4]``
     - ``clock_offset_t``
     - the link's trained clock offset, in 1/256 cycle
   * - ``pad_step_i``
     - in ``[4]``
     - ``pad_step_t``
     - the length of the pad that delivered the word now at the router
       input boundary, minus the length that training set (signed)
   * - ``latency_i``
     - in ``[4]``
     - ``logic [4:0]``
     - the latency L of the link's last training
   * - ``sync_tx_valid_o``, ``sync_tx_msg_o``
     - out ``[4]``
     - ``logic``, ``sync_msg_t``
     - a sync for the link to send
   * - ``sync_tx_ready_i``
     - in ``[4]``
     - ``logic``
     - the link takes the sync in this cycle
   * - ``sync_rx_valid_i``, ``sync_rx_msg_i``
     - in ``[4]``
     - ``logic``, ``sync_msg_t``
     - a received sync, at the router input boundary
   * - ``pad_adjust_o``
     - out ``[4]``
     - ``logic [1:0]``
     - one-cycle request to lengthen (``01``) or shorten (``10``) the
       pad
   * - ``arrive_valid_i``, ``arrive_epoch_i``
     - in ``[5]``
     - ``logic``, ``logic``
     - a head flit at a router input boundary, or injected by the
       network interface
   * - ``leave_valid_i``, ``leave_epoch_i``
     - in ``[5]``
     - ``logic``, ``logic``
     - a head flit at a router output boundary, or ejected to the
       network interface
   * - ``drop_valid_i``, ``drop_epoch_i``
     - in ``[5]``
     - ``logic``, ``logic``
     - a packet dropped by the guard of that input
   * - ``ni_reg_req_i``, ``ni_reg_rsp_i``
     - in
     - ``reg_req_t``, ``reg_rsp_t``
     - the register bus of the network interface, watched so that the
       unit keeps a copy of TIMEOUT (0x0300) from every write the
       interface accepts
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus for 0x0400 to 0x05FF, answered one cycle after
       ``valid``

Phase and the window
--------------------

Every tile clock has its own phase. We describe a router's counter by
its phase φ relative to the root, in cycles: the counter takes the
value n at the rising edge that falls φ cycles after the root's counter
takes the value n. The root's φ is 0. If every φ in the mesh lies in
one half-open window one cycle wide, two counters read at the same
instant differ by at most one, because floor(t - φ1) and floor(t - φ2)
differ by at most one when φ1 and φ2 are less than a cycle apart.

The window is [cut - 1, cut), where the cut is a register of the root
between 1/256 and 1 cycle (CUT, in 1/256 cycle, 1 to 256, default
128). A phase that equals the cut belongs to the next cycle, so it is
placed at cut - 1. A router does not choose its phase, because that is fixed by its
clock, but it chooses the whole number of cycles in its counter, and
with it the whole part of φ. It picks the one that puts φ in the
window.

Phases are kept in 1/256 cycle. PHASE reads a router's own φ, so
bring-up software can run one flood, read every φ, put the cut in the
middle of the widest gap between them (taken around the circle), and
flood again.

Sync word
---------

A sync travels in the low 128 bits of the data field of a link control
word, which is the whole data field of the small build. It is laid out
as ``sync_msg_t`` in ``lny_pkg``:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``time_value``
     - 64
     - the sender's ``time_o`` in the cycle in which the link took the
       sync
   * - ``phase``
     - 16, signed
     - the sender's φ in 1/256 cycle
   * - ``cut``
     - 16
     - the root's cut in 1/256 cycle, 1 to 256
   * - ``generation``
     - 8
     - the flood the sync belongs to
   * - ``hops``
     - 8
     - the sender's distance from the root on the flood tree: 0 at the
       root, its parent's hops plus one elsewhere. 255 means that the
       sender has no parent.
   * - ``query``
     - 4
     - the sender's query number
   * - ``echo``
     - 4
     - the last query number that the sender took from this link
   * - ``echo_valid``
     - 1
     - the sender has taken a sync from this link since the link last
       came up, so ``echo`` is meaningful
   * - ``reserved``
     - 3
     - zero
   * - ``kind``
     - 4
     - ``CTRL_SYNC``

The link sends a sync ahead of any flit, follows it with eight idle
words, and presents it at the receiver with the timing of a flit (see
:doc:`link`). A sync whose CRC fails is lost as a whole, and a sync in
the link when it starts to train is lost as a whole too.

Per-hop arithmetic
------------------

Let a sync leave the sender S with ``time_value`` t and ``phase`` φS,
and arrive at the receiver R in cycle c. The link's trained pad puts the
arrival at the first receiver edge at or after the launch edge plus L
cycles, and the link's clock offset o (in 1/256 cycle, -128 to 127,
positive when R's edge comes later) tells R where that edge falls. In
1/256 cycle:

   δ = o mod 256, in [0, 256)

   ψ = φS + δ

   x = 1 if ψ >= cut, else 0

   φR = ψ - 256 x

and the value that R's counter should show in cycle c is

   t + L + x + s

where s is ``pad_step_i`` of the link in cycle c (-1 when the pad was
shortened by one cycle since training). We load the time so that
``time_o`` equals t + L + x + s + k in cycle c + k. The load is visible
three cycles after the arrival at the earliest (k = 3), and later when
syncs from several links wait for the same pipeline.

For example, with the cut at 128, φS = 100, o = -60 and L = 8, a sync
with t = 5000 gives δ = 196, ψ = 296, x = 1 and φR = 40. With the pad as
trained R shows 5009 in the arrival cycle.

After a load R compares the arrival time with the launch time. Exact
latency on a link means that a sync taken in the sender's cycle t is
presented in the receiver's cycle t + L. R measures

   m = (its own time in cycle c) - t - L

on every sync it receives, on the flood tree or off it, and requests
one pad step on that link (``10`` to shorten when m > 0, ``01`` to
lengthen when m < 0). After a load m equals x + s, so on the tree link
one step settles it. Because all phases share one window, m is -1, 0
or 1 on every link once the flood has passed, and with the pad as
trained only shortening is ever needed (see :doc:`link`, Pad change).
The request is made when the sync leaves the pipeline, which is
normally within the sender's eight idle words, so the step takes effect
before the next flit.

When a load moves a router's counter, each of its links becomes off in
both directions, and a router can only measure the direction into it.
So when R does not take a sync of its own generation and measures m of
1 or 2 either way, it answers with a sync on that link, which lets the
sender measure the other direction. Each measurement moves its
direction one step nearer, so a link carries a few syncs at most before
both directions read m = 0, and an exact sync is not answered. Larger
errors are stepped but not answered, because a pad that has reached its
end could not settle them and the two routers would trade syncs for
ever.

Flood
-----

The root starts a flood when software writes ROOT with 1, or COMMAND
with the flood bit. It takes the next generation number, latches CUT,
and sends a sync on every link that is up. Every sync that the root
sends until its next flood carries the latched cut. A sync is new for a
router when its generation g differs from the router's own generation G
by 1 to 127 (modulo 256), or when the router's time is not valid.

On a new sync a router that is not the root

* computes its time and φ as above, and loads the time unless it is
  valid and already equal to the computed value, so a second flood
  pulses ``time_load_o`` only where the time changes;
* takes g as its generation, records the link as its parent, takes the
  sync's hops plus one as its own and sets ``time_valid_o``. A sync whose
  sender has no parent gives the time and the generation but no parent
  (see `Parents and hops`_);
* sends a sync with its own time and φ on every link that is up, the
  parent link included, so both directions of every link see a sync.

A sync that is not new only moves the pad, unless it comes from the
parent (see `Retrain`_) or it gives a router a new parent (see `Parents
and hops`_). The root never loads from a sync, but it
adopts a newer generation, so that its next flood is newer than any
generation seen.

Syncs from the four links are held one per link and taken round robin
into two compute stages, at most one every two cycles. No sync is taken
while the second stage holds one or a software load is due, because a
load at the end of that cycle would make its distance to our time
stale. A sync that arrives while its link's holding register is
full is lost and counted. The sender's eight idle words keep this from
happening on one link.

A software load (COMMAND) can still show in the same cycle as the load of
a sync that was taken just before it. The software load then wins, so
``time_o`` shows LOAD_HI:LOAD_LO and the sync's load is dropped, while the
sync's generation, parent and forwarding take effect as usual.

Retrain
~~~~~~~

After a link finishes any training (``link_trained_i``), a router whose
time is valid sends a fresh sync on it. Software can force this on one
link by writing 0x3 to CONTROL of that link on either side (see
:doc:`regs_link`), which starts a keep retrain of both ends. A retrain
after drift gives the link a new clock offset, and a tile whose clock
has drifted has a new φ, so the routers below it on the flood tree may
need a new φ and a new whole cycle too.

A router therefore recomputes every sync that arrives from its parent
with its own generation, as if it were new, whether or not the link has
just trained. When the time, the φ or the hops it computes differ from
its own, it loads the time if that differs, takes the new φ and hops,
keeps its generation and parent, and sends a sync on every link that is
up. Its children recompute from that sync in turn, so the change moves
down the tree and nowhere else. Syncs of the same generation from other
links only move the pad (and may be answered) unless they give the
router a new parent, and the root recomputes nothing.

Every router converges after every retrain, whatever order its links
finish training in, and also after its parent link has gone down,
whether or not it comes back, as long as live links still join the
router to the root. Within a generation the parents form a tree rooted
at the root (see `Parents and hops`_). What a router computes depends only on its
parent's time and φ, which the parent's sync carries, and on the
offset, pad step and L of the parent link at the sync's arrival. Once
the parent and that link stop changing, the parent's last sync, sent
after its own last change or after the link's last training, whichever
came later, gives the router its final value, and every later sync from
the parent agrees with it. By induction from the root every router
settles. The syncs then stop, because a router sends only when its
time, φ or hops change, when it takes or loses a parent, when it
queries, when a link trains, or to answer a query or a pad error. A
router takes a new parent only a bounded number of times, as shown
below.

For example, let tile D drift by half a cycle, and let the link to its
child C finish training before D's parent link. C recomputes from D's
old φ and the link's new offset, and takes a φ, and possibly a time,
that are off by the drift. When D's parent link has trained, D takes
its new φ (and a new time if φ has left the window), sends it, and C
recomputes its old time and φ from it. With the other order D changes
first, and C takes the right values from the fresh sync of its own link.

A router whose time changes leaves its links off by that change in
both directions. Its neighbours measure its syncs and answer them (see
`Per-hop arithmetic`_), so each direction is exact once both ends keep
their times.

A sync that a retrain cut off is lost whole, and the fresh sync after
the training takes its place.

Parents and hops
~~~~~~~~~~~~~~~~

Every sync carries the sender's hops, its distance from the root on the
flood tree. The root sends 0, and every other router takes its parent's
hops plus one whenever it takes a sync from its parent. A router without
a parent has hops 255, after reset too, and a sync with 254 or 255 hops
offers no parent.

A router loses its parent when the parent link goes down, or when a sync
of its generation from the parent offers no parent, because the parent
has lost its own. It keeps its time and φ, sets its hops to 255 and
sends a sync on every link that is up, so its children lose it as well.
It cannot take a new parent at once. The neighbours that offer hops may
be its own descendants, whose hops still lead back to it, and two such
routers would then recompute from each other. So the router first
queries its neighbours and waits until each of them has taken its sync
of 255 hops.

Queries use three fields of the sync. Every router keeps a 4-bit query
number and advances it when it loses its parent and again when its
answers are in (see below). For each link it keeps
the query number of the last sync it took from that link, and it sends
that number back as ``echo`` in every sync on the link, with
``echo_valid`` set once it has taken a sync from the link since the link
came up. A router answers with a sync of its own on the link whenever it
takes a sync whose query number differs from the one it holds for that
link, or the first sync after the link came up. Its time must be valid,
or it must be the root.

After losing its parent, a router waits for an answer on every link that
was up at that moment. A sync on that link with ``echo_valid`` set and
``echo`` equal to the router's query number is an answer, and a link
that goes down answers for its neighbour. Links keep their syncs in
order, so a child takes any older sync from the router before the one
with 255 hops, and it has lost the router as parent before it answers.
When every answer is in, no neighbour is the router's child, and none
can become one, because a router with 255 hops offers no parent. The
router then has no descendant at all, and it takes the first sync of its
generation, on a link that is up, that offers hops: it records that link
as its parent, loads the time unless it agrees, takes the φ, cut and
hops, and sends a sync on every link that is up. Its hops may now be
higher than before. As the last answer arrives, the router also
advances its query number and sends a sync on every link that is up, so
every neighbour answers once more with what it offers now. Without that
second round a router whose last answer offered no parent would wait for
a neighbour that had already answered.

A router that has a parent leaves it for a neighbour of its generation
whose sync shows fewer hops than the parent's, that is, at least two
fewer than its own. This is needed after a reset (see `Reset`_), when a
router that took its time from a former child can move back above it,
and it lets a router that took a far neighbour move to a nearer one
after the second round of answers.

A new generation is taken from the first sync as in `Flood`_. When that
sync offers no parent, the router takes the time, φ, cut and generation,
sets its hops to 255 with no query to wait for, because no router is
its child in a generation it has just joined, and advances its query
number so that its neighbours answer with what they offer.

No two routers can come to recompute from each other. Among routers that
have a parent, hops fall strictly along every chain of parents of one
generation, because a router takes a parent only with its hops plus
one, and it leaves a parent for a nearer one only. A parent's hops can
rise only after it has lost its own parent, taken 255 hops and collected
its answers, and then it has no children. A sync may carry hops older
than the sender's current ones, but a sync sent before the sender lost
its parent is taken before the sync with 255 hops that follows it, and
the sender waits for that before it takes a parent again. A router with
255 hops has no parent, so no chain of parents can close on itself.

Each loss of a parent ends with a new parent once live links join the
router to a router with hops: the router's wait ends after one round
trip on each of its links, and the second round then brings the offer
of every neighbour. Between two losses of its parent, a router changes
parent only while its hops fall, so only a bounded number of times.

For example, in a 2x2 mesh let the root be tile 2, with tiles 0 and 3
one hop from it and tile 1 two hops away, below tile 0. The link from
tile 0 to the root goes down for good. Tile 0 sends 255 hops to tile 1,
which loses its parent and queries tiles 0 and 3. Tile 3 answers with 1
hop, and once both answers are in tile 1 takes tile 3 as parent with 2
hops. Tile 0 has meanwhile collected tile 1's answer and waits for an
offer, which comes with tile 1's sync of 2 hops. Tile 0 then takes
tile 1 as parent with 3 hops and follows every later retrain through it.

A sync whose CRC fails is lost (see :doc:`link`). A lost query or answer
delays the wait until the link next trains, when both ends send fresh
syncs. The query number advances twice for each loss of a parent, so it
wraps after eight losses, and a stale answer can pass for a fresh one
only if one link has lost every sync of eight losses in a row.

Error bound
-----------

The link's offset comes from the two ends' phase codes and the
measured round trip. Each code is low by less than 1/64 cycle, and the
offset takes half the difference of the two, so their rounding gives an
error below 1/128 cycle, of either sign. Any difference between the
wire flights of the two directions adds half that difference (a). The
errors of the hops on a router's path from the root add up, so a router
h hops from the root has a phase error E below h (1/128 + a/2) cycles.

Counters differ by more than one at some instant only when two true
phases lie more than a cycle apart, and that can happen only to routers
whose computed φ lies within E of the cut on one side or the other. If
software places the cut in a gap between tile phases that is at least 2E
wide, every pair of counters agrees within one cycle. A narrower gap does
not by itself give a difference of two, because the per-hop errors have
both signs.

For an 8x8 mesh at 384 MHz with the root at the centre tile (4, 4), as
the mesh tests place it, the figures are:

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - period T
     - 2,604 ps
   * - error a hop from the rounding of the phase codes
     - below T/128, 20.3 ps
   * - flight asymmetry a between the two directions of a link
     - 20 ps in the mesh tests (``+flight_skew=20``), so a/2 = 10 ps a
       hop
   * - error a hop
     - below 30.3 ps (20.3 ps with equal flights)
   * - hops h from the root
     - at most 8
   * - phase error E
     - below 243 ps, 0.093 cycle (163 ps, 1/16 cycle, with equal
       flights)
   * - gap around the cut that the bound needs, 2E
     - 486 ps, 0.187 cycle (326 ps, 1/8 cycle, with equal flights)

Put the other way, a gap g guarantees one cycle on 8 hops only while
a/2 stays below g/16 - T/128, so no flight asymmetry at all is allowed
below a gap of 1/8 cycle. With 64 tile phases spread evenly around the
cycle the widest gap is 1/64 cycle (41 ps), far below 2E, so the bound
promises nothing there, and the largest difference depends on the signs
of the per-hop errors of the few routers nearest the cut.

How the target is measured
~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench reads every router's ``time_o`` 1 ps after each rising
edge of each tile clock, over a window of at least 1,000 cycles that
starts once every router shows ``time_valid_o``, and takes the largest
difference between any two values read at one instant. The target is a
largest difference of one.

Epochs and commit
-----------------

After reset the epoch is 0, no commit is armed and no bank is live or
released, so both table banks can be written and packets use bank 0.
This is the state in which the tables are first loaded.

A commit changes the tables on every router at one time value T. Software
writes the shadow bank (the bank not named by the epoch) on every
router, writes T to COMMIT_LO and COMMIT_HI and writes 1 to COMMIT_ARM.
From the arm both banks refuse writes. In the cycle in which ``time_o``
equals T:

* ``commit_o`` is high;
* ``epoch_o`` shows the new epoch. The network interface registers it,
  so a head flit that the interface chooses in cycle T + 1 or later
  carries the new epoch, and such a head appears on its injection port
  from cycle T + 2 (see :doc:`ni`, Epoch hold). A scheduled flit is
  chosen two cycles before its launch time, so the first launch time
  that carries the new epoch is T + 3;
* both banks are live, the old one to drain the packets that carry its
  epoch.

``epoch_o`` therefore changes in the same cycle as ``commit_o`` and as
``time_o`` reaching T, and a router whose time agrees with another's
commits in the same cycle of that time. The compare is made on T - 1 in
the cycle before, so a commit takes effect only when the time steps from
T - 1 to T. A load that lands on T or beyond leaves the commit armed,
and software must disarm it. COMMIT_ARM refuses a T less than 64 cycles
ahead of the time at the write.

Packets keep the epoch they were stamped with at every hop, and each
router looks them up in that epoch's bank.

Drain and release
~~~~~~~~~~~~~~~~~

The router counts the head flits of each epoch that are in it: a head
is counted from its router input boundary (or its injection) until its
output boundary (or its ejection), or until the guard drops it. A
poisoned tail is not counted, and is told from a one-flit packet by its
all-zero header.

The old bank is released in the first cycle c at or after T + DRAIN in
which the count of old-epoch heads was zero in cycle c - 1 and no
old-epoch head arrived in cycle c - 1. From cycle c,
``bank_live_o`` of the old bank is low, ``bank_released_o`` of it is
high and ``old_bank_released_o`` is high, so the bank can be written
and a head of its epoch that reaches the guard is dropped, answered and
logged. A head still in the router could not pass the guard after the release,
and no head that passed it before is left, so nothing in this router
reads the old bank once it has been released.

DRAIN must be at least the network interface's TIMEOUT and the register
refuses a smaller value. Release does not wait for packets in other
routers. A late packet of the old epoch that reaches a released router
is dropped there, and a request is answered with an error response. The
request was injected before T and DRAIN is at least TIMEOUT, so it has
normally timed out at its source by then, and the source drops the late
error response as stale. Note that a late packet can still be delivered when every router
left on its path holds other heads of the old epoch and has not yet
released, and that ``old_bank_released_o`` tells the network interface
only about its own router. The interface's hold after an ordered request
timed out (see :doc:`ni`, Epoch hold) therefore covers that case only in
so far as SETTLE outlasts it.

The epoch is one bit, so a packet of the old epoch that is still in the
network when its bank has been written and armed again would be routed
with the new tables once they go live (M-6 in :doc:`model`). Three rules
keep that from happening:

* the bank keeps ``bank_released_o`` high after it has been written and
  armed again, until the commit makes it current, so a head of its epoch
  that reaches the guard in that time is dropped;
* COMMIT_ARM is refused while the old bank drains and while any head of
  the released epoch is in the router (HEADS), so no such head can wait
  in the router through the arm;
* T must be at least 64 cycles after the arm.

A head of the released epoch can then reach an armed router only over a
link, after the arm. It is dropped if its guard sees it before T. The
rules rely on a link flight plus the wait of such a head before its
guard check being shorter than the commit lead, which software can
lengthen by choosing a later T. The table-commit model checks the rules
under that assumption, with no bound on packet lifetime.

For example, with DRAIN at 0x100 and a commit at T = 50,000, a write
request of epoch 0 that was stuck behind a busy output keeps the router
from releasing bank 0 at 50,256. The head leaves in cycle 50,300, and
bank 0 is released in cycle 50,302 if no other head of epoch 0 arrives
in 50,301. Software can then write bank 0 and arm T = 60,000. A second epoch-0 request that arrives over a link at
55,000 is dropped by the guard and counted out of HEADS.

Register writes and the commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank goes from writable to refusing writes only on an accepted
COMMIT_ARM write (or, for the current bank, on the first arm after
reset). The register bus carries one access at a time, so a table write
that was checked against ``bank_live_o`` one cycle before it lands can
never meet that change. The commit itself, and the release, change no
bank from writable to live. A table write in the cycle of the commit,
or in the cycle before or after it, is refused, because both banks are
live from the arm to the release.

Reset
-----

``rst_ni`` resets the time to 0, clears ``time_valid_o``, ROOT and the
generation, sets the epoch to 0, disarms the commit and leaves no bank
live or released. While it is low every output is at that value,
``sync_tx_valid_o`` and ``pad_adjust_o`` are low and the register bus
answers nothing. The register bus is answered normally from the first
cycle after the reset ends.

A reset of one tile's core domain takes its links down. When they have
trained again, the neighbours send fresh syncs, and the reset router
takes its time and its hops from the first of them whatever its
generation, then sends syncs on its own links, which its neighbours see
as not new. Neighbours whose parent was the reset router lost it when
the link went down and wait for their own answers before they take a
parent again (see `Parents and hops`_). The reset router's
epoch is 0 and its tables are empty. Software must load both banks and
set EPOCH to the mesh's epoch before the core sends traffic.

If the reset router was the root, software writes CUT with the mesh's
value and then ROOT with 1. CUT returns to 128 on reset, and the root
sends its own CUT in the flood that the ROOT write starts, so a flood
with another cut would move by one cycle the counters of the routers
whose phase lies between the two cuts. No mesh test resets the root.
