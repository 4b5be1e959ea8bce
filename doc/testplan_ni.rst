Network interface test plan
===========================

The NI testbench (``dv/tb/ni``) joins two NIs, tile A at (1, 2) and tile
B at (3, 1) of a 6 by 5 mesh, through a model of the router and the
mesh. Each NI has a core-side AXI manager on its subordinate port and an
SRAM model on its manager port, so a read from core A to tile B is
served by NI B out of SRAM B, and a request to a tile's own address goes
out of its NI and back in, as it does through a real router. The
testbench was written from the NI specification, the unit boundaries and
``lny_pkg`` only.

Every expected value comes from the reference model (``ni_ref_model``),
which keeps the memory of the whole mesh byte by byte and evaluates each
transaction when the test issues it. The scoreboard checks every R and B
against it, per ID and in the order the specification gives, and at the
end of a test the SRAM models are compared with the model over the
address windows the test used.

Components
----------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``ni_axi_manager.svh``
     - core-side manager: AW, W and AR with programmable valid rates, W
       allowed ahead of AW, R and B backpressure
   * - ``ni_axi_sram.svh``
     - tile SRAM behind the manager port: ready rates on AW, W and AR,
       random read and write latency, rate-limited R and B, in-order
       responses per ID, injected SLVERR on a chosen R beat or B. A write
       lands when its B is first offered, and a read samples memory when
       its AR is taken, so a read that overtakes a write sees old data.
   * - ``ni_net_model.svh``
     - router stand-in: credit-checked local input buffer (each VC's
       reservation, which a test may set, plus the shared pool, and never
       more than the buffer), credits a test may hold back per VC,
       ejection honouring the NI's four credits
       per VC, one-way delay per tile pair with jitter, flit-level
       interleaving of VCs at ejection, packet layout checks, and the
       faults below
   * - ``ni_ref_model.svh``
     - memory, address map, local errors, atomics, and bytes made unknown
       by a write or atomic that ended in error
   * - ``ni_scoreboard.svh``
     - per-ID order of R bursts and B, burst length and RLAST, no
       interleaving of bursts, zero data on error beats, equal R and B
       response of an atomic
   * - ``ni_traffic.svh``
     - random reads, writes (with and without strobes) and atomics,
       kept clear of address overlaps whose order AXI leaves free
   * - ``ni_axi_if.sv``, ``ni_net_if.sv``
     - port bundles with concurrent checks: valid and payload stable
       until ready, nothing offered or accepted in reset, no ready in the
       first cycle after reset, known handshakes, legal VC numbers

The network model can drop a request or a response, hand a dropped
request's head to either NI's guard port, close a request or a response
with a poisoned tail at any flit, stall a response part-way, deliver a
response late, or let a test hold, reorder and hand-deliver packets.

Running
-------

The testbench is compiled with the build's file list, the RAM macro
models and ``dv/tb/ni/files.f``, top module ``tb_ni``, and run with
``+verilator+rand+reset+2``. ``dv/tb/ni/runs`` holds one line per run, for
both builds. A run prints ``TEST PASSED`` when every check passed. Both
builds take about 25 seconds of CPU for the whole list when it passes.
Useful plusargs:

.. list-table::
   :header-rows: 1

   * - plusarg
     - effect
   * - ``+test=NAME``
     - test to run (default ``random``)
   * - ``+seed=N``, ``+txns=N``, ``+cycles=N``
     - seed, transactions per core, watchdog limit (default 150,000)
   * - ``+backpressure``
     - low valid, ready and response rates on every channel
   * - ``+faults``
     - about one percent of each network fault, TIMEOUT set to 2,000
   * - ``+decerr=P``, ``+bad=P``
     - percent of requests outside the mesh or otherwise malformed
   * - ``+jitter=N``, ``+ids=N``, ``+credit_delay=N``
     - network delay spread, IDs per core, minimum credit return delay
   * - ``+trace``, ``+trace_ports``
     - print handshakes, flits and credits
   * - ``+no_atomics``, ``+apart_atomics``
     - debug aids: no atomics in random traffic, or no atomic AW within
       four cycles of an AR. The regression runs use neither.

Tests
-----

Status is that of the runs of both builds on the RTL as it stood when
this plan was last updated. A failing test stays in the list and names
the failure, and the cases are kept with the known issues.

