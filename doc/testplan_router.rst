Switch test plan
================

The switch testbench (``dv/tb/switch``) drives ``lny_switch`` alone, with
the testbench standing in for the four upstream and downstream routers, the
NI on the local port and the configuration unit on the register bus. It was
written from the specification (the Switch, Switch registers and Unit
boundaries documents) and the port list, without reading the RTL bodies.
Expected values come from a reference model in the testbench.

Testbench
---------

Every cycle the testbench samples the outputs and drives the inputs at the
falling clock edge, from one process, so the order of the checks is fixed.

.. list-table::
   :header-rows: 1

   * - part
     - does
   * - source (one per input)
     - Keeps per-VC queues of packets and sends one flit per cycle, picking
       at random among the VCs that have a flit and a credit, so packets on
       different VCs interleave. A mesh source follows the reservation rule
       of the input buffer (``occ < res`` or a free shared slot). The local
       source also keeps its total below ``BufferFlits``. A credit is used
       from the cycle after it is presented. The source also checks
       ``occupancy_o`` and every returned credit.
   * - sink (one per output)
     - Holds each flit for a random time before returning its credit, one
       credit per cycle, and can withhold credits, drop them (to stand for
       credits lost on a link) and request a reload, with ``out_ready_i``
       low in the reload cycle and the two before it. A mesh sink drives
       ``out_ready_i`` at random and in long low windows. While its
       ``link_up_i`` is low it loses the flits it holds and returns no
       credit for the flits it receives, as the link discards them.
   * - credit check
     - The sink replays the switch's own counters (``occ``, ``shared``,
       reload, cleared counts while the link is down) two cycles late, at
       the grant cycle of each flit, and fails a flit that was sent without
       a credit by the rule in Buffer and credits.
       The local output is checked against ``NiEjectDepth``.
   * - reference model
     - Dead mask (register, ``link_up_i``, ``link_masked_i``, mesh edge),
       the guard rules in order, the allowed output ports and VCs
       (primary-only packets, the adaptive set, the escape fallback), the
       own-table route of injected heads, and the next-hop lookup in both
       banks with XY on a miss.
   * - scoreboard
     - Each flit carries its packet id and index in the top 24 data bits.
       The scoreboard checks no loss, no duplicate, the output port and VC
       against the model, whole packets on one output VC without another
       packet inside them, flit order, arrival order per input VC and
       output VC, the written route, unchanged data, events per input VC
       and error heads per input VC.
   * - register driver
     - One access at a time, ``valid`` held through the ``ready`` cycle,
       and a check that every access is answered exactly one cycle after
       ``valid`` is first seen.

Concurrent assertions in the top check that no flit leaves an output two
cycles after ``out_ready_i`` was low, that credit VCs are in range, that the
flits held in each input buffer stay between zero and ``BufferFlits``, that
the error head is held while ``guard_error_ready_i`` is low, that ``ready``
on the register bus lasts one cycle, and that control outputs are never
unknown after reset.

Tests
-----

A test is selected with ``+test=``. Each run ends with ``TEST PASSED`` when
every check passed, and a cycle watchdog ends a run that hangs. The table
gives the state of the last run of both builds.

