Test plan
=========

Linyi-NoC is verified at two levels. The hardest units (the link with its
clock crossing, the network interface and the configuration unit) have
testbenches of their own, and the whole block is verified end to end in
a mesh of real routers, links and network interfaces. Both levels check
against one transaction-level reference model written from the
specification, and expected values never come from the design.

Every test is self-checking. It starts from random initial state with
assertions on, uses a fixed seed, has a cycle watchdog and prints
``TEST PASSED`` as its last line only when every check passed. ``make
test`` runs every line of every testbench's ``runs`` file.

Mesh testbench
--------------

``dv/tb/mesh`` places ``ROWS`` by ``COLS`` routers and wires them as
``lny_mesh`` does (see :doc:`interface`). Every tile gets its own clock with a
random phase, an AXI4 manager standing in for its core, an SRAM model behind
its manager port and an APB4 driver. Wire models sit on the link nets between
the routers.

Verilator would inline every router of a flat mesh, which makes a 4x4 mesh
take many minutes to build. The testbench therefore wraps the router in a
parameter-free tile (``tb_mesh_tile``) that ``tb_mesh.vlt`` marks as a
hierarchical block, so the router is compiled once per build and linked into
every position. Verilator cannot take ``lny_router`` itself as a hierarchical
block, because its type parameters break the generated parameter file, and
it allows no reference from outside into the block, so every check looks at
the router ports only. The tile drivers are plain modules without
parameters, and the wire models one module per link direction, so one copy
of their code serves every tile.

Built with the define ``LNY_TB_FLAT_MESH`` (``-DLNY_TB_FLAT_MESH`` in a runs
line), the testbench instantiates ``lny_mesh`` itself instead, so the mesh top
is simulated too. This flat build is used for the 2x2 runs, which are in
CI. Most 8x8 runs are in ``runs.long``, because an 8x8 mesh with a clock
phase per tile makes only about 12 cycles a second. CI runs one short 8x8
run.

Each test is a class in ``tb_mesh_test_NAME.svh``, chosen with
``+test=NAME`` and listed in ``tb_mesh_tests.svh``. The base class
``mesh_test`` holds the run sequence (bring-up, traffic, drain, checks), and a
test changes settings in ``configure`` or replaces steps of ``run``. A test
reaches the registers of any tile through ``register_access``, which the
tile's APB driver performs.

Clocks and phase codes
~~~~~~~~~~~~~~~~~~~~~~

All tiles run at 384 MHz (a 2,604 ps period in simulation). The phase of
tile t is drawn from the seed, uniformly over one period. The PHY code of
the inbound link on port p is computed as in the link specification,
floor(64 x d / T), where d is the delay from a local rising edge to the
next rising edge of the neighbour's forwarded clock, including the wire
flight.

Each direction of a link gets a wire flight drawn from the seed between
60 ps and 300 ps. The wire model delays the forwarded clock and the data
wires by the same flight, edge by edge, as a real wire would. Each edge and
each data change gets its own delayed assignment, because a flight under
drift can pass half a period and an always block with an intra-assignment
delay would miss the edges in between. The wire model also checks that the
forwarded clock keeps its period within 16 ps. The upper
bound keeps the crossing write before 5/8 of a cycle, where the bit-flip
model releases its wire. ``+flight=N`` gives every link a flight of N ps.

In the flat build ``lny_mesh`` joins the forwarded clock straight to the
neighbour, so the testbench forces the inbound clock net
(``u_mesh.rx_clk[tile][port]``) to a copy delayed by the flight and leaves
the data wires undelayed. That is safe only because they hold for a whole
cycle around the crossing write. ``+flight=0`` turns the delay off.

The drift test adds a slowly growing delay to both directions of one link
under traffic, 1 ps per cycle up to 1,800 ps (``+drift=N``), and updates the
PHY codes of the two receivers a little after each of their clock edges.
Past half a cycle each receiver must start a keep retrain. At the end the
scoreboard must be clean, and both receivers must show a RETRAINS count, an
up link whose last training was a keep retrain, a clear mask bit, and a
trained code 33 or 34 steps past the code the model gave before the drift.
The test refuses a ``+drift`` too small to pass half a cycle or large
enough to need a second retrain.

With a flight of zero, training measures a flight of -1/128 cycle at
most phases, because both phase codes are rounded down. Training accepts
that value, and the zero-flight run (``+flight=0``) is an ordinary run.

Bring-up
~~~~~~~~

Each live tile is brought up over APB as software would do it:

#. Leave reset. Dead tiles stay in reset for the whole run, so their
   neighbours see the link down.
#. Poll STATUS of every link that leads to a live neighbour over a live
   link until it is up and not training (40,000 cycles at most).
#. If the run asks for a latency other than the reset value, write
   LATENCY and a retrain to every live link and poll again.
#. Write DEAD_MASK with every port that leads off the mesh, to a dead
   tile or over a dead link, and both turn masks.
#. Write the routing tables into bank 0. After reset no bank is live, and
   packets use bank 0 until the first commit. The runs listed above make
   no commit and do not program the time base beyond DRAIN.
#. Write TIMEOUT, then DRAIN with the drain interval, which is TIMEOUT
   unless the test or ``+drain=N`` sets a longer one. DRAIN is written
   second because the time unit refuses a value below TIMEOUT. A commit
   that writes DRAIN again sets the drain interval for the rest of the run.
#. Read PORT_STATUS and check that the effective dead mask equals the
   map's and that no bank is live.

The centre tile (or the first live tile if that one is dead) ends its
bring-up by writing ROOT with 1. The time base then floods the mesh and
reaches each tile as its links come up, because an NI takes no request
before its time is valid. A tile brought up again after its own reset
writes no ROOT and takes its time from its neighbours' syncs. Traffic
starts when every live tile has finished, and a core's requests wait at
its NI until its time is valid.

Routing tables
~~~~~~~~~~~~~~

The reference model builds the tables from the fault map as
:doc:`router` (Table building) describes, and checks them before any
traffic. The testbench ``tables`` runs the builder alone: its CI runs
build and check every map in ``tests/maps`` for both builds, a 16x16 map
with 3 % of its tiles and links dead, and the commit choice for a pair of
maps whose escape turns together close a cycle. ``make tables`` runs it on
one map or on a map drawn by seed.

The small build's tables fit with some port sets cut to the primary port.
Every run prints the builder's summary line, which names the routers it
cut and the busiest escape link.

Fault maps
~~~~~~~~~~

Fault maps are text files in ``tests/maps``. Each line holds one item,
and ``#`` starts a comment.

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - ``mesh 8x8``
     - optional, the map is for this mesh (rows x columns). A map used on
       another mesh fails the run.
   * - ``tile X Y``
     - the tile at column X, row Y is dead. It is held in reset and gets
       no traffic.
   * - ``link X Y DIR``
     - the link from tile (X, Y) towards DIR (``N``, ``E``, ``S`` or
       ``W``) is dead in both directions. The testbench forces its wires
       to zero from time zero.

For example, ``dead3_link2.map`` kills tiles (2, 2), (5, 3) and (3, 6)
and the links (1, 5)-(2, 5) and (6, 1)-(6, 2) of an 8x8 mesh.

Traffic and checks
~~~~~~~~~~~~~~~~~~

Each core issues a fixed number of transactions at a given load (the
chance of a new transaction in each cycle) with up to 24 outstanding,
using IDs 0 to 3. Destinations are uniform over the live tiles.

.. list-table::
   :header-rows: 1

   * - kind
     - share
     - expected result
   * - read of a region nobody writes
     - 30 %
     - the SRAM's initial contents
   * - read of the core's own region at the destination
     - 20 %
     - the reference memory, only on beats with no write or atomic open
   * - write to the core's own region, random strobes in one of five
     - 36 %
     - memory updated in AW order; writes overlapping an open write must
       use its ID, so the two share source, AWID and destination tile
   * - fetch-add or compare-swap on the core's own region
     - 7 %
     - old value from the reference memory, result as specified
   * - fetch-add on one of four counters per tile shared by all cores
     - 7 %
     - no old value returned twice, final value the sum of all adds
   * - requests the NI must refuse (upper address bits, a column beyond
       the mesh, AxLEN above 15, FIXED burst, narrow size, atomic with
       AWLEN above 0, AWUSER 3)
     - 3 %
     - DECERR or SLVERR as specified, zero data, AxLEN + 1 beats

The scoreboard checks every R beat and B against the head of its ID's
queue, in handshake order (an atomic takes its read place at its AW
handshake, after an AR of the same cycle). It checks data, response,
beat count and RLAST. Every request must be answered within twice the
NI timeout plus 5,000 cycles, and at the end nothing may be open. The
SRAM models are then compared with the reference memory, and every beat
that no request wrote must still hold its initial value. The SRAM model
also checks that the NI uses ID 0, full size, INCR bursts and tile
offsets on its manager port.

Write order is checked as it happens, too. The reference model
(``lny_order_model``) keeps the writes of each beat in AW order with their
order key, which is the source tile, the AWID and the destination tile
(a pair in :doc:`ni`, Ordering). Each beat that a tile's SRAM performs is
matched to its write by its data and strobes, and a write of a key that
lands after a later write of the same key fails the run. A write may be
lost (timed out, stale or cut by a reset) without failing, and writes of
different keys are never compared. Atomics are not matched, and the
random traffic never issues an atomic on a beat with a write open, so
the order of a write and an atomic of one pair shows only in the data.