.. list-table::
   :header-rows: 1
   :widths: 12 40 20 28

   * - test
     - what it checks
     - rule
     - status
   * - ``random``
     - reads, writes and atomics from both cores to both tiles, with
       reordering in the network and random latencies: data, per-ID
       order, final memory. Variants with eight IDs, with backpressure on
       every channel, and with network faults, DECERR and malformed
       requests
     - Ordering, Atomics, Errors from the network
     - passes
   * - ``order``
     - two IDs per core and 400 cycles of jitter, so responses arrive in
       any order
     - Ordering
     - passes
   * - ``tags``
     - 72 reads and 72 writes with every response held in the network:
       exactly 64 ARs and 64 AWs taken, 64 distinct tags of each kind,
       TAGS register, then responses in reverse order
     - Tags and reorder buffer
     - passes
   * - ``rob_full``
     - 68 reads of 16 beats with RREADY low: 1,024 ROB beats filled,
       responses in reverse order, nothing leaves R, then all drain in
       order
     - Tags and reorder buffer
     - passes
   * - ``dr2``
     - 16-beat write to X..X+15 and a fetch-add or compare-swap on a
       word of beat X+15, same ID, SRAM write response 300 to 400
       cycles: old value and final memory
     - DR-2, Atomics, Manager port
     - passes
   * - ``dr4``
     - read of eight beats to tile B (600 cycles each way) and a
       fetch-add with the same ID to tile A, issued in the same cycle
       and three cycles apart, then a read after it
     - DR-4, Ordering
     - passes
   * - ``pair_offsets``
     - two writes of one AWID and tile at every AW offset, with the escape
       route slow and held busy, so a second write sent adaptive while
       the first is ordered would land first: memory holds the later
       write, and every decision agrees with the rules the ports show
     - DR-21, Ordering (Decision)
     - passes
   * - ``epoch_offsets``, ``epoch_handshake``
     - the epoch changes on each cycle around two writes of a pair, and
       from four cycles before to three after a read, a write with late
       data and an atomic: every head carries the epoch of its handshake,
       and no ordered write of the new epoch is injected before every
       ordered write of the old epoch has arrived
     - DR-21, Epoch hold
     - passes
   * - ``lost_adaptive``
     - an adaptive write lost in the network, a write of its pair behind
       it, then writes of other pairs: the others complete within their
       round trip, the parked write completes or times out as specified,
       and a write sent after its own deadline is discarded at its
       destination
     - DR-22, Park buffer, Timeouts and order
     - passes
   * - ``park_full``
     - a lost adaptive write and three writes of its pair behind it, sent
       400 cycles later and right behind: two park, the third stops the
       decision stage, and a write or atomic of another AWID to another
       tile offered meanwhile is taken only after the lost write's
       timeout (AW ready low from 8 cycles after the third write's last W
       beat to at most 8 cycles after the timeout event) and ends OKAY
       within its round trip. The pair leaves ordered in AW order, a write
       sent after its own deadline ends SLVERR and is discarded, and
       memory holds what the model gives
     - Park buffer, Timeouts and order
     - passes. AW ready falls 2 cycles after the third write's last W
       beat and rises 1 cycle after the timeout event, in both builds
   * - ``timed_out_pred``
     - a timed-out adaptive write, a write of its pair, and the first
       write's packet arriving after both: the late packet is discarded
       as stale and memory holds the later write
     - DR-20, DR-22, Timeouts and order
     - passes
   * - ``atomic_pair``
     - an atomic followed by a write of its pair over the same word: old
       value and final memory as the model gives
     - Ordering, Atomics
     - passes
   * - ``stream_rate``
     - one AWID streaming 16-beat writes to one tile and rotating over two
       and four tiles: beats per cycle after the first round trip against
       the rate table, and only the first write to each tile of a
       rotation adaptive. With ``+eject_credit_wait=2`` the network model
       uses each ejection credit three cycles after it, as the switch does.
     - DR-24, Write rate, Flow control
     - passes; 0.944, 0.944 and 0.936 beats a cycle with a 100-cycle
       one-way delay, with and without the credit wait
   * - ``inject_share``
     - RESERVE 0 for the request VCs and 1 for the others, then 10 for
       the request escape VC, 0 for the other request VCs and 2 for the
       rest, with INJECT_SHARED as the buffer less their sum. NI A's
       request credits are held while core A writes forty 16-beat bursts
       to tile B (one AWID, or one AWID every other write and fresh
       AWIDs between): every injected flit fits its VC's reservation or
       the shared pool, the request flits held reach exactly the request
       reservations plus INJECT_SHARED, and the writes complete with
       memory as the model gives
     - Flow control
     - passes
   * - ``start_wait``
     - after reset no AR or AW is taken until TIMEOUT cycles after the
       time became valid, with TIMEOUT written before the time is valid,
       left at its reset value, and lowered during the wait
     - DR-25, Packet lifetime
     - passes
   * - ``quiet_drain``
     - reads, writes and an atomic taken up to two cycles before a quiet
       commit leave during the drain with the old epoch and complete OKAY,
       AR and AW readies stay low from the epoch change to the release,
       and requests offered meanwhile are taken after it with the new
       epoch
     - Quiet commit
     - passes
   * - ``atomic_epoch``, ``atomic_hold``
     - an atomic parked behind its pair while a later ordered atomic of
       its AWID returns its R beat behind it, across an epoch change: the
       epoch hold counts the ordered atomic only until its response
       arrives, the parked atomic keeps its handshake epoch and every
       atomic completes
     - Decision, Epoch hold
     - passes
   * - ``dr8``
     - a 16-beat read whose response stalls after two beats past its
       timeout while 63 other reads hold every other tag: SLVERR with zero
       data, no new read sent while every tag is busy, the next read sent
       only after the stalled tail, on the same tag with the next
       generation, and with correct data
     - DR-8, Timeout and generations
     - passes
   * - ``late``
     - read and write time out, their responses arrive late and are
       dropped, and the old read response arrives again while the same
       tag waits under its next generation
     - Timeout and generations
     - passes
   * - ``late_wrap``
     - every read tag times out 16 times in a row while one response of
       the first round is held back. Then all tags are in flight again
       and the held response arrives while its tag waits: the tag's
       generation differs from the held one and the new read is not
       completed by it
     - Timeout and generations
     - passes. With a 4-bit generation it fails (tag 0 has generation 0
       again after 16 timeouts).
   * - ``local_errors``
     - DECERR for each kind of address outside the mesh, SLVERR for AxLEN
       above 15, AxSIZE, FIXED and WRAP bursts, atomics with AWLEN above
       0 or AWUSER 3, DECERR winning over SLVERR, no packet injected,
       then normal traffic
     - Supported transactions
     - passes
   * - ``net_errors``
     - read responses cut by a poisoned tail after every beat position,
       SLVERR from the remote SRAM on a B and on a read beat, dropped
       read, write and atomic requests timing out, TIMEOUTS and ERRORS_IN
     - Errors from the network, Manager port
     - passes
   * - ``guard``
     - reads, writes and atomics dropped by the guard and answered by
       either NI, ERRORS_OUT, and a guard head of a response kind taken
       and not answered
     - Packets, Errors from the network
     - passes
   * - ``poison``
     - write, atomic and read requests with the poison bit or a poisoned
       tail: SLVERR at the core, no SRAM write, ``EVENT_POISONED_REQ``
     - Manager port
     - passes
   * - ``bad_packets``
     - a response on request VCs, a schedule kind on a response VC, flits
       on the scheduled VC, a read request on a response VC, and a copy
       of a completed response: all dropped
     - Packets
     - passes
   * - ``reset``
     - reset of both NIs in mid-traffic, three times, with AR, AW and W
       presented in the first cycle after release: no ready in that cycle,
       both transactions complete with correct data
     - Reset
     - passes
   * - ``epoch``
     - writes of epoch 0 held in the network across an epoch change: a
       newer write is not sent until they complete while reads go on, HOLD
       bits 0 and 3. Then a timed-out write of the old epoch: the newer
       write waits until ``old_bank_released_i`` has been high for SETTLE
       cycles, HOLD bits 1 and 3, and memory ends with the newer data
     - Epoch hold, DR-6
     - passes
   * - ``time_gate``
     - A reset with its time not valid: no AR or AW taken, no request
       sent, and B's read of A not performed until ``time_valid_i`` rises,
       then all three complete
     - Packet lifetime
     - passes
   * - ``stale_stamp``
     - a copy of a read response with its stamp one off is dropped and
       counted (STALE_RESPONSES, ``EVENT_STALE_RESPONSE``) and the true one
       completes the read. Then the answer to a read from before a reset
       of both NIs meets the first read after it on the same tag and
       generation: dropped, and the new read completes with its own data
     - Packet lifetime, Reset, DR-17
     - passes
   * - ``stale_age``
     - a read response held until its age is TIMEOUT + 4 is dropped and
       counted, and the read ends with SLVERR
     - Packet lifetime
     - passes
   * - ``aged_request``
     - a read request held until its age at B is TIMEOUT - 60 is not
       performed and is counted at B, one held to TIMEOUT - 264 is
       performed. A write held past its timeout arrives after a later
       write of its ID to the same address: not performed, memory holds
       the later write. Run with B's time one cycle ahead of A's (large)
       and behind it (small)
     - Packet lifetime, DR-20
     - passes
   * - ``quiet``
     - CONTROL.quiet set and the epoch changed with the old bank not
       released: no request is sent (HOLD bit 4), the answer to an older
       read keeps epoch 0, and the held read and write go with the new
       epoch once the bank is released
     - Quiet commit
     - passes
   * - ``throughput``
     - 16-beat reads from A to B at network one-way delays of 100 to 580
       cycles: unloaded round trip from request head to last R beat, and
       R beats per cycle under saturation. Rate must be at least 97
       percent of 16/17 at round trips up to 1,048 cycles.
     - DR-12, Tags and reorder buffer
     - passes, figures below
   * - ``mixed``
     - core A streams to tile B in groups of five: two 4-beat reads, two
       4-beat writes and one fetch-add on one of 16 words, with SRAM read
       and write latency 2. The same stream with each fetch-add sent as a
       one-beat write is measured first. Requests completed per cycle
       with atomics must be at least 90 percent of the figure without
     - Manager port
     - passes, figures below

