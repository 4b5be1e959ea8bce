Link test plan
==============

The link testbench (``dv/tb/link``) connects two ``lny_link`` endpoints, A
on port E and B on port W, each on its own 2.604 ns clock with its own
phase. The testbench plays the router on both sides. It was written from
the link specification, the unit boundaries and the port list, without
reading the RTL bodies.

Testbench
---------

Clocks and wires
~~~~~~~~~~~~~~~~

Each side's clock has a phase in picoseconds that a test can move, in one
jump while both sides are in reset or as slow drift under traffic. The
forwarded clock reaches the far side after the wire flight, and the data
wires after the flight plus 1 ps, so the crossing FIFO's falling-edge write
sees each word one half cycle after it arrives. Flights run from 30 ps to
2.2 cycles, and the two directions differ by at most 30 ps unless a test
sets a skew.

The PHY code given to ``phase_i`` is floor(64 d / T), with d the time from
a local rising edge to the next rising edge of ``rx_clk_i``. A monitor
measures d on the real edges while the link is up and fails the run if the
model's code is wrong.

The wire model flips one or two random wires of a word with a set
probability, sticks chosen wires at 0 or 1, or kills a direction (every
wire stuck at 0). Faults are applied where the words arrive.

Router model
~~~~~~~~~~~~

Each side has a source and a sink.

* The source sends packets on every VC: best-effort packets of one to
  nine flits (head, bodies, tail) and one-flit scheduled packets, some
  already marked late. It keeps a credit counter per VC with two reserved
  places per VC and a shared pool (50 large, 22 small). It presents a flit
  in a cycle only if ``tx_ready_o`` was high two cycles earlier. It loads
  its counters from ``reload_occupancy_o`` on ``reload_o``.
* The sink stores every flit from ``rx_valid_o`` in a per-VC buffer model,
  frees at most one flit per cycle after a minimum stay of two cycles,
  returns its credit on ``credit_i`` in that cycle and drives
  ``occupancy_i`` without it. Drain rate, stalls and held VCs are set by
  the test.

Reference model and checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model of each direction keeps every flit presented
upstream in order, with the time of the edge that took it. Every check is
against that model, never against another design output.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - delivery
     - every flit presented while the link is up arrives once, unchanged
       and in order. Flits still owed at a link-down may be lost, but only
       as a run at the front of the queue. So may flits presented after
       the receiving side went down and before it is up again, which
       happens when that side is disabled or reset while the sender has
       not yet seen the link go down.
   * - latency
     - a flit presented at edge t arrives at the first receiver edge at
       or after t + L x T. An edge within 2/64 cycle of t + L x T, plus
       half the difference of the two flights, may be either side. Drift
       since the start of the training is taken out. A flit may arrive
       later only if it follows the flit before it back to back, or if a
       sync, a fault, a training or a reset was in progress.
   * - late mark
     - a scheduled flit carries ``tail`` when it arrived late, and only
       then (unless it was sent marked). A flit presented before the latest
       retrain is judged against the L in force before that retrain.
   * - packets
     - heads, bodies and tails per best-effort VC form packets at the
       receiver. A flit with head and tail inside an open packet is a
       poisoned tail and must have zero data, and it may only close a
       packet whose remaining flits were lost at a link-down.
   * - discards
     - a flit presented while the link is not up, or the rest of a packet
       open at the link-down, is never delivered, and its credit comes
       back on ``credit_o`` before the reload
   * - credits
     - per VC, sender counter = flits in flight + receiver occupancy +
       credits in flight + credits of discarded flits, in every cycle in
       which the link is up. A credit on ``credit_o`` must be owed.
   * - overflow
     - no flit arrives at a full VC of the buffer model
   * - reload
     - the reported occupancy lies between the buffer's present
       occupancy and its largest since the link-down, no flit presented
       while up is still owed, and every discarded flit's credit is back
   * - end of run
     - after a drain every counter is back at zero and nothing is owed
   * - training
     - ``round_trip_o``, ``clock_offset_o``, ROUND_TRIP (R, P and 2f) and
       CLOCK_OFFSET equal the training formulas for the codes and the
       round trip the path budget gives. ``clock_offset_o`` is also within
       1/64 cycle plus half the flight difference of the true offset.
   * - ports
     - concurrent assertions: nothing offered or accepted in reset, no
       unknown control outputs, register answer exactly one cycle after
       ``valid``, ``reload_o`` a one-cycle pulse with ``link_up_o``
       rising, three cycles of low ``tx_ready_o`` before it and high
       ``tx_ready_o`` after it, no sync ready on a link that is not up,
       valid VC numbers. ``rx_valid_o`` and ``rx_flit_o`` repeat the early
       outputs of the cycle before. With the pad at 0 in either cycle an
       early valid may be followed by no flit, and otherwise never.
   * - keep retrain
     - after a RETRAIN event on an up link, ``tx_ready_o`` is low from the
       second cycle on for at least 104 cycles (64 pattern messages, eight
       cycles of DONE and 32 idle words), unless the link goes down
   * - events
     - every event names the port with zero VC and head. Tests on clean
       wires fail on any CRC_ERROR or REWIND event.
   * - counters
     - at the end of every run, CRC_ERRORS, REWINDS and RETRAINS of each
       side read at least the events that side raised since its own last
       reset. On clean wires CRC_ERRORS and REWINDS read zero.
   * - mask
     - ``masked_o`` is low in reset and until the first link-down, high in
       the cycle ``link_up_o`` falls and in the cycle after a LINK_DOWN
       event, rises at no other time, falls only within two cycles after a
       write of CONTROL bit 2 and is low two cycles after it unless a
       link-down came between. Tests that read STATUS compare its mask bit
       with ``masked_o``. The LINK_DOWN event comes one cycle before
       ``link_up_o`` falls, and the specification does not fix that order,
       so the mask may rise with either.
   * - watchdog
     - a run fails after its cycle limit (400,000 by default)