Wire models
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - model
     - how
   * - bit flip
     - one wire of one word inverted, forced from 1/8 to 5/8 of a period
       after the sender's edge, so the receiver's crossing write sees it
   * - stuck wire
     - one of three wire positions (data group 0, data group 1, sideband
       group) forced to 0 or 1 from time zero
   * - dead link
     - all wires of both directions forced to zero, from time zero or
       under traffic

In the tile build the wire model of each link direction applies these
faults between the sender's port and the flight delay. In the flat build
they are forced on ``u_mesh.link_wires[tile][port]``, the outbound wires of
a tile's mesh port.

Resets
~~~~~~

A core reset of one tile under traffic asserts that tile's ``rst_ni``
for 40 cycles once half its transactions have been issued. Its own open
transactions are forgotten, and writes they carried become unknown in
the reference memory. Other transactions whose destination is the tile,
or whose source-to-destination or return path may cross it, may end
with SLVERR. Every other transaction must complete with OKAY and correct
data. In the first cycle after the reset ends the tile's core presents
an AR and its APB driver starts a read of TIMEOUT. The AR must not be
taken in that cycle and must complete later, and the read must return
the reset value 0x10000. The tile is then brought up again.

The neighbours of the reset tile set the mask bits of their links toward
it when those links went down, and drop every packet toward it until
software clears them (Reset in :doc:`ni`). The testbench writes 0x5
(enable kept, mask cleared) to CONTROL of each of those links on every
live neighbour once the fence interval has passed since the end of the
tile's bring-up. The interval is the drain interval that bring-up wrote
to DRAIN, as Link-down in :doc:`link` asks of software after a tile
reset, unless the test or ``+fence=N`` sets it. Until the
masks are cleared, a request to, from or through the tile may end with
SLVERR, but none may complete with OKAY and wrong data. After that the
tile counts as undisturbed, and every live core issues 20 more random
requests, which must all succeed.

The TAP is not built, so a TAP reset under traffic can only check that
nothing else is disturbed. The forwarded-clock write side of each
crossing takes the tile's core reset, so it has no reset of its own.

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - plusarg
     - meaning
   * - ``+mesh=RxC``
     - must match the compiled ``ROWS`` and ``COLS``, or the run fails
   * - ``+seed=N``
     - seed of the phases and the traffic
   * - ``+faults=PATH``
     - fault map
   * - ``+test=NAME``
     - one of the tests below (default ``random``)
   * - ``+traffic=uniform``
     - traffic pattern, only uniform so far
   * - ``+load=0.9``
     - chance of a new transaction per core and cycle
   * - ``+txns=N``, ``+latency=N``, ``+timeout=N``, ``+adaptive=0``,
       ``+flip_interval=N``, ``+outstanding=N``, ``+max_cycles=N``
     - overrides of the test's settings
   * - ``+flight=N``
     - wire flight of every link in ps, below 326 (0 turns the model off)
   * - ``+flight_skew=N``
     - the two directions of a link get flights that differ by at most N
       ps, as on wires of one length. Without it they are drawn apart.
   * - ``+sched=PATH``, ``+sched_flits=N``
     - schedule file of the scheduled tests, and the scheduled flits to
       deliver before a scheduled test ends
   * - ``+sched_trace``
     - print every scheduled flit's arrival at and departure from every
       router in the scheduled tests
   * - ``+window=N``
     - cycles over which ``time_sync`` samples the counters (at least
       1,000)
   * - ``+trace=N``
     - print the AXI handshakes of tile N and the heads of the packets
       it sends or receives, at every router boundary they cross in tests
       with tile views and at its NI's inject and eject ports in the rest
   * - ``+fence=N``
     - cycles from the end of a reset tile's bring-up to the clearing of
       its neighbours' masks (the drain interval unless the test sets it)
   * - ``+drain=N``
     - drain interval written to DRAIN at bring-up, at least TIMEOUT
   * - ``+sram_latency=N``
     - longest SRAM latency. Each request is answered 1 to N + 1 cycles
       after it arrives, and answers keep their order (20 unless the
       test sets it).
   * - ``+drift=N``
     - total drift of the drift test in ps
   * - ``+root=N``, ``+drift_tile=N``, ``+episodes=N``,
       ``+drift_rate=N``, ``+drift_steps=N``, ``+settle=N``, ``+busy``
     - root and drifting tile of ``time_drift``, its episodes, the move in
       ps a cycle (signed, below one code step, drawn as 1 or 2 either way
       when not given), the code steps of each move (34), the cycles from
       the end of a move to the checks (800), and best-effort traffic
       throughout
   * - ``+repair=N``, ``+repairs=N``, ``+repair_from=N``,
       ``+repair_to=N``, ``+repair_step=N``, ``+repair_late=N``,
       ``+repair_tile=N``, ``+repair_port=N``, ``+crc_limit``,
       ``+watch=N``
     - repair times of ``link_repair`` in cycles after the link-down:
       one alone, or N - 1 drawn in [from, to] (or every step from them)
       and one late one (0 for none). The receiving end and port, the
       keep retrain by CRC_LIMIT, and how long a stuck link is watched
       before it is relinked (6,000).
   * - ``+saturation_map=PATH``, ``+loads=A,B,...``, ``+warm=N``,
       ``+window=N``
     - second map, offered loads, settling and measurement cycles of each
       load of the saturation test
   * - ``+tile_phases``
     - a clock phase per tile in the ``sim`` test