.. list-table::
   :header-rows: 1
   :widths: 12 48 22 18

   * - test
     - checks
     - rule or finding
     - status
   * - ``pairs``
     - A packet of one to four flits from every input on every VC to every
       other output, with the turn masks cleared, under random backpressure.
       Each must leave on its one allowed port and VC with the right route.
     - Routing, VCs
     - passes, both builds
   * - ``latency``
     - One single-flit packet at a time on every input, VC and output.
       Mesh inputs must take exactly 3 cycles from ``in_valid_i`` to
       ``out_valid_o`` or ``eject_valid_o``, and injection 4. The log line
       ``zero-load latency N cycles`` gives the worst mesh figure. Then a
       permutation of all five inputs at full rate, first single-flit
       packets on one VC, then five-flit packets on two VCs, must fill every
       output for 100 consecutive cycles.
     - Pipeline, DR-14
     - passes, both builds (3 cycles, injection 4)
   * - ``backpressure``
     - With credits withheld, each output must send exactly
       ``res + pool`` flits on one VC (``NiEjectDepth`` on L) and then stop.
       Then random and long low windows of ``out_ready_i`` on every mesh
       output under mixed traffic.
     - Buffer and credits, Unit boundaries (``tx_ready_o``)
     - passes, both builds
   * - ``wormhole``
     - Packets of three to eight flits from every input on random VCs,
       interleaved at the inputs. The run fails if no output ever carried
       interleaved packets.
     - Allocation, Ordering
     - passes, both builds
   * - ``adaptive``
     - Credit-level choice: a tie goes to the primary port, a congested
       primary loses to a port with more credit, and a tie without the
       primary goes to the lowest port. A head waiting with no credit
       anywhere must leave on the other port of its set as soon as that
       port gets credits back. The adaptive VC must be A0.
     - Routing steps 2 and 4
     - passes, both builds
   * - ``fallback``
     - A read request on A0 from N with primary E, where the reset mask
       forbids N to E for escape-to-escape hops, must leave on the request
       escape VC at E when the adaptive VCs at E have no credit, and again
       when they are held by open packets.
     - Routing step 3, DR-1
     - passes, both builds
   * - ``escape_wait``
     - With ESCAPE_WAIT 0 a head whose adaptive VCs are held falls back to
       the escape VC at once. With waits of 1, 8 and a random value it
       falls back exactly 3 + N cycles after arrival at zero load, and
       takes an adaptive VC instead when one frees during a wait of 60.
       Lowering the register from 200 to 5 and raising it from 12 to 30
       while a head waits apply from the cycle after the write's answer.
       Two random runs with a wait of 12 keep the scoreboard's bound that
       no fall-back leaves before arrival + 3 + ESCAPE_WAIT.
     - Routing step 3, Escape wait
     - passes, both builds
   * - ``guard``
     - Drops of a real escape-to-escape turn, a U-turn, a dead primary for
       an ordered request and a scheduled flit (by register and by
       ``link_up_i``), an empty set, a released bank, a packet ended by a
       poisoned tail, and the mesh edge at tile (0, 0). Every drop must
       remove the whole packet, return every credit, raise its event and,
       for requests, pass the head to the NI. At zero load the credit, the
       event and the error head must come 2, 3 and 4 cycles after the head.
       Error heads held back by ``guard_error_ready_i`` must block only
       their own VC.
     - Guard, DR-1
     - passes, both builds
   * - ``turn_banks``
     - Bank 1's turn masks forbid the escape turn E to S, which bank 0
       allows, and both banks are live as during a drain. An ordered
       request and a response of epoch 0 making that turn must be
       delivered, and the same of epoch 1 must be dropped with
       ``EVENT_TURN_DENIED``, the request also passed to the NI. Writes to
       either bank's masks while it is live must answer ``error`` and
       change nothing, and a bank's masks can be written again once it is
       released.
     - Guard, Switch registers, DR-16
     - passes, both builds
   * - ``ordered``
     - Ordered requests on the escape VC and on A0 with port sets of
       several ports. Each must leave on the escape VC of its primary port,
       in arrival order per input VC.
     - Routing step 1, Ordering
     - passes, both builds
   * - ``tables``
     - Register reset values, unmapped addresses, read-only registers, a
       reservation sum over the buffer, unstored bits, then random tables in
       both banks with read-back, refused writes to a live bank, and
       traffic whose destinations hit and miss the tables of both banks
       (the run fails if a bank sees no hit or no miss).
     - Tables, Switch registers
     - passes, both builds
   * - ``poison``
     - Packets ended by a poisoned tail on every best-effort VC, from every
       input including injection. The tail must leave with both bits set
       and its data untouched, and the next packet on the VC must start
       normally.
     - Poisoned tails
     - passes, both builds
   * - ``reload``
     - Credits lost downstream and then reloaded with the true occupancy.
       The output must then send exactly the remaining budget. Reloads in
       traffic, with a grant in the reload cycle, must keep to the credit
       rule.
     - Buffer and credits (``reload_i``), DR-9
     - passes, both builds
   * - ``link_down``
     - A packet longer than the reservation and shared pool holds output W
       while the W sink withholds its credits, then the W link goes down
       and the held credits are lost. The rest of the packet must leave to
       W, the packet behind it on the same input VC must reach N, and an
       ordered request to W must be dropped with ``EVENT_DEAD_OUTPUT``. The
       link then comes back with a reload and a second long packet must
       pass.
     - Buffer and credits (``link_up_i``)
     - passes, both builds
   * - ``masked``
     - ``link_masked_i`` of one random mesh port rises and falls three
       times under random traffic from every input, half of it with that
       port as primary. Once masked, no flit may leave on the port, the
       port must read dead in PORT_STATUS, adaptive packets whose set
       holds it must leave on another port of the set, and packets that
       can only use it must be dropped: ordered and escape packets with
       ``EVENT_DEAD_OUTPUT``, adaptive ones with ``EVENT_EMPTY_SET``,
       requests also passed to the NI and responses only logged. In the
       second round ``link_up_i`` falls with the mask and comes back by a
       reload while the mask stays set. After each clear an ordered
       request must leave on the port again. A scheduled flit on its slot
       must not take the bypass to the masked port (demoted and dropped),
       the bypass to another output must still work, and the bypass to
       the port must return once the mask is cleared.
     - Routing (dead mask), Guard, Bypass condition 6
     - passes, both builds
   * - ``dead_wait``
     - A long ordered request holds the request escape VC at W while the W
       sink withholds its credits, and three ordered requests from S, L
       and N wait for that VC. Then ``link_masked_i`` of W rises with the
       link up. The waiting heads must be dropped with
       ``EVENT_DEAD_OUTPUT``, logged and passed to the NI, never sent, and
       the holder must still end its packet on W. A request arriving while
       the mask is set is dropped, and one after the clear leaves on W.
     - Allocation (dead output after the choice), T-2
     - passes, both builds
   * - ``dead_busy``
     - As ``dead_wait`` with one waiting ordered request on S, while
       single-flit packets arrive on three other VCs of S in every cycle,
       from 20 cycles before the mask bit of W rises until the holder's
       last flit has left (the test checks that no cycle was missed). The
       input stage of S therefore always has a new head to route. The
       waiting head must be dropped with ``EVENT_DEAD_OUTPUT``, logged and
       passed to the NI, never sent.
     - Allocation (dead output after the choice), T-2
     - passes, both builds. Fails on the switch from before the fix,
       where the head leaves on W.
   * - ``spec_order``
     - Six rounds on random ports. A packet of 16 flits holds its output
       VC, and ``out_ready_i`` of that output and of a second one is held
       low while the rest of its flits are in the buffer. A head of the
       other class on another VC of the same input (to the second output)
       and a head at another input (to the first output) wait for the same
       release. Both outputs rise in one cycle, and both heads must leave
       after the holder's last flit. Then two dropped requests fill the
       error head registers while the NI takes none, so a dropped request
       of ten flits waits at the front of its VC with every flit buffered.
       Once its first flit has been removed, a head on another VC of that
       input gets its output, and it must leave after the last dropped
       flit has been removed.
     - Allocation (non-speculative requests first, removal of dropped
       flits)
     - passes, both builds
   * - ``reserve_writes``
     - Reservation writes with the links up and nothing in flight: RESERVE[1]
       to 1, then RESERVE[0] to ``BufferFlits - 2 * (VcCount - 2) - 1`` so
       that SHARED_SIZE reads 0, then RESERVE[0] back to 2, and RESERVE[1]
       to 1 while SHARED_SIZE is already 0. After each case, packets on
       every mesh output on VC 0, VC 1 and the first adaptive response VC
       must pass the sinks' credit check, and no allocator assertion may
       fire.
     - Buffer and credits, Switch registers (RESERVE), Pipeline
     - passes, both builds
   * - ``reserve_floor``
     - A write of 0 to each RESERVE in turn, and one with only bits above
       the field set, must answer ``error`` and change nothing on every VC
       but the scheduled one, which takes it. Every RESERVE and SHARED_SIZE
       are read back after each write, with the values of the model. Then,
       with every VC at 1 but the scheduled VC at 0, packets on every VC
       through every mesh output must be delivered, and a write of 0 is
       refused again while SHARED_SIZE is 0.
     - Buffer and credits, Switch registers (RESERVE)
     - passes, both builds. Fails on the switch from before the fix,
       which takes the zero writes.
   * - ``reset``
     - Reset at a random point in random traffic, three times. No output
       may be active in the first two cycles, flits presented on all five
       inputs in the first cycle after reset must be delivered, and
       registers and tables must read their reset values.
     - Reset
     - passes, both builds
   * - ``random``
     - Two thousand packets of all kinds (adaptive, escape, ordered,
       scheduled, poisoned tails, both epochs, some drops) with slow sinks
       and outputs stalled in turn, so that adaptive VCs fill and packets
       fall back to escape. Everything must drain before the watchdog.
     - Invariants (no loss, no duplicate, turn mask)
     - passes, both builds, two seeds each