Tests
-----

Each line of ``dv/tb/link/runs`` runs one test (``+test=``) at one build,
seed and latency (``+latency=``). A latency other than the reset value 8 is
written to LATENCY on both sides after the first training, followed by
CONTROL.retrain on A. The status column gives the result of the last
``make test TEST=link``, in which all 84 runs of both builds passed.

.. list-table::
   :header-rows: 1
   :widths: 14 46 16 24

   * - test
     - what it checks
     - rule or finding
     - status
   * - ``random``
     - traffic on every VC with bursts of bit errors, syncs, receiver
       stalls, full-rate bursts and slow drains
     - delivery, latency, credits
     - passes (L = 4, 10, 16 large, L = 4, 16 small)
   * - ``sweep``
     - 64 phase steps of B against A (``+steps=`` to thin), a fresh
       training and traffic at each, training results at each
     - DR-5, exact latency at every phase step
     - passes (L = 4 and 16 in both builds, L = 8 large with 32 steps)
   * - ``offset``
     - eight phase and flight cases, flights 0.3 to 2.2 cycles and skews
       up to 0.06 cycle, including 0.8 cycle with B 0.6 late against 0.3
       with B 0.1 late
     - R2-4
     - passes (L = 8, 16 large, L = 10 small)
   * - ``drift``
     - B drifts a whole cycle at 6 ps per cycle until both sides retrain,
       four times each way, under load. No link-down and no reload.
     - R2-1
     - passes (L = 4, 8 large, L = 8 small)
   * - ``link_down``
     - kill B to A under load with a slow drain, so credits sit in
       replay. LINK_DOWN on both sides, mask set, link stays down on dead
       wires while new packets are discarded, then a full retrain, reload,
       mask still set until CONTROL clears it, and traffic to a clean end.
       ``+mode=retry`` sets RETRY_LIMIT to 2 and corrupts 90 % of B to A
       words, so the link goes down on rewinds. ``+mode=keep`` writes
       CONTROL.retrain on A and kills B to A ten cycles later, so the
       keep retrain cannot finish. ``+mode=limit`` sets CRC_LIMIT to 4 on
       both sides and kills B to A, so the limit starts a keep retrain
       that cannot finish. In both modes both sides must go down between
       960 and 1,088 cycles after the kill, by the step time-out.
     - DR-9, retry count, keep retrain time-out
     - passes (kill, retry and keep in both builds, limit in the large
       build)
   * - ``mask``
     - A is disabled (CONTROL.enable cleared) under traffic and both sides
       go down with their mask bits set. A clears its bit while still
       disabled, and it must stay clear when A is enabled and the link
       retrains. B must keep its bit through the retrain until software
       clears it. Then B is disabled, both bits are set again and stay set
       after the retrain, and a clear on each side ends them. Traffic runs
       to a clean end.
     - STATUS.mask, ``masked_o``
     - passes (L = 8 large, L = 8, 12 and 13 small). The small runs at
       L = 8 and 13 caught a head sent in the link-down cycle whose
       packet was not cut, so its rest arrived without a head after the
       retrain. They pass since the link cuts that packet.
   * - ``tail``
     - A sends only VC 0 packets and the A to B wires die on the fourth
       tail, after the head and bodies went through. B must close the
       packet with a poisoned tail.
     - R2-2
     - passes (L = 4, 8, 16)
   * - ``spares``
     - ``+dead=1`` and ``+dead=2`` stick that many wires in every group
       of both directions before training, then compare REMAP. With one,
       a second wire into B dies in one group under traffic. Software polls
       B's CRC_ERRORS for up to 1,000 cycles and then writes
       CONTROL.retrain on B. The keep retrain must map the wire onto the
       spare (REMAP) with no link-down, no reload, no loss and no
       duplicate. A link-down before the write is accepted only with a
       LINK_DOWN event, and REMAP is then checked after the full retrain.
       ``+dead=3`` puts three in one
       group: TRAIN_FAIL, reason 1 in STATUS, link stays down.
       ``+group= +position= +value=`` sticks one chosen wire into B.
     - spare remap
     - passes (one, two and three dead in both builds, wire 18 of group 0
       stuck at 0 and at 1). With one dead, both runs took the keep
       retrain path: B counted 47 (large) and 31 (small) CRC errors
       before the write, and the link stayed up.
   * - ``crc_limit``
     - CRC_LIMIT is set to 4 on both sides. One of the CRC wires of the
       sideband group into B sticks on the running link under traffic,
       and no software retrain is written. With ``+mode=idle`` a data
       wire of group 0 sticks at 1 instead while traffic runs at 3 %, so
       nearly every word into B fails. B must retrain by the CRC error
       limit within 4,000 cycles, with no link-down and no reload, REMAP
       must show the wire, and over the next 2,000 cycles of traffic at
       70 % B must count no CRC error and A no rewind. Then drain and
       check.
     - CRC error limit
     - passes at L = 4, 8, 12 and 16 (large, seeds 40 to 43), and in
       idle mode (large seed 55, small seed 56). With the reset
       CRC_LIMIT of 32, two of these seeds went down by the retry count
       first (see :doc:`regs_link`, CRC_LIMIT). While the limit waited
       for a word that passed, idle mode went down by the 64-in-a-row
       rule and lost three flits.
   * - ``crc_window``
     - after training, CRC_WINDOW must read 1024 on both sides, refuse a
       write of 0 with an error and keep 1024, and read 64 after a write
       of 0xFFFF0040, because bits 31:16 are ignored. With CRC_WINDOW at
       64 and CRC_LIMIT at 4, the ``crc_limit`` case follows (a CRC wire
       of the sideband group into B sticks under traffic) and B must
       retrain by the limit within 4,000 cycles with no link-down and no
       reload, REMAP must show the wire, and traffic drains to a clean
       end. It does not check that a window shorter than the limit stops
       the retrain.
     - CRC_WINDOW
     - passes (L = 8 large, seed 90, L = 12 small, seed 91)
   * - ``train_fail``
     - training that cannot succeed. ``+mode=room`` trains at the reset L
       of 8 over a wire flight of six cycles, which leaves no pad, and
       expects reason 2. ``+mode=flight`` makes B's PHY report its code
       20/64 low, with both flights at 0.05 cycle, so both sides measure
       a flight of about -14/128 cycle and must fail with reason 3.
       ``+mode=round_trip`` uses flights of 12.5 cycles, so R is 30 or 31
       and training must fail with reason 3 in the RTT step. Both sides
       must raise TRAIN_FAIL, show the reason in STATUS, drive zero and
       stay down for 3,000 cycles. Software then removes the cause (writes
       LATENCY, the run's L, and CONTROL.retrain on both sides, or resets
       both with short flights in the round-trip mode), and traffic runs
       to a clean end.
     - training failure rules
     - passes (room at L = 16 in both builds, flight and round trip at
       L = 8 large)
   * - ``repair``
     - the wires into one side fail and are repaired a swept number of
       cycles later, on an idle link with the side alternating at each
       repair. ``+mode=down`` kills them, so the link goes down and both
       sides sit in PATTERN, and repairs them ``+first=`` to ``+last=``
       cycles after that side's LINK_DOWN in steps of ``+stride=`` (940 to
       1,020 by 2, and 1,990 to 2,060 by 3, just before its first and
       second step time-out).
       ``+mode=limit`` sets CRC_LIMIT to 4, so the dead direction starts a
       keep retrain, and counts from its RETRAIN (930 to 1,020 by 3).
       ``+mode=failed`` sticks three data wires of one group and writes
       CONTROL.retrain on the other side, so the first side's keep retrain
       fails with reason 1 while the other's goes on. It then repairs the
       wires 20 to 980 cycles after that side's LINK_DOWN, by 40, and
       writes CONTROL.retrain on it 16 cycles later, once the words that
       crossed the stuck wires have left the crossing. Both sides must be up with
       ``tx_ready_o`` high within 2,024 cycles of the repair (one step
       time-out and two trainings of at most 500 cycles), without any
       other register write. ``+flight=`` sets the longest flight.
     - step time-out, restart rule, ready flag
     - passes (down at L = 8 and 12 large, L = 4 and 16 small, limit at
       L = 8 large and 12 small, failed at L = 8 in both builds)
   * - ``pad``
     - 16 pad changes under traffic, most of them requested within six
       cycles of a received sync, alternating sides and directions. Each
       step is chosen from the P that ROUND_TRIP reads, so a link trained
       at P = 1 also runs at P = 0 (L = 4, seed 105 large and 106 small).
     - R2-3
     - passes (L = 4 twice and 8 large, L = 4 and 16 small)
   * - ``reset``
     - four resets of one side at a random point in the cycle, for 2 to
       22 cycles, with a flit and a register read in the first cycle
       after each
     - reset rules
     - passes (L = 4, 8 large, L = 8 small)
   * - ``throughput``
     - one VC streams at full rate for 3,000 cycles, with the credit
       return of a router (two cycles of stay, two cycles to reuse a
       credit). ``+mode=reserved`` first fills the shared pool on another
       VC.
     - DR-13
     - passes, with the rates of the specification (below)
   * - ``backpressure``
     - full-rate sources, long receiver stalls and frequent syncs
     - flow control
     - passes (L = 12 large, L = 8 small)