Mesh tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 44 22 20

   * - test
     - what it checks
     - rule or finding
     - status
   * - ``tables``
     - routing tables for the map built and walked for every pair, no
       traffic
     - Routing, Guard (:doc:`router`)
     - passes on all maps
   * - ``smoke``
     - 40 transactions per tile without refused requests
     - end-to-end delivery
     - see the runs table
   * - ``counters``
     - ``smoke`` traffic, then the FLITS, DROPS, TIMEOUTS and DEMOTIONS
       registers of every router read over APB and compared with the
       testbench's own counts (see `Flit counters`_)
     - :doc:`regs_count`
     - see the runs table
   * - ``random``
     - the full mix above, with backpressure on every AXI channel
     - Ordering (:doc:`ni`), Requests that meet (:doc:`interface`)
     - see the runs table
   * - ``ordering``
     - as ``random`` with a single ID, so every core's responses return
       in request order and every two of its writes to one tile form a
       pair
     - Ordering (:doc:`ni`), DR-4
     - see the runs table
   * - ``backpressure``
     - SRAM latency up to 60 cycles and heavy stalls on both AXI ports
     - Manager port (:doc:`ni`), DR-2
     - see the runs table
   * - ``flips``
     - a bit flip about every 400 cycles on every live link, all hidden
       by replay
     - Acknowledgment and replay (:doc:`link`)
     - see the runs table
   * - ``stuck``
     - a stuck wire on about 30 % of the live links, repaired at training
     - Wires and remap (:doc:`link`)
     - see the runs table
   * - ``latency``
     - L = 4 on every link after a retrain
     - Latency (:doc:`link`), DR-5
     - see the runs table
   * - ``tile_reset``
     - core reset of one tile under traffic and an access in the first
       cycle after it, then traffic through the tile once its
       neighbours' masks are cleared
     - Reset (:doc:`ni`, :doc:`link`, :doc:`cfg`)
     - see the runs table
   * - ``link_kill``
     - a live link killed under traffic, every request still answered
     - Link-down (:doc:`link`), R2-2, DR-9
     - see the runs table
   * - ``late_answer``
     - random traffic with TIMEOUT at 200 cycles, below a loaded round
       trip, and every request allowed to fail. Every SLVERR must match
       a timeout in the NIs' TIMEOUTS (at least one), the late answers
       must complete nothing else, and the data of the other requests is
       checked as in ``random``
     - Timeout and generations (:doc:`ni`)
     - see the runs table
   * - ``stale_response``
     - eight 16-beat reads from one tile are taken by the farthest
       tile's SRAM, which holds their data while the reader is reset and
       brought up again. The neighbours' masks are cleared as soon as
       that bring-up ends. The reader issues eight reads on the same IDs,
       which take the same tags and generation and queue behind the held
       ones, and the SRAM lets go once the old reads are past TIMEOUT
       (2,000). The new reads are issued 400 cycles before that and the
       fence's random requests wait until it, so that their own timeouts
       leave room for the bursts ahead of them. All eight old answers
       must be dropped by their stamp at the reader (STALE_RESPONSES),
       and every new read must complete with OKAY and its own data.
     - Packet lifetime and Reset (:doc:`ni`), DR-17
     - see the runs table
   * - ``aged_request``
     - sixteen one-beat reads from one tile to the farthest while that
       tile's SRAM takes nothing, held past TIMEOUT (1,000). Every read
       ends with SLVERR. The reads that waited outside the target NI are
       dropped unperformed and counted in its STALE_REQUESTS (at least
       one), and the reads its SRAM took and the ones dropped add up to
       sixteen.
     - Packet lifetime (:doc:`ni`)
     - see the runs table
   * - ``reset_rewrite``
     - the tile at (0,0) writes ten same-AWID 16-beat bursts to one range
       of the farthest tile, whose SRAM is held, while every other tile
       sends four same-AWID writes there too. The source's core is reset
       once half of its writes have been taken, brought up again, and its
       neighbours' masks are cleared one drain interval (1,500) later.
       The source then rewrites the range at once, and the SRAM is let go
       60 cycles after the rewrite's AW. The range must hold the
       rewrite's data, and the rewrite must complete with OKAY.
     - Packet lifetime, Ordering and Reset (:doc:`ni`), Core reset under
       traffic (:doc:`integration`), DR-25
     - see the runs table
   * - ``write_rate``
     - one core writes 96 same-AWID 16-beat bursts as fast as its port
       takes them, first to one tile, then in turn over two tiles and over
       four, with no stalls and no other traffic. Every write to one tile
       goes to the same 16 beats. The rate is taken from the last W beat
       of each burst, from the last B of the first round to the end, and
       must be at least 97 % of 16/17 of a beat per cycle. Every AW comes
       before the last W beat of the write ahead of it. Each request head
       the source injects is checked against the Decision rules. With one
       tile every head is ordered. With two and four, the first write to
       each tile goes adaptive, a later one may go adaptive only if every
       earlier write to its tile had its response back at the source
       before the head left, and no head goes adaptive after an ordered
       one. The log also gives the first target's ejected request flits
       per VC and 60 cycles of them.
     - Write rate (:doc:`ni`), DR-24
     - see the runs table
   * - ``link_retry``
     - every flit and credit word of one link direction corrupted under
       traffic until its retry limit (3) takes the sender down. Both ends
       must train again with no tile reset and keep their mask bits, which
       software clears one drain interval after the link-down. Every
       request issued after that must succeed, and the FLITS counters of
       both ends must show traffic on the link again.
     - Link-down (:doc:`link`)
     - see the runs table
   * - ``inject_share``
     - RESERVE 1 for every VC, with INJECT_SHARED the buffer less their
       sum, on every router. The SRAM of the target tile holds AR, AW and
       W ready low while the source core issues 40 sixteen-beat writes to
       it, the first two and then every other one of one AWID, and the
       other tiles read from the source so that responses queue in its
       local input. No input buffer may be overfilled (its assertions),
       and every write must complete once the SRAM is released.
     - INJECT_SHARED (:doc:`regs_ni`), Flow control (:doc:`ni`)
     - passes (seed 64)
   * - ``reserve_low``
     - on every router alike, RESERVE 1 to 4 tried on the request VCs,
       the response escape VC and the scheduled VC and 0 on the adaptive
       response VCs, each answer and every value read back checked
       against the register rules, INJECT_SHARED the buffer less the sum
       held (or, with ``+follow_readback``, less the sum read back). Then
       every core keeps 16 to 48 reads and writes of 1 to 16 beats open to
       all four tiles, 300 per core, and every response must be OKAY with
       the right data. The test fails when no request completes for 5,000
       cycles or the traffic takes over 40,000. ``+adaptive_rsp=1`` tries
       1 instead of 0.
     - RESERVE (:doc:`regs_router`), Buffer and credits (:doc:`router`),
       P-6
     - see the runs table
   * - ``link_repair``
     - every data wire into one end of an idle link held low, the
       forwarded clock running, until both ends are down (with
       ``+crc_limit``, CRC_LIMIT 4 starts a keep retrain first). The wires
       are healthy again a set number of cycles after the receiver's
       logged LINK_DOWN (or RETRAIN), by default three times between 940
       and 1,020 cycles and once between 2,020 and 2,044, near its step
       time-outs. Both ends must be up within 2,048 cycles of each repair,
       one step time-out plus a training on healthy wires, with no
       register write. A stuck link is brought back by clearing and setting
       CONTROL.enable before the next repair. Software then clears both
       masks one drain interval after the last link-down, and AXI traffic
       must cross the link both ways intact.
     - Training and Link-down (:doc:`link`)
     - see the runs table
   * - ``retrain_reset``
     - a keep retrain started on one link of a tile under traffic, and the
       tile's core reset while a STATUS read shows it running. The
       neighbour's link must come up masked, and traffic through the tile
       must succeed once the fence has cleared the mask.
     - Reset (:doc:`link`, :doc:`ni`)
     - see the runs table
   * - ``tap_reset``
     - TRST_N pulsed under traffic, nothing else disturbed
     - Clocks and resets
     - see the runs table
   * - ``drift``
     - one link drifts past half a cycle under traffic and retrains
     - Drift (:doc:`link`)
     - see the runs table
   * - ``dr1``
     - reads converge on the corner tile with the largest coordinates,
       whose SRAM is held not ready for 400 of every 700 cycles, until
       adaptive heads fall back to escape at a masked turn
     - Routing, Guard (:doc:`router`), DR-1
     - see the runs table
   * - ``saturation``
     - load sweep on the fault-free mesh and on ``dead3.map`` (or
       ``+saturation_map``) in one run, with the map's narrowest-cut
       bound and busiest escape link
     - best-effort target, DR-19
     - see the runs table
   * - ``time_sync``
     - sync with the cut placed as bring-up software does, then every
       counter sampled at every tile edge over a window, again after a
       keep retrain of an inner link. Prints the largest difference and
       fails above one.
     - Time base (:doc:`time`), DR-11, R2-4, time-base target
     - see the runs table
   * - ``time_drift``
     - flood from a random root with CUT 128, then one other tile's
       clock moves 1 or 2 ps a cycle, either way, until it has moved 34
       code steps (1,384 ps), with its links' data and forwarded clocks
       and every PHY code following. Each end of every link at that tile
       must make one keep retrain and be up again. 800 cycles after the
       move every router's PHASE must lie within its phase error of its
       true phase, widened at the moved tile and below it on the flood
       tree by the move made after its links' retrains began. Every
       counter is sampled at every tile edge over a window, where the
       largest difference must be one and each counter must match the
       window rule. The same is checked after sync and after each of
       several episodes. Clock phases that would come within a tile's
       phase error, two code steps and eight cycles of the move of the
       cut are drawn again. With ``+parent_down`` the moving tile's
       parent link is first taken down by CONTROL.enable and brought
       back, STATUS must show parent 7 or another live port while it is
       down and a parent nearer the root within 2,000 cycles of its
       return, and two moves away from the root's edge follow. With
       ``+parent_stays_down`` the moving tile is a neighbour of the root
       whose link to the root is taken down for good with no new flood,
       the counters and PHASE (with hops around the dead link) are
       checked, and two moves away from the root's edge follow, after
       each of which STATUS must show a parent over a live link and both
       ends of the dead link must still read down.
     - Retrain and Parents and hops (:doc:`time`), Drift (:doc:`link`),
       time-base target
     - see the runs table
   * - ``time_reset``
     - core reset of a tile two hops from the root as a flood starts,
       an access in the first cycle after it, then the counters sampled
       with that tile back
     - Reset (:doc:`time`)
     - see the runs table
   * - ``commit_time``
     - every router armed with one T under traffic. The epoch flips in
       the cycle whose time is T on every router, and every injected
       head carries the epoch of two cycles before it is seen.
     - Epochs and commit (:doc:`time`), time-base target
     - see the runs table
   * - ``commit_straddle``
     - a commit under traffic to bank 1 tables that route around one
       more inner link, so primary paths move. Packets straddle T,
       same-ID writes to one address are issued 40 cycles before and 2
       cycles after T, and a write times out across T at a stalled SRAM
       before a same-ID write to its address in the new epoch. The SRAM
       is let go 250 cycles after the first write's deadline, because
       the second write waits for that timeout and its own deadline runs
       from its AW (see Timeouts and order in :doc:`ni`). TIMEOUT
       is 1,500 cycles up to 16 tiles and 6,000 above. The test's load
       saturates the 8x8 small mesh, where a random request can wait
       longer than 1,500 cycles for its answer and must not time out.
     - DR-6, R2-6, reconfiguration target
     - see the runs table
   * - ``commit_turns``
     - a commit under traffic from the run's map to bank 1 tables that
       route around one more inner link and change a turn mask. The
       builder checks both banks' escape turns together and the test
       makes a quiet commit (CONTROL.quiet in every NI) when they close a
       cycle. No guard drop may be logged, and the scoreboard must end
       clean.
     - Table building (:doc:`router`), DR-16, reconfiguration target
     - see the runs table
   * - ``released_bank``
     - old-epoch heads held in a link's replay buffer (every word lost,
       retry limit 255) until both routers have released the old bank:
       dropped and logged as ``EVENT_RELEASED_BANK``, DROPS grows by the
       number logged, the dropping router's NI injects one error response
       to the source per dropped request, and the writes end with SLVERR
       from the source's timeout (TIMEOUTS grows by their number),
       because with DRAIN at least TIMEOUT the answer comes after it
     - Drain and release (:doc:`time`)
     - see the runs table
   * - ``commit_aged_write``
     - a write from the tile farthest from the root to the root leaves on
       its bank 0 path just before a commit, and that first link then
       loses every word (retry limit 255), so the write waits in the
       replay buffer past its timeout (600) and ends with SLVERR. Bank 1
       routes around the link. A write with the same ID to the same
       address follows the SLVERR on bank 1, and the link is clean again
       before the old bank's release (DRAIN 1,600). The first write must
       be dropped at the target NI for its age (STALE_REQUESTS grows by
       one), the target's SRAM must take only the second write, which
       completes with OKAY, and memory must hold its data.
     - Packet lifetime and Epoch hold (:doc:`ni`), DR-20
     - see the runs table
   * - ``sched_exact``
     - the schedule's flows under best-effort traffic at the full
       injection rate (every core keeps four requests queued, with no
       stalls of its own). Every hop is measured and must take exactly
       2 + L cycles, every flit must leave each router two cycles after
       it arrived and be delivered without the late mark. The log gives
       the share of cycles in which each core presented a request and the
       requests taken per cycle, as mean and lowest over the tiles.
     - :doc:`slots`, DR-3, scheduled-traffic target
     - see the runs table
   * - ``sched_demote``
     - ``sched_exact`` with one flow's slot withheld at the first router
       after its source, and another flow handed to the NI one cycle
       before its launch time in every other period. Those flits and every
       other demoted flit must be delivered with the late mark, every
       demotion must be explained (see below), DEMOTIONS, SCHED_LATE,
       SCHED_INJECTED and SCHED_DELIVERED of every router must match the
       flits seen, and every other flit must stay exact. A flit of the
       core that finds two earlier flits of its tile still waiting at the
       local input may instead be injected late with the late mark, and
       is then counted in SCHED_LATE.
     - Demotion, Order, Scheduled injection (:doc:`slots`)
     - see the runs table
   * - ``sched_commit``
     - bank 1 moves every flow by half a table. Flits launched before T
       and in flight across it must stay exact on bank 0. New-schedule
       flits start at T + 3, the first launch whose flit the NI stamps
       with the new epoch, leaving out those that would meet an old flit
       on an output, and must be exact on bank 1 from their first slot.
     - DR-7, :doc:`slots`
     - see the runs table
   * - ``sched_reset``
     - core reset of the tile on most flows in mid-schedule,
       ``sched_tx_ready`` low in the first cycle after it. The tile's
       core drops the flits it had not handed over, and tiles that send
       through it stop sending until it is set up again. Flows that share
       no input with a flow through the tile stay exact, the others may
       arrive late and are exact again once the tile is set up, after
       its neighbours' masks are cleared, with at least one flit through
       it delivered after that. The run lasts until then and on for a
       quarter of its flit count. A flit that never leaves a neighbour's
       input must match an ``EVENT_DEAD_OUTPUT`` in that neighbour's error
       log, which the testbench reads over APB during the run.
     - Reset (:doc:`slots`)
     - see the runs table
   * - ``stuck_retrain``
     - data wire 5 of one live link stuck at 1 under traffic, with no
       software retrain. The receiver's CRC-error limit must start a keep
       retrain, REMAP must name the wire and the link must never go down.
       Over the next 2,000 cycles the receiver counts no CRC error and the
       sender no rewind, and every transaction completes with OKAY.
     - Training (:doc:`link`)
     - see the runs table
   * - ``sim``
     - ``make sim``: ``sched_exact`` at a chosen load, with the run
       settings and the hop-latency histograms of the scheduled, request
       and response classes
     - scheduled-traffic target
     - ``make sim``