Assumptions
-----------

Where the specification leaves a choice to the sender, the testbench takes
the cautious one:

* A register request keeps ``valid`` high in its ``ready`` cycle and drops
  it in the next cycle. A second ``ready`` is a failure.
* ``occupancy_o`` may count an arriving flit in its arrival cycle or in the
  next one. Both are accepted.
* A reload is preceded by two cycles of ``out_ready_i`` low, so no flit
  granted before the reload is missing from the reloaded occupancy. A
  grant in the reload cycle itself is allowed.
* The NI returns an ejection credit in the cycle the flit is seen.
* Scheduled flits are sent with the head bit set and a random tail bit.
* No injected packet is addressed to its own tile, because the
  specification does not say whether the local input is removed from the
  port set of an injected head.

Not covered
-----------

The age flag and ``AGE_LIMIT`` are only read back, and no test checks that
an aged request is served first. ``spec_order`` and ``dead_busy`` were
written after reading the RTL lines of the mutants and of the fix they aim
at, but their expected values come from the Allocation section of the
switch document. The round-robin order of error heads
between inputs is not checked, only the order within an input VC. The
exact adaptive choice is checked only in the directed ``adaptive`` test,
and random runs accept any allowed port.

The ``masked`` test changes the mask only while no packet that names the
port (in its set or as primary) is in the switch or waits for its drop
event. New packets that name it are held at the sources meanwhile, and the
rest of the traffic goes on. A head that chose the port before the mask
rose is tested by ``dead_wait``, with one holder and three ordered heads,
and by ``dead_busy``, and an adaptive head that moves to another port of
its set after the mask rises is not tested. ``dead_wait`` also passes on
the switch from before the fix, because there the waiting heads are routed
again in the idle cycles of their inputs and dropped before the VC comes
free. ``dead_busy`` keeps its input busy in every cycle, so it fails there.
Drop counts
are kept by the configuration unit, so here only the events are checked.
The scheduled part of the test decides the bypass with the slot model
described below, which was not written independently of the RTL.