Measured single-VC throughput in both builds (``throughput`` runs of
``make test TEST=link``), with the rate min(1, C / (L + 7)) from the
specification in parentheses. The figures
hold for the testbench's router model above, whose credit loop is the
specification's L + 7 when a credit crosses the link in three cycles.

.. list-table::
   :header-rows: 1

   * - build, pool
     - L = 4
     - L = 16
   * - large, shared (C = 52)
     - 100 % (100 %)
     - 100 % (100 %)
   * - small, shared (C = 24)
     - 100 % (100 %)
     - 100 % (100 %)
   * - large and small, reserved only (C = 2)
     - 18.2 % (18.2 %)
     - 8.7 % (8.7 %)

Mutants
-------

The link and crossing rows of ``dv/mutants/mutants.tsv`` run against the
four large-build lines of ``dv/tb/link/runs.mutants`` instead of the whole
``runs`` file, whose phase sweeps take several minutes each. Each line
catches at least one row that the others miss, or catches most rows
quickly:

.. list-table::
   :header-rows: 1

   * - run
     - rows it catches
   * - ``random`` at L = 4
     - m18 (it programs LATENCY, so it needs the RETRAIN event), m19,
       m22, m29
   * - ``drift``
     - m16, m18, m19, m22, m29
   * - ``train_fail +mode=flight``
     - m21, m18, m19, m22, m29
   * - ``train_fail +mode=round_trip``
     - m20, m18, m19, m22, m29