A fault map can be added to any test with ``+faults``.

Escape hops
~~~~~~~~~~~

A monitor on every router output decodes the link words (flit words with
``ctrl`` clear, a VC and the head bit, whose CRC matches) and reports each
head to one checker. The checker pairs a head leaving tile t with the same
head arriving at t, ignoring the route field that every hop rewrites. A
head with no recorded arrival was injected at t. For every head that leaves
on an escape VC it checks that it leaves on the primary port of its arrival
route, and, when it also arrived on an escape VC, an assertion checks that
the turn is allowed by the tile's turn mask. A head that arrived on an
adaptive VC and leaves on escape is a fall-back, and the checker counts the
fall-backs whose turn the mask forbids (the DR-1 case). The ``dr1`` test
fails when there is none.

The monitor reads the wires without undoing a remap, so the ``stuck`` test
turns it off. Two heads that are identical apart from the route and meet at
one tile cannot be told apart.

Flit counters
~~~~~~~~~~~~~

The ``counters`` test counts flits from the tile view, one sample per
cycle of each tile. A flit on a mesh port is counted when ``tx_valid`` is
high at the router output boundary, and a flit on the local port when
``eject_valid`` is high. Its class comes from its VC (request VCs 0, response
VCs 1, the scheduled VC 2). We count every presented flit rather than
``tx_valid`` and ``tx_ready`` together, because the link takes a flit
presented in the first two cycles after ``tx_ready`` falls, and the probe
does not carry ``tx_ready``.

After the drain every FLITS[p][c] must equal the testbench's count modulo
2^32. The run is fault-free and sends no refused requests, so DROPS,
TIMEOUTS and DEMOTIONS must read zero. Word 3 of each port must answer
with an error and COUNT_CLEAR must read zero. The test fails when a flit
moves while the registers are read, because the expected values are fixed
just before the reads.

Saturation throughput
~~~~~~~~~~~~~~~~~~~~~

The saturation test measures the best-effort target in one simulation of
the 8x8 small mesh. It first sweeps the offered load on the fault-free
mesh, where all 64 tiles send and receive. It then drains the traffic,
holds the tiles of the second map (``tests/maps/dead3.map`` by default) in
reset, gives every live tile the new dead mask and tables over APB, and
runs the same sweep on the 61 live tiles. A dead tile neither sends nor
receives. The second map may contain dead tiles only.

Each tile's clock phase is drawn from four seeded values, and every link
gets one wire flight. Every distinct edge time costs the simulator a pass
over the whole mesh, so this makes the 8x8 run many times faster. The link
latency L, and so the throughput, does not depend on the phases.

Every core offers uniform random traffic: the random mix of reads, writes
and atomics with destinations drawn evenly from the live tiles, without
refused requests, without stalls on the core and SRAM ports, and with at
most 32 transactions open per core. The offered load is the chance of a
new transaction per core and cycle, taken in the order 0.010, 0.020,
0.025, 0.030, 0.035, 0.040, 0.050 and 0.070. Each load settles for 500
cycles and is then measured over 1,500 cycles. The accepted throughput is
the number of transactions completed in that window per cycle, summed over
the live tiles.

The saturation point and throughput of a sweep follow these rules:

* The saturation point is the lowest offered load whose accepted
  throughput is below 90 % of the offered throughput (the offered load
  times the live tiles). The sweep stops there, because the accepted
  throughput can fall past that point and more load only lengthens the
  drain.
* The saturation throughput is the highest accepted throughput of the
  sweep, the saturation point included.
* The test fails when a sweep never saturates, or when the faulty mesh's
  saturation throughput is below 70 % of the fault-free one.

Both figures are totals over the mesh, so the traffic that the three dead
tiles no longer carry counts against the faulty mesh. The log also gives
each load's accepted throughput per live tile and in data beats.
``make saturation`` runs the test with seed 21 and ``dead3.map``, and
``MAP=<file>`` names another map. ``+loads=A,B,...`` (in transactions per
1,000 cycles), ``+warm=N``, ``+window=N`` and ``+saturation_map=PATH``
change the sweep. The result line also gives the bound that the map's
narrowest straight cut allows under any routing, as a share of the same
bound on the fault-free mesh. With A and B live tiles on the two sides of
a cut and C live links across it, uniform traffic limits the whole mesh
to C (N - 1) N / (A B) packets per cycle in each direction, for N live
tiles. The target applies to the three-dead-tile maps ``dead3``,
``random3_seed1`` (drawn by ``make tables DRAW=8x8,5,0 SEED=1``),
``edge3`` (one dead tile on the mesh edge) and ``pair3`` (two dead tiles
side by side).

Mesh simulation
~~~~~~~~~~~~~~~

``make sim`` runs the ``sim`` test on the 8x8 small mesh with the
schedule, load and traffic given on the command line (by default
``tests/sched/ring64.slt``, 0.9 and uniform). It is ``sched_exact`` with
4,000 scheduled flits, so the run fails on any scheduled hop other than
2 + L. Its clocks are drawn as in the saturation test, and ``+tile_phases``
gives every tile a phase of its own instead, at a much slower run. The output starts with the run settings (mesh, build, seed,
traffic, load, schedule, L and cycles) and then gives one histogram of hop
latency per class (scheduled, request and response). A hop is measured
from one router input boundary to the next in the two routers' own time,
for every scheduled flit and every best-effort head. The first 16 values
have a row each and the rows above double in width. A table of count,
mean, median, 99th percentile and maximum per class follows, and the run
log keeps the histogram cycle by cycle.

Cover points
~~~~~~~~~~~~

The covergroups of the mesh testbench are collected by ``make coverage``
(see Line and branch coverage).

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
   * - transaction kind x response
     - the six kinds above against OKAY, SLVERR, DECERR
   * - burst length
     - 1, 2 to 8, 9 to 15, 16 beats, and AxLEN above 15
   * - partial strobes
     - some strobe bit clear, none clear
   * - escape route length
     - local, 1 to 2, 3 to 6, 7 to 14, 15 or more hops
   * - detour
     - escape route longer than the Manhattan distance, or not
   * - events
     - bit flip, stuck wire, link killed, tile reset, AXI and APB access
       in the first cycle after reset, TAP reset, same-ID writes to one
       tile in flight together