Scheduled bypass
----------------

The scheduled tests were added by the designer of the slot logic, from
:doc:`slots`, so unlike the rest of the testbench they are not independent
of the RTL. A slot model in the testbench (``switch_slots.svh``) keeps the
time, the tables, lengths and offsets, the counter starts, the bypass
counts per output and the expected demotion events, and decides for every
scheduled arrival whether it takes the bypass. It also keeps the flits that
entered each input's buffer on the scheduled VC, and a flit that would
overtake one of them is demoted. Where exactly one of them is still in the
switch, the verdict waits a cycle, because that flit may leave in the next
cycle and then the bypass keeps the order. The scoreboard then requires
a bypassed flit to leave exactly two cycles after it arrived, with its
late mark clear and the next router's route, and a demoted flit to leave
later with its late mark set. Every source now chooses its flit one cycle
ahead and drives it on the early-arrival inputs.

A second slot model (``switch_slot_check.svh``) was written from
:doc:`slots` and the register pages alone, without the RTL or the first
model. It runs on every switch run and only watches the ports: the
register answers, the time inputs, the early and arrival signals, the
credits, reloads and dead inputs, and what leaves on each output and event
port. For every scheduled arrival it works through the ten conditions of
the bypass and then requires the switch to agree: a flit that passes them
on its output two cycles later with its late mark clear and the route of
table o of its bank, any other flit without the late mark raising
EVENT_DEMOTION on its input in the next cycle, and flits that entered the
buffer leaving in order with the late mark set. It also checks the error
answers and read data of the slot registers, except the reservation check
and the NI counts. The two models meet only through the switch, so any
flit on which they disagree fails the run in one of them. Where
:doc:`slots` leaves the outcome open, the second model accepts either one,
counts the case by its reason and prints the counts at the end of the run:

* the cycle in which a change of the dead mask, link state, epoch or
  released bank first counts, and a table entry written in the lookup
  cycle;
* a bypass credit arriving in the arrival cycle while the count is at
  its limit;
* a claim by an old-epoch flit that then does not take the bypass itself;
* a flit with no early signal in the cycle before, or with a primary port
  above L;
* whether a flit that the guard will drop (released bank, U-turn or dead
  output) raises EVENT_DEMOTION as well, and how long such a flit holds up
  the flits behind it (the model allows 64 cycles).

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``bypass``
     - Random lengths and offsets, and for every input and output pair a
       flit on its slot (bypass, credit in the next cycle) and one off its
       slot (demoted, event)
   * - ``bypass_load``
     - The same pairs with best-effort traffic from the other inputs to
       every output, so allocation competes for the bypass cycle
   * - ``demote``
     - Late mark (no event), off slot, no bypass credit, output not ready,
       a time load (demoted until the counter restarts), an old and a new
       epoch claiming one slot (the old one wins), a released bank and a
       dead output (guard drops)
   * - ``bypass_credit``
     - Credits withheld downstream: the bypass stops at ``R - 2`` (4 on L),
       the rest go through the allocator, and the bypass resumes once the
       credits are repaid
   * - ``slot_wrap``
     - Time just below the 64-bit wrap with length 100 (29 small), then a
       commit to a new bank of length 64 (16 small) in the cycle where the
       old counter wraps. A new-epoch flit that loses a clash is demoted,
       and the flits of its input that follow on their slots must leave
       after it
   * - ``sched_order``
     - One input owns an output in every slot. A flit demoted because the
       output is not ready, and a late flit, are each followed by flits on
       the next slots, which are demoted and leave after them. The bypass
       resumes one free slot after the last of them
   * - ``slot_regs``
     - Reset values, refused lengths, offsets and entries, read-only and
       unmapped addresses, lengths 1 and the largest, and writes refused
       by a live bank
   * - ``slot_check``
     - SLOT_CHECK on random tables, lengths 1 and the largest, windows 1
       to 63: every peak and fail bit against a brute-force count over all
       windows

The schedule counts SCHED_INJECTED, SCHED_LATE and SCHED_DELIVERED are only
read at their reset value here, because their pulses come from the NI.