Read throughput
---------------

Measured by the ``throughput`` runs with SRAM read latency 2 and no
backpressure. Both builds gave the same figures, except 0.845 beats per
cycle at the last point in the small build.

.. list-table::
   :header-rows: 1

   * - round trip (cycles)
     - one-way delay
     - beats per cycle
     - of 16/17
   * - 263 to 1,083
     - 100 to 510
     - 0.941
     - 1.000
   * - 1,093
     - 515
     - 0.936
     - 0.995
   * - 1,103
     - 520
     - 0.929
     - 0.987
   * - 1,143
     - 540
     - 0.901
     - 0.957
   * - 1,223
     - 580
     - 0.841
     - 0.893

The 1,024 beats in flight hold the full rate of 16/17 beats per cycle up
to a round trip of 1,083 cycles and 99 percent of it up to 1,093 cycles.
The specification gives 1,088 and the requirement about 1,080. The
round trip is measured on an unloaded read, from its request head
leaving NI A to its last beat on R.

Manager-side throughput
-----------------------

Measured by the ``mixed`` run of the large build (seed 41), over 8,000
cycles after a warm-up of 1,500.

.. list-table::
   :header-rows: 1

   * - stream
     - requests per cycle
     - SRAM accesses per cycle
   * - no atomics (one-beat writes instead)
     - 0.2906
     - 0.2908
   * - one request in five a fetch-add
     - 0.2816
     - 0.3377