Time base, commits and scheduled traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are classes in ``dv/tb/mesh/tests``, chosen by ``+test`` like
the others. A probe interface per tile (``tb_mesh_probe_if``) carries the
time unit's ``time_o``, ``time_valid_o`` and ``epoch_o``, the router
boundaries (link inputs and outputs, injection and ejection) and the
scheduled stream ports. In the tile build ``tb_mesh_tile`` brings these
out as ports, because the testbench may not reach into the hierarchical
block, and in the flat build they are read through ``u_mesh``. 1 ps after
every rising edge of a tile clock the testbench copies that tile's probe
into a plain per-tile view (``tile_view``) and then calls the test, which
is where the counters are read for the time-base target. The classes use
neither virtual interfaces nor fork, because the hierarchical tile block
compiles the testbench package too and takes neither.

The time model (``lny_ref_sched_pkg``) knows every tile's edges and the
root's cut. It gives each router the phase that the window rule picks
in [cut - 1, cut) cycles and so the difference that any two counters
must show at any instant. A router whose true phase lies within its
error bound of the cut (h hops times 1/128 cycle plus half the largest
flight asymmetry) may be a cycle off, and the model skips it. Every
other counter must match the model exactly at every sample, and its
PHASE register must be within that bound. A view shows the counter 1 ps
after its own tile's edge, so the model is asked for the instant just
before the sample, and a tile whose edge falls in the same picosecond as
the sampling edge sits that sample out (its view is taken in the same
instant). With 64 random phases this happens to a few pairs of tiles.

Before a commit or scheduled test the testbench syncs the mesh as
bring-up software does: ROOT at the centre tile, PHASE read everywhere,
CUT in the middle of the widest gap and a second flood. Scheduled tests
then write the slot tables and lengths of both banks and the scheduled
VC's reservation, before any best-effort traffic.

Schedules are the files of :doc:`slots`. ``tests/sched/ring.py`` writes
them: a ring through every tile (row by row and back up the first
column), each tile sending to the tiles 1 and 5 steps ahead, with slots
free of clashes at L = 4, 8 and 16. ``ring64.slt`` is the 8x8 file
(128 flows, length 32), ``ring16.slt`` the 4x4 one and ``ring4.slt`` the
2x2 one. ``alternate4.slt`` is written by hand for the 2x2 mesh. Tile
(0, 0) sends to (1, 0) in every other slot, so a window of L + 9 slots
holds exactly as many of its flits as the bypass of its E output has
credits, and a credit loop longer than L + 9 cycles can demote some of
them. The testbench derives the tables from the flows and the run's L,
and each core hands its flits over 12 cycles before their launch times.
A flit carries a serial number in its payload, so each hop is measured
between two router input boundaries in the two routers' own
times, and again in ps against the time model.

Every scheduled test also checks order. The flits of one flow (source
and destination) must reach every router and the destination core in
the order of their launch times, and the scheduled flits of one router
input must leave it in arrival order, the bypass included. A flit that
arrives without the late mark and leaves later than two cycles after
arrival was demoted there. The demotion is explained when its slot was
withheld, when an earlier flit of the same input left two or more cycles
after this one arrived (condition 9 of the bypass), or when the flits
sent on its output whose credits may still be out reach the bypass limit
(condition 7). A credit counts as out until one scheduled credit loop
(L + 9 cycles) after the flit took the bypass downstream or left the
downstream router, so this last test only bounds the demotion from
above. A bypass taken while an earlier flit of the input waited fails
the run, unless the test allows drops and the earlier flit's drop is
found in the error log (see Drops in :doc:`slots`).

These checks are themselves tried against four planted faults, rows s01
to s04 of ``dv/mutants/mutants.tsv``: the bypass flit reaching the output
register a cycle late, the slot counters starting one slot ahead, the late
mark inverted in the demotion event, and a claim that ignores flits
waiting in the input's scheduled VC. They are deliberate test bugs, applied
to a copy of the RTL like the drawn mutants, and each must fail one of the
two runs in ``dv/tb/mesh/runs.mutants`` (``make mutants
MUTANT_UNITS=sched``). They are not in ``CI_MUTANT_UNITS``, because each
one is a fresh build of the 2x2 mesh. ``make mutants MUTANT_UNITS=sched
NPROC=2`` killed all four, each by a failing run. On a loaded machine the
whole target took 88 minutes, most of it compiling the mesh for the
baseline and for each fault, and the rows took 341 s (s02), 417 s (s03),
3,265 s (s04) and about 3,010 s (s01, after waiting 1,240 s for the
baseline). The runner keeps no log of a killed row, so which check fired
is not recorded.

Not covered yet
~~~~~~~~~~~~~~~

The TAP and the time base with the commit have their own testbenches
(below). The mesh tests of the time base, the commit and scheduled traffic
are listed below, and the runs files say which of them run in CI. The
slot-counter start after a sync near the 64-bit wrap (DR-15) is left to the
switch testbench. The mesh test does not
measure latency. After a tile reset, transactions that touch the tile may
fail only until the neighbours' masks are cleared. The tests clear them
one drain interval after the tile's bring-up, as Link-down in
:doc:`link` asks.

Planned tests for parts not built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases are fixed now so that the tests can be written with the parts
they need.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - source
   * - ``commit_rearm``
     - an old-epoch packet held past the drain interval while its bank is
       released, rewritten and re-armed: the packet is dropped or routed
       with its own tables, never the new ones
     - M-6
   * - ``slot_wrap``
     - a sync to a time just below the 64-bit wrap with slot length 100,
       and a length change at the wrap: the slot index matches the model
     - DR-15

Time base testbench
-------------------

``dv/tb/time`` drives one ``lny_time`` with its four links played by the
testbench, a switch register block on its bank outputs, and a grid of
nine more units on one clock. Each grid tile has its own clock phase, so
a sync reaches the receiver one cycle later when the sender's phase is
the larger, and the grid's links report the trained clock offset, apply
the pad steps, follow each sync with eight idle words and can be
retrained.
The expected values come from ``tb_time_model``, written from the time
base specification: window placement, arrival time, generation order,
pad requests, a model of the parent and query rules that a monitor
steps with every sync taken and sent, and a commit model that steps each
cycle through arm, commit, drain and release with the head events of
that cycle.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - source
   * - ``sync``
     - 60 rounds with random offsets, pad steps, latencies, cuts and
       launch times (some near the 64-bit wrap): the load lands three
       cycles after the arrival with t + L + x + s + 3, PHASE and STATUS
       follow, the pad request is the sign of x + s, syncs are forwarded
       on every up link with the time of the cycle the link takes them
       and the sender's hops plus one, or 255 and no parent after a
       sync with 254 or 255 hops. Same-generation syncs on other links
       from routers no nearer the root than the parent, and stale syncs,
       move only the pad, and one of our generation one or two cycles
       off is answered on its link. Every sync the unit sends carries
       its query number and, per link, the echo that the rules model
       gives, and a new query number or the first sync since a link
       came up is answered.
     - DR-11, R2-3
   * - ``rederive``
     - syncs from the parent of our generation: a moved time reloads, a
       moved phase alone changes PHASE and the forwarded syncs without a
       load, an unchanged one moves only the pad, all without a new
       generation; a retrain of the parent link sends a fresh sync and a
       new clock offset is taken; after the parent link goes down STATUS
       shows no parent, 255 hops go out on the other links, and the
       parent's syncs move only the pad
     - retrain rule
   * - ``hops``
     - parent choice by hops and queries: a sync as near as the parent
       moves only the pad, one nearer than the parent becomes the parent
       and loads the time, and a changed query number is answered once.
       A parent's sync with no hops makes the unit send 255 hops and a
       new query on every link. An offer sent before the last answer is
       not taken, an echo marked invalid or of the previous query number
       is no answer, a link that goes down counts as one, and the last
       answer starts a second query, after which the next offer is taken
       with more hops than before (5 where it had 2). A last answer that
       offers hops is taken at once, and a nearer neighbour still takes
       over afterwards.
     - parents and hops
   * - ``drift``
     - a flood over the grid from a random root with a random cut, then
       eight drifts of one tile's clock by 64 to 192/256 cycle (the root
       in one), each retraining every link of the tile, the parent link
       first or last and the others overlapping at random, with the
       tile's whole-cycle value kept in two drifts and moved in two.
       After the flood and after each drift the syncs stop, every counter
       leads the root's by the whole cycles its clock gives, every PHASE
       equals the tile's phase placed in the window, every link
       direction is exact against the counters, and every chain of
       parents read from STATUS ends at the root.
     - retrain rule, time base target
   * - ``reattach``
     - after a flood as in ``drift``, four times: the parent link of a
       tile (not the root) goes down and comes back, after which the
       same checks hold, then the tile or its parent drifts as in
       ``drift`` and the checks hold again
     - retrain rule, parents and hops
   * - ``parent_reset``
     - a tile with children is reset with its links down, and its link
       to one child comes back first. The reset tile follows that child
       while the child does not follow it, and both keep the right
       time. Once the other links are back the ``drift`` checks hold and
       no load happens in 1,000 further cycles, and drifts of the child
       and of the reset tile converge. The first of three episodes puts
       the root in a corner and resets the tile next to it along an
       edge, so the child in the far corner has no other neighbour
       nearer the root. Some episodes settle the grid while the reset
       tile's links are still down, and every other tile must then have
       a chain of parents to the root.
     - reset of one tile, parents and hops
   * - ``stays_down``
     - a flood from a root on a corner or an edge of the grid, then four
       times the link between the root and a neighbour goes down for
       good (alternately a neighbour with and without children). The
       grid must settle with every chain of parents ending at the root
       over live links and the ``drift`` checks holding, then the
       neighbour drifts twice by more than half a cycle (the first
       moving its counter) and a tile below it drifts once, each with
       the same checks. The link comes back at the end of each episode.
     - parents and hops, time base target
   * - ``root``
     - CUT limits, flood refused off the root, ROOT and COMMAND floods
       with phase 0 and the root's cut, no load at the root, a newer
       generation adopted, queries answered with no parent taken, and
       a retrain sync between a CUT write and
       the next flood carrying the cut of the last flood
     - flood rules
   * - ``load``
     - COMMAND.load, ``time_load_o``, and a 64-bit read across a carry
     - registers
   * - ``commit``
     - four commits under random head traffic: ``commit_o`` and
       ``epoch_o`` exactly at T, ``bank_live_o`` high from T - 2 to
       T + 2, release at the model's cycle with one old head held past
       the drain interval, arm refused too near, while draining and while
       a released-epoch head is in the router, disarm, EPOCH locked,
       DRAIN against the NI timeout, HEADS
     - M-6, DR-6, table-write race
   * - ``reset``
     - reset with a sync in the pipeline: outputs at reset values, a
       register read in the first cycle after reset, and a load from the
       first sync of any generation
     - reset of one tile
   * - ``grid``
     - a flood from the centre of a 3x3 grid of tiles on one phase: every
       time equal, no pad step, and a commit on the same cycle and time
       value at every unit
     - commit target
   * - ``race``
     - ``lny_switch_regs`` on the unit's bank outputs: a table write
       sampled at T - 3 to T + 1 (so landing from T - 2 to T + 2) on the
       bank going live or the one draining is refused and never lands,
       while a write to the shadow bank before the arm and to the
       released bank after the release lands
     - table-write race
   * - ``wrap``
     - the time in every cycle against the previous one plus one, through
       the wrap of the low 32 bits: software loads and sync loads of
       values 0 to 7 below it (and of all ones in 64 bits), loads that
       show in the cycles around it, sync loads whose add carries next to
       it, a software and a sync load close together (the software load
       wins in a shared cycle), and commits at T from one before to one
       after it and at T = 0
     - registers, per-hop arithmetic, commit target