m15 and m23 are not simulated. Each is proved equivalent to the design
from reset, without a bound, by ``dv/scripts/prove_mutant``, and
``dv/scripts/run_mutants --proofs`` runs both proofs again (the table's
comments give the engines and times). ``make mutants MUTANT_UNITS="link meso" NPROC=2`` killed the
other seven in 24 minutes, one mutant at a time, on a machine with a load
average near 18 on eight cores. Each mutant is a fresh build of the
testbench, so most of that time is compilation. With more cores
``make ci-mutants`` runs one mutant per two cores.

Known failures
--------------

No run is marked ``known`` at present.

Not covered
-----------

* The testbench does not decode the words on the wires, so the CRC field,
  the remap layout and the TX word choice are checked only through what
  arrives.
* Latency is exempt from the exact rule while a fault, sync, training or
  reset is in progress and for 100 cycles after it, which hides a late
  flit there. Early flits are caught everywhere.
* In the spares runs the stuck wires count as a fault for the whole run,
  so there the latency check catches only early flits.
* A pad request that would take P out of 0 to 14 is never made, and
  neither is a second request while one is held.
* RETRY_LIMIT is set only to 2. The counters are checked only against
  the events seen, as a lower bound, because events hidden behind a
  higher-priority one are counted but not shown. Clearing a counter by a
  write is never exercised.
* The keep retrain check holds ``tx_ready_o`` low only for the shortest
  training the steps allow (104 cycles). Whether it rises exactly one
  cycle after the link resumes is not checked, since the resume point is
  not visible at the ports.
* After a wire dies on a running link, whether CRC_ERRORS grows depends
  on the wire and the traffic, so the spares test logs it and requests
  the retrain either way.
* ``present_i`` is always high, and CONTROL.enable is never cleared.
* The phase sweep starts a fresh training at each step. Phases between
  trainings are reached only by the drift test.