With atomics the manager side keeps 96.9 percent of its request rate.
The small build's run (seed 43) gave 0.2915 and 0.2686 requests per
cycle, 92.2 percent. An atomic counts as one request and as two SRAM accesses. One
atomic is in progress at a time because each needs the last one's
write to have its B, so the rate with atomics falls as SRAM latency
grows. The stream is not limited by the manager side alone, since the
requester's W path and the network carry it too.

Decisions where the specification is silent
-------------------------------------------

- An atomic that the NI answers itself (DECERR, or SLVERR for AWLEN above
  0 or AWUSER 3) is expected to return one R beat with RDATA zero and
  RLAST set, and one B, both with the error, after taking every W beat up
  to WLAST.
- A W beat may be taken in the same cycle as its AW. One taken before
  its AW fails.
- The epoch in a head may be that of the cycle the flit is on the port or
  of one of the two cycles before, since the NI registers the epoch and
  the port is driven from flops.
- The router model delivers a response on any response VC, including the
  escape VC, and a read request on any request VC.
- The SETTLE check is a lower bound: the newer write must not appear
  before ``old_bank_released_i`` has been seen high for SETTLE cycles.
- The register bus must answer on the second clock edge after valid is
  driven.

Not covered
-----------

The exact timeout window (TIMEOUT to TIMEOUT + 130 cycles) is not
checked, only that timeouts happen and are counted. Gaps inside a write
packet, the fields of ``event_o`` other than the reason and register
reset values are not checked. A reset of one NI alone, an
SRAM error on an atomic, the local core's own SRAM accesses and scheduled
traffic are not exercised. No coverage has been collected.