TAP testbench
-------------

``dv/tb/tap`` drives a chain of four ``lny_cfg`` TAPs over JTAG and APB,
with a bit-level model of the controllers and a CFGACC checker (see
:doc:`testplan_tap`). Each test is one run per build.

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - test
     - what it checks
     - rule or finding
   * - ``states``
     - every one of the 32 transitions of the controller, each followed
       by scans that show the state reached, five TMS ones from every
       state, and a 3,000-cycle random walk with TRST_N now and then
     - Controller (:doc:`tap`)
   * - ``chain``
     - the four IDCODEs straight out of Test-Logic-Reset, Capture-IR
       ``00001`` on every TAP through a 20-bit IR scan, four bypass bits,
       one TAP in IDCODE among three bypass bits, and every unused code
       on every TAP selecting BYPASS
     - Controller, Chains (:doc:`tap`)
   * - ``cfgacc``
     - reads and writes of the global block and of every unit's block,
       posted read data, 100 random accesses with idle gaps, Pause-DR and
       TAP changes, and four accesses in one scan, under APB traffic
     - CFGACC (:doc:`tap`)
   * - ``wait``
     - a slow unit gives WAIT, and the Update-DR of that scan is dropped
       (a write, a read, bad parity, all zeros). A unit that never answers
       gives WAIT, then FAULT after the time-out.
     - CFGACC (:doc:`tap`)
   * - ``fault``
     - a single wrong bit at six positions, the all-zero scan, a
       read-only write, an unmapped word, a unit error and a time-out all
       give FAULT, which stays across reads, shows in TAP_STATUS, survives
       an APB write and a CFGACC write of 0, and clears with a CFGACC
       write of 1
     - CFGACC (:doc:`tap`), DR-10
   * - ``trst_access``
     - TRST_N while a write is in flight under APB traffic, the IDCODE
       scan in the first TCK cycle after TRST_N rises, then the write read
       back: performed exactly once
     - Handshake (:doc:`tap`)
   * - ``core_reset``
     - a core reset in the middle of TAP scans under APB traffic, then a
       scan held across a core reset with its Update-DR at the first to the
       sixth TCK rising edge after the release (dropped with FAULT before
       the fourth), and an APB write in the first core cycle after it
     - Handshake (:doc:`tap`), Reset (:doc:`cfg`)
   * - ``reset_capture``
     - a core reset with TCK stopped in Run-Test/Idle, then a CFGACC
       write whose Capture-DR acts at the fifth, sixth or seventh TCK
       rising edge after the release: none answers WAIT, and the write is
       performed once. A handshake that leaves reset with its request and
       acknowledge apart answers WAIT here.
     - Handshake (:doc:`tap`)
   * - ``reset_phases``
     - a core reset at each of six phases of one access's handshake, from
       between its capture and Update-DR to after the capture that
       answers it, with TCK stopped: FAULT follows in every phase but the
       last, which answers OK
     - Handshake (:doc:`tap`)
   * - ``reset_edges``
     - a core reset at every half TCK cycle and one picosecond either side
       of every edge around an Update-DR and a Capture-DR, with TCK
       running: an access answered OK was performed exactly once with its
       read data (see :doc:`testplan_tap`)
     - Handshake (:doc:`tap`)
   * - ``answer_time``
     - an access to SCRATCH (read or write), then 0 to 7 TCK cycles in
       Run-Test/Idle, then the next CFGACC scan, eight times each at
       random TCK phases, core clock 384 MHz and TCK 50 MHz: every
       capture four or more TCK cycles after the unit's answer answers
       OK with the access's data, from one idle cycle on
     - Handshake (:doc:`tap`)
   * - ``tap_trst_handshake``
     - TRST_N at each whole and half TCK cycle up to eight after a
       write's Update-DR, with TCK then stopped, with a unit answering at
       once or after 60 cycles, and both values of the request toggle:
       the write takes effect exactly once. An all-zero scan answers
       FAULT.
     - R2-5, DR-10
   * - ``tap_apb_same_cycle``
     - a TAP write and an APB write to a unit's register and to SCRATCH,
       arriving from three cycles apart to the same cycle in both orders:
       the order and the value read back from both masters match the
       specification
     - Meeting an APB access (:doc:`tap`), Requests that meet
       (:doc:`interface`)

Line and branch coverage
------------------------

``make coverage`` measures how much of the RTL the runs of ``make test``
reach. It builds every testbench again with Verilator's line coverage,
runs every line of its ``runs`` file, merges the data of both builds and
counts the points per unit. Verilator places a line point on each block of
statements and a branch point on each arm of an ``if``, a ``case`` or a
conditional operator. A point is counted once in its unit however many
instances hold it, and it is reached when any instance reached it in any
run. ``build/coverage/uncovered.txt`` lists every point never reached, and
``build/coverage/annotated`` holds the sources with their counts.

Every unit must reach 90 % of its line points and 90 % of its branch
points. A point that no test can reach is listed below under Coverage
exclusions with its reason (unreachable in this build, reset-only or
assertion-only) and is then left out of its unit's count. A point that is
merely not reached is listed as such and still counts. The target fails on
a unit below either figure, on a unit without data, on a run that does not
pass, on a line of the merged data it cannot read and on a covergroup
missing from the data.

The units are groups of files in ``rtl/``:

.. list-table::
   :header-rows: 1

   * - unit
     - files (``lny_`` prefix left off)
   * - lib
     - ``ram``, ``sync``, ``rst_sync``, ``crc16``, ``fifo``, ``rr_arb``
   * - link
     - ``link``, ``link_pkg``, ``link_regs``, ``link_rx``, ``link_train``,
       ``link_tx``
   * - meso
     - ``meso``, ``meso_pad``
   * - in
     - ``in``, ``in_buffer``, ``in_choice``
   * - route, guard
     - ``route``, ``guard``
   * - alloc
     - ``alloc``, ``sw_alloc``, ``vc_alloc``
   * - switch
     - ``switch``, ``switch_regs``, ``xbar``
   * - ni
     - ``ni`` and its ``ni_*`` blocks
   * - cfg
     - ``cfg``, ``cfg_answer``, ``cfg_apb``, ``cfg_bus``, ``cfg_count``,
       ``cfg_global``, ``cfg_log``
   * - tap
     - ``cfg_tap``, ``cfg_tap_core``
   * - tdm
     - ``tdm``, ``tdm_check``, ``tdm_regs``, ``tdm_rem``
   * - time
     - ``time``, ``time_regs``, ``time_sync``
   * - router
     - ``router``, ``mesh``, ``pkg``

Builds in the merge
~~~~~~~~~~~~~~~~~~~

The coverage builds compile all their C++ at ``-O0``, whatever the
testbench's ``optimize`` file says, because with coverage the C++ compile
takes longer than the runs. One build is compiled at a time, the largest
first, and the runs of finished builds go on the other jobs while the next
one compiles, so ``NPROC=3`` gives two jobs to the runs. In the run below
the flat 2x2 mesh built in 232 s (587 s of processor time) and every other
build in under 100 s. The mesh's 31 runs (2,070 s of wall time in all)
and the link's 74 (1,198 s) took most of the time.

Three builds of ``make test`` are left out of the merge unless
``COVERAGE_ALL=1`` is given, because each compiles the router as a
hierarchical block and was not measured at ``-O0``:

.. list-table::
   :header-rows: 1

   * - build
     - runs left out
   * - ``dv/tb/mesh``, 4x4 large, tile block
     - 9: ``smoke``, ``random``, ``ordering``, ``link_kill``, ``flips``,
       ``stuck``, ``drift`` (two seeds), ``reset_rewrite``
   * - ``dv/tb/mesh``, 8x8 small, tile block
     - 1: ``random`` on ``dead3_link2``
   * - ``dv/tb/tap_mesh``, 4x4 small
     - 1: the OpenOCD bring-up command

The figures therefore hold no mesh run of the small build, no phase drift
past half a cycle at the mesh level, and no TAP chain across routers. In
the small build only the units' own testbenches run, and its
``lny_router`` is not simulated. ``lny_mesh`` itself is simulated only by
the flat 2x2 mesh, which is in the merge. The table builder's testbench
(``dv/tb/tables``) is not built at all, because it instantiates no RTL
module, and the data of the one of its runs that finished held no point in
``rtl/``.

Results
~~~~~~~

Measured on the final RTL by one uninterrupted ``make coverage
NPROC=3``, which built every testbench except the hierarchical builds
above and the table builder, ran 363 runs, all passing, and took about
88 minutes of wall time on three cores shared with layout, synthesis and
simulation jobs. The figures below merge both builds and the 363 runs,
with the exclusions below.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - lib
     - 14 of 14 (100 %), 21 excluded
     - 34 of 34 (100 %), 4 excluded
   * - link
     - 187 of 187 (100 %)
     - 196 of 198 (99.0 %)
   * - meso
     - 26 of 26 (100 %)
     - 27 of 28 (96.4 %)
   * - in
     - 78 of 78 (100 %)
     - 127 of 128 (99.2 %)
   * - route
     - 20 of 20 (100 %)
     - 24 of 24 (100 %)
   * - guard
     - 10 of 10 (100 %)
     - 10 of 10 (100 %)
   * - alloc
     - 62 of 62 (100 %)
     - 53 of 54 (98.1 %)
   * - switch
     - 41 of 41 (100 %)
     - 67 of 67 (100 %), 1 excluded
   * - ni
     - 210 of 210 (100 %)
     - 444 of 448 (99.1 %)
   * - cfg
     - 103 of 103 (100 %), 1 excluded
     - 81 of 82 (98.8 %)
   * - tap
     - 59 of 59 (100 %), 1 excluded
     - 78 of 78 (100 %)
   * - tdm
     - 56 of 56 (100 %)
     - 73 of 74 (98.6 %)
   * - time
     - 61 of 61 (100 %)
     - 115 of 116 (99.1 %)
   * - router
     - 1 of 1 (100 %)
     - none
   * - all units
     - 928 of 928 (100 %)
     - 1,329 of 1,341 (99.1 %)

The router unit is wiring: ``lny_router`` holds one line point and no
branch, and ``lny_mesh`` and ``lny_pkg`` hold no point at all, so its
branch figure is given as a dash. Without the exclusions, lib reaches 14
of 35 line points (40.0 %) and 34 of 38 branch points (89.5 %), cfg 103
of 104 line points, tap 60 of 61 line points and switch 67 of 68 branch
points.

Coverage exclusions
~~~~~~~~~~~~~~~~~~~

The script reads this table. Each row names a file, its lines and the kind
of point, and the reason starts with one of the three accepted ones.

.. list-table::
   :header-rows: 1

   * - points
     - reason
   * - ``rtl/lny_crc16.sv:25,29,32,41,44 line``
     - unreachable in this build: ``crc_masks`` and ``crc_constant`` only
       set the localparams ``Masks`` and ``Constant``, so they run at
       elaboration and never in simulation
   * - ``rtl/lny_crc16.sv:35 branch``
     - unreachable in this build: inside ``crc_masks``, run at elaboration
   * - ``rtl/lny_ram.sv:30,32-34,38,40-42,47,49-51,55,59,64,67 line``
     - unreachable in this build: the macro choice (``pick_macro`` and
       the functions it calls) only sets the localparams of the tiling, so
       it runs at elaboration and never in simulation
   * - ``rtl/lny_ram.sv:68 branch``
     - unreachable in this build: inside ``pick_macro``, run at
       elaboration
   * - ``rtl/lny_cfg_bus.sv:143 line``
     - unreachable in this build: the 14-bit word address space from
       0x0000 to 0x3FFF lies wholly in the blocks of the map, so the
       decoder never clears ``mapped`` and the arm for an unmapped
       target never runs
   * - ``rtl/lny_cfg_tap.sv:131 line``
     - unreachable in this build: the TAP state has four bits and each
       of its 16 values has an arm of its own, so the ``default`` arm
       never runs
   * - ``rtl/lny_switch_regs.sv:159 branch``
     - unreachable in this build: the enclosing ``if`` already holds
       the offset below ``VcCount``, so the inner check on its low bits
       never fails

Points not reached
~~~~~~~~~~~~~~~~~~

These points are not reached by any test. Every unit meets both figures
with them, and every one still counts.

.. list-table::
   :header-rows: 1

   * - point
     - condition never met
   * - ``rtl/lny_link_train.sv:547 branch``
     - the probe count reaching ``ProbeLimit``
   * - ``rtl/lny_link_train.sv:575 branch``
     - a negative pad length
   * - ``rtl/lny_meso.sv:173 branch``
     - the drift sum held while ``drift_q`` is set
   * - ``rtl/lny_in.sv:840 branch``
     - a waiting VC whose age is already at ``AgeMax``
   * - ``rtl/lny_alloc.sv:456 branch``
     - negative space in the credit level
   * - ``rtl/lny_ni_mgr.sv:567 branch``
     - an atomic whose read part fails
   * - ``rtl/lny_ni_mgr_rsp.sv:176,185 branch``
     - a bad beat of an atomic, and a memory B response other than OKAY
   * - ``rtl/lny_ni_rx.sv:236 branch``
     - a read response whose head flit is also its tail
   * - ``rtl/lny_cfg_count.sv:73 branch``
     - none, the arm runs. The counters testbench drives the scheduled
       VC and its model's class counts match. Verilator 5.052 counts no
       ``if`` arm that is a ``return``, as a four-line function run
       through both arms showed, and ``flit_class`` has such an arm
   * - ``rtl/lny_tdm_check.sv:82 branch``
     - the drop count wrapping at the slot length
   * - ``rtl/lny_time_regs.sv:291 branch``
     - ``lost_i`` raised

Covergroups
~~~~~~~~~~~

Verilator 5.052 writes the bins of every covergroup into the coverage data
whenever a coverage option is given, so the line coverage builds collect
them too. ``make coverage`` prints the bins hit of each coverpoint and
cross and lists every empty cross bin. Two limits of that release matter
here: a coverpoint on an enum without bins of its own gets 64 automatic
bins over the range of the base type instead of one per value, and
``get_coverage()`` returns 0.

.. list-table::
   :header-rows: 1

   * - testbench
     - covergroup
     - coverpoints and crosses
   * - mesh
     - ``txn_cover``
     - kind, response, burst length, partial strobes, kind x response
   * - mesh
     - ``hop_cover``
     - escape route length, detour
   * - mesh
     - ``event_cover``
     - fault and reset events
   * - switch
     - ``switch_cover``
     - input port, output port, output VC, class (request, response,
       scheduled), slot hit or demotion of a scheduled flit, port pair,
       class x VC
   * - link
     - ``link_cover``
     - side, event reason (link down, retrain, CRC error, rewind, training
       failure), link up, side x reason, reason x link up
   * - TAP
     - ``tap_instruction_cover``, ``tap_ack_cover``
     - TAP, instruction (IDCODE, CFGACC, BYPASS, other), acknowledgment
       (OK, WAIT, FAULT), TAP x instruction, TAP x acknowledgment
   * - NI
     - ``ni_txn_cover``
     - kind, AxBURST, atomic opcode, length, response, kind x burst, kind
       x response

Measured by ``make coverage``, the empty cross bins are these:

* ``txn_cover`` kind x response: the kind is an ``int`` enum, so all six
  kinds fell into the first of 64 automatic bins and 253 of the 256 cross
  bins were empty. The kind point now has a bin per kind, and ``make
  coverage`` has not been run since. Of the response point's four bins,
  EXOKAY is never hit.
* ``hop_cover`` (no cross): only the local and 1 to 2 hop lengths are hit,
  because the 2x2 mesh has no longer route, and no route takes a detour.
* ``event_cover`` (no cross): the TAP reset is never sampled by the 2x2
  runs.
* ``switch_cover`` port pair: the five U-turns (an input to its own
  output), which the route never gives.
* ``switch_cover`` class x VC: 12 of 21. The VC numbers of the two builds
  differ, and the merge adds them bin by bin, so most empty bins are a
  class on another class's VC.
* ``link_cover`` reason x link up: a CRC error, a rewind and a link down
  with the link down, and a training failure with the link up.
* ``ni_txn_cover`` kind x burst: a write and an atomic with the reserved
  AxBURST value.
* ``tap_instruction_cover`` and ``tap_ack_cover``: none.


Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs under ``dv/formal``, one folder
per unit, and fails on any proof that is not decided. The proof frontend
reads immediate assertions and one-expression clocked assertions only, so
the proofs read a copy of ``rtl/`` without each module's own assertion
block, and every property is written twice in its checker: as immediate
assertions under the define ``FORMAL`` and as concurrent SVA for
simulation. A bind file puts the checker into every instance of the unit.
The FIFO, arbiter and TAP testbenches compile their bind files, so the
same properties are checked in every run of those testbenches. The other
checkers are not yet compiled by any testbench, because the full runs of
those testbenches have not been done with them. Their simulation form has
only been through Verilator's lint.

A passing proof says nothing if its assumptions never let the unit do
the interesting thing, so the newer checkers also carry one cover
statement each, and a ``_cover.sby`` file beside the proof must reach it:
a slot taken and another freed in one cycle (``in_buffer``), two flits
granted in one cycle (``sw_alloc``), an output VC taken while a packet
frees another (``alloc``), a reorder buffer write (``ni_rx``), and a
commit taking effect and a table write landing while the other bank is
live (``banks``).

Each ``.sby`` file gives its proof a solver time limit (``timeout``), and
``make formal`` stops a proof a minute after that limit on the wall clock.
A proof that reaches either limit is undecided and fails the target.

A checker keeps its own record of what the unit was given (which slots,
sends, heads or flits), built from the unit's ports and grants, and checks
the unit's state against it. Where k-induction needs more than the main
properties, the checker adds helper properties that tie the unit's
registers to that record. They are checked like the others.

A proof top drives the unit's inputs freely, with reset low in the first
cycle, and states what the unit may assume of its neighbours as
assumptions. Falling-edge flops of the TAP are moved to the rising edge,
so one proof step is one TCK cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 46 22 18

   * - folder
     - properties
     - assumptions
     - proof
   * - ``fifo``
     - count within the depth and equal to pushes less pops, pointers
       agree with the count, and an entry chosen by the solver is held
       until its pop and leaves exactly once, in order (depths 3 and 4)
     - none
     - k-induction
   * - ``rr_arb``
     - grants one-hot and only to requesters, priority requests first,
       the pointer a suffix mask, and with a direct advance a plain
       request passed over by fewer than ``Count`` grants
     - none
     - k-induction
   * - ``tap``
     - the controller state equals a reference built from the 16-state
       table of IEEE 1149.1 in every TCK cycle, Capture-IR loads ``01``
       into the two bits nearest TDO, five TMS ones reach
       Test-Logic-Reset, and Test-Logic-Reset selects IDCODE (reference
       document "JTAG and SWD: how microcontroller debug works", section
       "The TAP state machine")
     - none
     - k-induction
   * - ``link_tx``
     - never more than 32 unacknowledged words, every launched word
       carries the next sequence number in order, restarting at the
       oldest unacknowledged word after a rewind or a resume, and a
       replayed word is unacknowledged. Two helper properties state that
       the slots still to be checked hold the unacknowledged words in
       launch order and where the next word comes from.
     - the round trip is fixed, the reload is the first sequenced word
       after a clear, a pause is followed by no sequenced word until the
       resume, and the peer's training messages go on until the pause
     - bounded, see below
   * - ``ni_tags``
     - every tag is busy, not yet handed out or in the free list, exactly
       once, the in-use count equals the busy tags, and an allocated tag
       is never busy (8 tags)
     - tags are allocated only when one is ready, injected once after
       allocation, and responses are taken only when one is ready
     - bounded, see below
   * - ``in_buffer``
     - no slot of the free list is handed out while held, a freed slot
       was held, and the free count plus the VCs' counts equals
       ``BufferFlits``. Helpers: the free pointers agree with the count,
       every free-ring entry names a slot that is not held and records
       that entry as its place, and each VC's held slots are numbered in
       arrival order, with its three entries, its back and every link
       following that order
     - the upstream router sends only while a slot is free and on an
       existing VC, and the input stage pops one VC that holds a flit
     - bounded, see below
   * - ``sw_alloc``
     - at most one flit per output and one output per input, at most one
       VC picked per input and only one that requests, a flit granted
       only to the output its pick names and only while that output is
       open, and no grant to an input held for a scheduled flit
     - every request names one output
     - k-induction
   * - ``alloc``
     - on a mesh output the VCs hold at most ``BufferFlits`` flits, the
       shared pool counts exactly the flits above the VCs' reservations
       and stays within its size, and the local output's VCs stay within
       the NI's ejection depth. A head never takes an output VC that a
       packet holds, two heads never take one VC in a cycle, and the
       free flag of a held VC is never set. Helpers: sends granted in the
       previous cycle are one per output and within the credits, and the
       registered flags agree with the counts
     - links are up and never reload, the reservations are constant and
       fit in the buffer with the pool taking the rest, a credit comes
       back only for a flit sent and not yet credited, and a request names
       one open output and an existing VC whose credit flag is set. A head
       asks only for a VC whose free flag is set, or for the VC that its
       input's last packet freed in the previous cycle
     - bounded, see below
   * - ``ni_rx``
     - the reorder buffer is written only for a data beat of an open
       read response, at that packet's tag and beat and with the beat's
       data, while the tag waits under the generation that the head
       carried (4 tags, 2 response VCs). Helpers: the staged flit and
       every open packet's tag, generation and beat match a copy kept
       from the popped flits
     - a response head names an existing tag
     - k-induction
   * - ``banks``
     - a table write lands only in a bank that is not live, a turn mask
       changes only in a bank that was not live, and the epoch changes
       only when the time steps from T - 1 to T under an armed commit or
       on an EPOCH write before the first arm, while such a step always
       changes it and raises ``commit_o`` (:doc:`time`, Epochs and
       commit). ``lny_time`` and ``lny_switch_regs`` are proved together
     - one register access at a time to one of the two units, held until
       it is answered. ``lny_time_sync`` is replaced by a stand-in with
       free outputs, so the sync flood may load any time in any cycle
     - k-induction

The link and tag proofs are bounded, 12 cycles from reset for the link and
11 for the tags. For the link the helper properties make the window and
order properties inductive in principle, but k-induction over the 32-slot
ring did not finish within ten minutes, and a PDR run without the helpers
was stopped undecided after six minutes. A bounded check grows by about
half again per cycle here, so 12 cycles is what fits. It covers rewinds and
resumes at short round trips, and it does not reach a full window of 32
words, which the link testbench fills. For the tags the ownership property
needs the free list contents counted per tag, and k-induction at depth 2
with 8 tags did not finish within fifteen minutes. Eleven cycles allocate
all eight fresh tags and hand a freed one out again, once.

The input buffer and allocator proofs are bounded too, 5 cycles from
reset. Their helper properties were written so that k-induction could
close, but no induction step finished. For the input buffer, Yices at
depth 1 ran out thirty-five minutes and a PDR run was stopped undecided
after four, and an earlier set of helpers that counted slots fared no
better.
For the allocator, Yices at depth 4 with fewer helpers ran out fifteen
minutes, and at depth 2 with the present helpers it was stopped
undecided after six. A bounded check of either grows by two to five
times per cycle. Five cycles cover arrivals, pops and
releases in one cycle and the first grants, sends and credits, but they
never wrap the free ring or fill the buffer, so no slot is handed out a
second time within them, and no output runs out of credits. Those cases
are reached only in simulation.

Every proof reads the small build, because the sizes come from
``lny_pkg`` and cannot be set per proof. The allocator proof leaves out
link failures, credit reloads and reservation writes while flits are in
flight, and the bank proof stops at the switch registers' write port, so
the table arrays of ``lny_route`` are not read.

The proof frontend ignores the ``anyconst`` and ``anyseq`` attributes.
SymbiYosys turns an undriven signal into a free input in every cycle,
which serves where ``anyseq`` was meant, and a proof top holds a value
constant by registering a free input and assuming it unchanged.


Equivalent mutants
------------------

A mutant that no test kills is proved equivalent to the design by
``dv/scripts/prove_mutant``, which keeps the recorded proof of every such
row. It has two modes, and both give an unbounded result or none.

The partition proof runs eqy on two copies of the unit, the second with
the fault. eqy matches the signals of the copies by name and proves each
partition by temporal induction from any state, so it suits a fault that
no state can expose (m31 to m33).

The proof from reset suits a fault that only a reachable state hides, such
as a reset value that is overwritten before use (m15). We build a miter of
the two copies in SymbiYosys prove mode: reset is low in the first cycle,
the inputs are free after it, and every output and every register of the
two copies must agree. A register that the fault does change is named in
the recorded proof, with the condition under which it may differ, for
example ``pattern_count_q while state_q == 0``. Comparing the registers
makes the property nearly inductive, so abc pdr, after scorr has merged
the matching flops, only has to bound the fault's own difference. The
register-file macros can be cut: both copies then read one shared free
value, and the macros' address and data pins must agree while their
enables are high. The flops without a reset start at zero in both copies.

Where the compared registers already make the property inductive, we use
k-induction to depth 2 (smtbmc with bitwuzla) instead, which closes at
length 1 on miters where pdr ran out of time (m24). A fault that only a
neighbouring unit hides is proved on a small wrapper that connects the two
units as the design does. For m58 that is ``dv/mutants/route_regs_top.sv``,
the switch register block with the route, whose read data reaches the bus
only for a mapped address.

``dv/scripts/run_mutants --proofs`` runs every recorded proof again. The
proofs take from 15 s (m33) to about 15 minutes (m58, most of it to
elaborate the copies) on a loaded machine, so the CI target does not pass
that option.
