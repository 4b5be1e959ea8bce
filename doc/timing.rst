Switch timing
=============

The switch is synthesized on its own for the large build at the 384 MHz
core clock (2.604 ns period), at the ASAP7 slow corner, with
``make synth SYNTH_TOP=lny_switch BUILD=large NPROC=2``. The results land
in ``build/synth/large/lny_switch/``. The slacks below are those of that
run's reports: ideal clocks and wire loads estimated from fan-out, before
placement and before any repair. They are not layout figures. Synthesis
also prints its own estimate of the layout, and that estimate is quoted
separately at the end.

The constraints give every port of the switch 30% of the period outside
the block (0.781 ns). Some inputs arrive much earlier in the router.
``out_ready_i``, for example, comes straight from a register in the link
(``tx_ready_o``). We still count paths from ports at the full input delay,
because the block is timed against its own constraints.

Result
------

Every row is a run of ``make synth SYNTH_TOP=lny_switch BUILD=large
NPROC=2``. A negative slack misses the clock.

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack (ps)
     - total negative slack (ps)
     - cells
     - worst path
   * - re-pipelined switch without the slot unit
     - +16
     - 0
     - 188,333
     - allocate stage
   * - re-pipelined switch with the slot unit
     - -57
     - -445
     - 235,523
     - ``u_alloc.send_q`` through the credit check, VC allocation over
       every head and the speculative grant into ``pending_q``
   * - with the slot unit, before the scheduled order fix
     - -44
     - -194
     - 232,144
     - the registered grant (``pick_q`` of the local input) through the
       queue view, the requests, the input arbiter, VC allocation of the
       picked heads and the speculative grant into ``u_alloc.send_q``
   * - scheduled order fix
     - -102
     - -1,343
     - 233,229
     - ``pick_q`` through the queue view (fan-out about 80), the requests
       and both arbiters into ``u_in.active_q``
   * - registered masks and waiting test, request select by a grant
       copy, target test from a per-output summary
     - -2
     - -3
     - 231,759
     - ``inject_flit_i`` through the slot unit's claim into its registered
       waiting test (``u_tdm.claim_empty_q``)
   * - the link mask bit in the dead mask
     - -37
     - -508
     - 231,981
     - ``u_alloc.send_q`` through the credit view, the requests and both
       arbiters into the request select ``u_in.request_moved_q``
   * - the same RTL with banked turn masks, run again
     - -44
     - -540
     - 231,831
     - as above
   * - allocate stage on registered flags
     - -57
     - -243
     - 234,534
     - ``inject_flit_i`` through the own-table lookup into the slot unit's
       claim (``u_tdm.claim_single_q``). The allocate stage has +82 ps
       (``u_in.request_moved_q`` from ``u_in.request_moved_q``).
   * - the same, merged with the NI, time and error-log changes (7c9f8cd)
     - +20.2
     - 0
     - 237,069
     - ``inject_flit_i`` into ``u_tdm.claim_single_q``
   * - both banks searched at injection, claim flags per output (no
       margin file)
     - -129
     -
     -
     - a gate of the local input's buffer that drives 40 loads, timed
       before buffering
   * - now: the same RTL synthesized with 260 ps of extra setup margin
       (``syn/margin.sdc``), slack reported at the full period
     - +106.1
     - 0
     - 236,917
     - the local input's buffer (``free_read_q`` into ``first_q``). The
       injection path into the claim has +365.0 ps

The worst path of the switch used to start at ``inject_flit_i``, which the
constraints give 30% of the period outside the block, and run through the
own-table lookup of an injected head into the slot unit's claim. The lookup
now searches both banks in parallel and finds the first matching rectangle
with a tree, and the epoch picks one result at the end. The slot unit works
out for both banks and every output whether the input may claim it, so the
late route only selects a flag. That path now has +365 ps.

Synthesis spends spare slack on area, so without a margin every unit comes
out just meeting the clock and small changes of the RTL move the worst
path by 100 ps or more. Synthesis therefore runs with 260 ps of extra setup
uncertainty and reports slack at the full period. The switch then meets
the clock with 106 ps to spare, about 4% of the period, short of the 10%
aimed for before placement. The worst path lies in the local input's
buffer, through a gate with a fan-out of 40 that layout's repair would
normally buffer. The allocate stage and the input stage are not the worst
paths any more.

Before the restructuring the allocate stage was a loop: the registered
grant of one cycle selected the credit state and the requests of the
next, which ran through the input arbiter, VC allocation and the output
arbiters into the next registered grant. Small changes of the RTL moved
the result by about 100 ps either way (the runs below), and they still do,
so a margin of a few tens of picoseconds in one run says little.

What was changed
----------------

The structure is described in :doc:`router` (Pipeline and Allocation).
The last restructuring took the grant out of the allocate stage's own
inputs:

* Whether each output VC is free and whether it has a credit are flags,
  worked out one cycle ahead from the next counts and ownership without
  the grant of the current cycle. Where that grant could take the last
  credit or the VC, the flag assumes that it did. The counts stay exact
  and take the registered grant one cycle later, so the grant never
  reaches the next cycle's requests through the credit state.
* Every input registers its own copy of the flags and checks its requests
  against them at the held and the chosen port, in parallel with the rest
  of the request logic. The allocator starts with its arbiters.
* The VC arbiters are gone. A head's output VC is granted by the output
  arbiter with the output, and a head that loses keeps no VC.
* A head behind a packet that ended on its output VC in the previous cycle
  may take that VC again while the flags still show it held, which keeps
  back-to-back packets on one VC at one flit per cycle.
* Whether the pick removes a dropped head is registered with the pick, so
  the capture that holds back drop requests needs no select over the VCs.
* The queue view takes a pick register of its own, without the enable of
  ``pick_q``. Synthesis merges registers that hold the same function, so
  plain copies of the grant were merged back into one (the -71 ps run
  below).

Against the switch as first written, these changes did most:

* The switch grant goes into flops and nothing else. The queue pointers,
  held choices, packet and output VC state and the round-robin pointers
  take the registered grant in the next cycle.
* Each input VC forms its request twice, as if the previous grant took it
  or not, and the registered grant selects at the end.
* The guard and the output choice run for both candidates of every VC from
  flops beside the route arbiter.
* VC allocation takes only the head that each input's switch arbiter
  picked. Each output VC then arbitrates among five inputs instead of
  every head of the switch, and the VC grant no longer has to be ORed back
  over 35 arbiters before the speculative grant can use it.
* A VC grant sets only the packet's active flag. The output port, output
  VC and route that a packet keeps are copied from the front's choice in
  every cycle in which its VC holds no packet, so the late grant enables
  no wide register.
* The picked flit's output, route and drop fields are registered for every
  VC and selected by the registered pick in the traverse stage. Only the
  buffer address and the VC number are selected in the allocate stage,
  which keeps the pick's fan-out small.
* The credit reload is registered before it replaces the counts, which
  took the reload port (the worst path of an earlier run) off the
  shared-pool sum.
* The requests select between their two forms with a copy of the
  registered grant per VC. An earlier copy ended the longest path of the
  stage, but with the scheduled order fix the queue view's grant also fed
  the waiting test of the bypass, and its fan-out started the longest path.
* The allocator masks come from flops. The slot unit registers the waiting
  test a cycle ahead for both outcomes of the claiming input's scheduled
  grant, and the registered grant only selects.
* A head's target test reads a per-output summary of ready adaptive VCs
  instead of picking its VC first.
* The dropped head's capture, which holds back drop requests, is taken
  from the per-VC grant flops.

Runs on the way
---------------

Each row is one run of the same target. The first restructuring counted
every pick of the previous cycle as a send in the credit check, so that
the check needed no grant. It was slower and was taken out again. The
second restructuring is the VC allocation of the picked heads, in the
steps shown. The rows from the scheduled order fix on take the masks, the
request select and the target test off the start of the allocate stage.
The run at -2 ps had the allocate stage at +14 ps and its worst path in
the slot unit. The next change touched only the slot unit's claim logic
and moved the allocate stage to -72 ps, which shows how far runs of nearly
the same RTL spread. Both later changes were taken out again, which gave
back the run at -2 ps. The last five rows are the registered-flag
allocate stage. Its own worst endpoint was at -167 ps, +80 ps, -20 ps,
+6 ps and +82 ps in them, and the worst path of the other rows lay in the
input stage (-45 ps, from ``pick_q`` into ``front_choice_q``) or in the
slot unit's claim (-71 ps and -57 ps).

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack (ps)
     - total negative slack (ps)
   * - credit check from the picks
     - -162
     - -5,558
   * - VC allocation of the picked heads
     - -191
     - -51,825
   * - the same, VC grant sets only the active flag
     - -47
     - -1,028
   * - the same, output VC grid laid out before the pick
     - -149
     - -4,760
   * - the same, picked fields selected in traverse
     - -75
     - -1,635
   * - the same, requests selected by the registered grant itself
     - -44
     - -194
   * - scheduled order fix: masks of the same cycle, waiting test in the
       slot unit
     - -102
     - -1,343
   * - waiting test registered a cycle ahead, requests selected by a grant
       copy
     - -96
     - -2,525
   * - credit and ready view registered a cycle ahead, with the grant in
       last (taken out)
     - -224
     - -10,561
   * - target test from a per-output summary, capture from the grant copies
     - -2
     - -3
   * - claim one-hot in the claim loop
     - -72
     - -1,709
   * - output requests decoded per VC
     - -84
     - -2,114
   * - a second send flop for packet ends (taken out)
     - -191
     - -8,684
   * - the claim loop and decoded output requests taken out again
     - -2
     - -3
   * - flags registered in the allocator, requests still checked there,
       VC arbiters kept
     - -167
     - -6,710
   * - requests checked in the inputs, VC granted with the output
     - -45
     - -48
   * - copies of the grant per use (merged by synthesis)
     - -71
     - -848
   * - queue view from a pick register of its own
     - +6
     - 0
   * - capture registered with the pick (now)
     - -57
     - -243

Worst path per stage
--------------------

The timing report lists only the 20 worst endpoints. To see the other
stages we timed the netlist of the last run again, with the same libraries
and constraints, and asked for the worst path into groups of endpoints.
That re-timing was run by hand and is not part of the repository.

.. list-table::
   :header-rows: 1

   * - stage
     - worst path
     - slack (ps)
   * - input
     - ``in_flit_i`` through the arrival decode, the route arbiter and the
       choice into ``second_choice_q``
     - +98
   * - allocate
     - ``pick_q`` to ``u_alloc.send_q``, as above
     - -44
   * - allocate, VC arbiters
     - the registered grant to the pointer of an output VC arbiter
     - +118
   * - allocate, offered fields
     - ``lookup_port_q`` to ``offer_q``
     - +351
   * - traverse
     - ``bypass_flit_q`` through the next-hop lookup of a bypassed head into
       ``u_xbar.out_flit_q``
     - +266
   * - injection
     - ``inject_flit_i`` to ``inject_flit_q``: own-table lookup
     - +319
   * - slot unit
     - ``inject_flit_i`` to ``u_tdm.claim_q``
     - +11
   * - register write
     - ``reg_req_i`` to ``u_regs.reservation_q``
     - +345

Tile top
--------

The tile top is synthesized whole with
``make synth SYNTH_TOP=lny_router BUILD=large`` and
``make synth SYNTH_TOP=lny_router BUILD=small``, on the RTL with the
re-pipelined switch, the pipelined error log, the registered bad-wire
judgement of the link and the NI's open-chain tag link. Both builds miss
the clock, and every failing endpoint lies in the switch's allocate stage.

.. list-table::
   :header-rows: 1

   * - build
     - worst slack (ps)
     - total negative slack (ps)
     - failing endpoints
     - cells
     - worst path
   * - large
     - -120
     - -2,046
     - 49
     - 529,769
     - ``u_in.pick_q`` to ``u_alloc.send_q``
   * - small
     - -70
     - -463
     - 14
     - 313,312
     - ``u_in.pick_q`` to ``u_sw_alloc.success_q``

The scheduled order fix and the registered allocator masks followed. With
the decoded output requests the large build gave -115 ps (total -2,525 ps,
44 failing endpoints, 531,065 cells), failing also at ``u_time.time_q``
(-15 ps) and at ``u_ni.u_inject.shared_used_q`` (-5 ps). With the decoded
output requests and the claim loop taken out again (the RTL now), both
builds fail only in the switch's allocate stage:

.. list-table::
   :header-rows: 1

   * - build
     - worst slack (ps)
     - total negative slack (ps)
     - failing endpoints
     - cells
     - worst path
   * - large
     - -33
     - -644
     - 23
     - 531,102
     - ``u_alloc.send_q`` to the request select ``u_in.request_moved_q``
   * - small
     - -42
     - -329
     - 12
     - 315,140
     - ``u_alloc.send_q`` to the request select ``u_in.request_moved_q``

After the NI gave the scheduled VC's ejection credit priority (one
constant), the same targets gave -10.3 ps large (total -98 ps, 15 failing
endpoints, 530,617 cells: 14 request selects of the allocate stage and
``u_ni.u_inject.shared_used_q`` at -0.7 ps) and -13.0 ps small (total
-16 ps, 314,347 cells). In the small build the allocate stage met, and only
the time unit failed: its 64-bit count ``u_time.time_q[63]`` from
``time_q[2]`` and the sync stage ``u_sync.stage_q`` (-2.9 ps).

The time count was then split into two halves with a registered carry,
the sync's phase was worked out on arrival, the link mask bit joined the
dead mask, and the link cut a packet sent in the cycle of a link-down.
The large build gave -22.7 ps (total -32 ps, 4 failing endpoints, 530,611
cells), all in the allocate stage (``u_alloc.level_o`` and
``u_in.request_moved_q``). The small build, run before the link change,
gave -26.3 ps (total -243 ps, 18 failing endpoints, 317,164 cells), all in
the switch. Every time-unit endpoint now meets the clock inside both
tiles (worst +186 ps small, +268 ps large).

With the allocate stage on registered flags, the large build gives
+84.4 ps (no failing endpoint, 533,826 cells, worst path from
``tile_xy_i`` into the link's ``u_tx.wires_q``, allocate stage +144.9 ps)
and the small build +12.9 ps (no failing endpoint, 318,631 cells, worst
path from ``tile_xy_i`` into the switch's registered flags, allocate stage
+35.9 ps).

On its own, ``make synth SYNTH_TOP=lny_time BUILD=large`` gives -3.8 ps
on one path, the 64-bit distance between our time and a sync's time
behind the sync pick (+30 ps before the split). Writing that subtract in
halves or 16-bit sections made it worse (-48 ps alone, -120 ps in the
tile). ``make synth SYNTH_TOP=lny_link BUILD=large`` gives +211 ps after
the link-down change.

The worst endpoint of each unit, read from ``endpoints.rpt`` of the same
runs as the table, is given below. A negative slack misses the clock.

.. list-table::
   :header-rows: 1

   * - unit
     - large: worst endpoint, from
     - slack (ps)
     - small: worst endpoint, from
     - slack (ps)
   * - switch, allocate stage
     - ``u_alloc.send_q``, from ``u_in.pick_q``
     - -120
     - ``u_sw_alloc.success_q``, from ``u_in.pick_q``
     - -70
   * - switch, input stage
     - ``u_in.active_q``, from ``u_sw_alloc.success_q``
     - -95
     - ``u_in.active_q``, from ``u_in.pick_q``
     - -5
   * - switch, slot unit
     - ``u_tdm.claim_from_q``, from the link crossing ``entry_q``
     - +144
     - ``u_tdm.claim_q``, from the link crossing ``entry_q``
     - +63
   * - link
     - ``u_tx.wires_q``, from ``u_tx.next_seq_q``
     - +66
     - ``u_regs.retrains_q``, from ``tile_xy_i``
     - +150
   * - NI
     - ``u_read_tags.head_q``, from ``u_read_tags.live_q``
     - +152
     - ``u_read_tags.ordered_q``, from ``u_sched.u_queue.read_pointer_q``
     - +220
   * - time base
     - ``u_sync.stage_q``, from ``u_regs.load_q``
     - +0.6
     - ``u_sync.stage_q``, from ``u_regs.load_q``
     - +109
   * - configuration
     - ``u_count.count_q``, counter add
     - +490
     - ``u_count.count_q``, counter add
     - +404

The allocate stage moves by about 100 ps between runs of nearly the same
RTL, as on its own. Inside the tile top its inputs come from registers in
the link and the NI rather than from ports with 30% of the period outside.

Estimate of the layout
----------------------

Synthesis also estimates the layout (wires, clock tree and port buffers).
For the switch alone (the last run in the first table) that estimate
meets the clock with 13 ps to spare, and its latest path runs from
``bypass_flit_q`` to ``u_xbar.out_flit_q``. For the tile top runs above
it meets the clock with 21 ps to spare in the large build (latest path in
the allocate stage, ``send_q`` to ``success_q``) and with 51 ps in the
small build (from ``tile_xy_i`` into the link's ``u_tx.wires_q``). This is the tool's estimate, not a placed result, and it is
not the figure used above.

Network interface timing
========================

The NI is synthesized on its own for the large build with
``make synth SYNTH_TOP=lny_ni BUILD=large``, under the same clock, corner
and port constraints as the switch above. The slacks are those of that
run's ``timing.rpt``, before placement and repair.

.. list-table::
   :header-rows: 1

   * - step
     - worst path
     - worst slack (ps)
     - total negative slack (ps)
   * - before
     - ``u_rx.stage_grant_q`` to ``u_timeout_events``: VC-state select
       (fan-out 45), 64-way tag lookup, generation compare, tag-table
       completion, sweep check
     - -1,164
     - -581,843
   * - after
     - ``u_read_tags.live_q`` to ``u_read_tags.next_q``: response-stream
       pick, then the link of a newly allocated tag behind its ID's last
       tag
     - +53
     - 0

Most of the old depth came from single nets that drive many loads. The
synthesis report sizes them but does not buffer them, so a register that
fans out to 40 loads costs more than a nanosecond on its own. The fixes
below therefore move such nets off the long paths as well as cutting
logic depth.

What was changed
----------------

* The response receiver picks a VC and works out which tag the flit
  names in its first stage. The VC's state travels with the staged flit,
  and a flit of the VC being processed sees that stage's update. The
  second stage reads the tag's waiting flag and generation from the
  registered tag number, so the 64-way lookup starts from flops. The
  beat rate stays one flit per cycle.
* The response streamer keeps its hold mask and its last-beat flag in
  flops of their own. Its tag and beat counters drive every ROB macro,
  and the tag tables' free-list pick and stream pick used to wait on
  those nets.
* The tag tables pick the next response with a round robin built in two
  levels of eight, like the free-list pick, instead of a carry chain
  over 64 tags.
* The timeout sweep compares the elapsed time in a cycle of its own,
  before the tag is timed out. A tag whose head is injected in either of
  the two cycles before the decision is skipped until the next pass.
* The fields of the tag picked for the response stream (ID, response,
  info and the ID list link) are selected by the one-hot grant rather
  than by its encoded number.
* An atomic's B completion at the requester is registered.
* The manager side registers the atomic's read word before the add, and
  writes the new word to every lane with the strobes picking its own.
* ``epoch_i`` and ``mesh_max_i`` are registered on entry, because both
  came straight from ports into the injection choice and the address
  check.

Open
----

The NI meets the clock with 53 ps to spare, and 120,912 cells, before
placement. The margin is small and moves from run to run as synthesis
trades time for area. In runs made while the changes above were under
way, the credit update of the injection unit (``u_inject.shared_used_q``
back to itself through the VC choice and the injection arbiter) came out
between -131 ps and -274 ps. In the final run it is not among the 20
worst endpoints. That path lies in ``lny_ni_inject``, where the shared
pool count is updated by a chain of one step per VC after the grant.
Because one flit is sent and one credit returns per cycle, the count can
be updated from two flags instead, which takes the chain out.

Tag link and scheduled injection
--------------------------------

With the scheduled injection unit in the NI and the re-pipelined switch
merged, the tile top (``make synth SYNTH_TOP=lny_router BUILD=large``)
showed the tag link missing by 21 ps, from ``u_read_tags.live_q`` to
``u_read_tags.next_q``. A new tag was linked behind its ID's last tag
only if that tag was not being streamed out in the same cycle, so the link
waited on the response-stream pick. Each ID now keeps a registered
open-chain flag, and the link reads that flag alone. If the last tag is
taken in the cycle of the link, the new tag is made head one cycle later,
which is harmless because it cannot be done that soon. In
``make synth SYNTH_TOP=lny_ni BUILD=large`` the link endpoints went from
+113 ps to +453 ps.

The same run missed the clock by 278 ps (363 ps in the run before the
change, which does not touch this path) in ``u_sched.ahead_q``. That
register added a constant to the 64-bit ``time_i``, which arrives at the
port with 30% of the period gone. Scheduled injection now registers
``time_i`` on entry and adds one more to the constant, and it skips the
launch check for two cycles after a time load instead of one
(:doc:`slots`). ``make synth SYNTH_TOP=lny_ni BUILD=large`` then gives
-174 ps (133,707 cells), on a path that starts at the scheduled queue's
read pointer, compares the front flit's launch time, goes through the
injection arbiter and ends in the shared credit count
(``u_inject.shared_used_q``). Inside the tile top the NI meets the clock
(+152 ps large, +220 ps small).

The NI later gave the scheduled VC's ejection credit priority, which
changes one constant. The same target then gave +24.1 ps with no failing
endpoint, so the NI meets the clock on its own, by less than the spread of
runs of nearly the same RTL.

Configuration unit timing
=========================

The configuration unit is synthesized on its own for the large build with
``make synth SYNTH_TOP=lny_cfg BUILD=large``, under the same clock, corner
and port constraints as the switch. Its ``EventCount`` defaults to the
tile top's 15 event inputs, so the run sees the log and counters at full
width. The figures are those of that run's reports, before placement.

.. list-table::
   :header-rows: 1

   * - step
     - worst path
     - worst slack (ps)
     - cells
   * - before
     - ``event_i`` to ``u_count.step_q``: reason decode, then the event
       increments summed one event after another
     - -178
     - 25,496
   * - after
     - ``u_count.count_q`` to itself: counter add and saturation
     - +702
     - 20,994

Inside the tile top the old log chose a slot for each of the 15 event
sources one after another in a single cycle, and then wrote each entry
through a priority chain. Both now take a stage of their own.

* The log numbers each cycle's events from a prefix count of the
  registered valid flags and registers every event with its sequence
  number. The next cycle writes each slot through a one-hot select,
  because the events of one cycle always take different slots. An event
  reaches the ring, and sets its interrupt bits, one cycle later than
  before. The order of simultaneous events, the lost count and the cycles
  that a clear keeps are unchanged.
* The log clear is registered inside the log, which keeps the register
  decode off the fill and lost-count adders.
* Each event counter adds the population count of its own hit vector, so
  the increment is a small adder tree rather than one adder per event.
* The global and counter blocks share one registered answer
  (``lny_cfg_answer``).

Tile top outside the switch
---------------------------

The tile top is synthesized whole with
``make synth SYNTH_TOP=lny_router BUILD=large`` and ``BUILD=small``. Every
run also writes ``endpoints.rpt``, one line per endpoint with its slack and
start point, so the worst paths of each unit can be read off without timing
the netlist again. The table gives the worst endpoint of each unit outside
the switch.

These runs used the switch before its re-pipelining and the link before
its bad-wire judgement was registered, so they are superseded by the tile
top table above. The worst slack of the whole tile was then in the
switch's allocate stage (-212 ps large, -148 ps small).

.. list-table::
   :header-rows: 1

   * - unit
     - worst endpoint, from
     - large (ps)
     - small (ps)
   * - link
     - ``u_train.own_map_q``, from ``u_train.bad_wires_q``
     - +16
     - -103
   * - network interface
     - ``u_read_tags.ordered_q``, from ``u_sched.u_queue.read_pointer_q``
     - +83
     - +119
   * - time unit
     - ``u_sync.stage_q``, from ``u_regs.load_q``
     - +202
     - +39
   * - counters
     - ``u_cfg.u_count.step_q``, from the link's ``u_train.bad_wires_q``
     - +216
     - +296
   * - error log
     - ``u_cfg.u_global.u_log.capture_valid_q``, from the link's
       ``u_train.bad_wires_q``
     - +280
     - +378

The counter and log paths spend most of their time in the link, whose
bad-wire judgement also drives its event output. In the small build that
judgement misses the clock inside the link itself, in all 58 failing link
endpoints. Before the changes above, the same targets showed the log's
slot choice missing by 264 ps in the large tile (with the re-pipelined
switch) and by 109 ps in the small one.

Layout
======

``make pnr`` lays out the small router whole and the large router unit by
unit, on ASAP7 under the stock OpenROAD flow scripts. Each top is first
synthesized at the slow corner with the same constraints as ``make synth``,
and its netlist goes into the flow in place of the flow's own synthesis.
One configuration (``syn/config.mk``, with a short block of per-top
floorplan settings) and one SDC (``syn/constraints.sdc``) serve every top.
Setup is closed at the slow corner (WC, 0.63 V, 100 C) and hold at the fast
corner (BC, 0.77 V, 25 C). RAMs over 4,096 bits become the platform's
register-file macros behind ``lny_ram``. The macros have one Liberty
corner only, so both corners time them alike.

The large router is over 40,000 cells (582,307 after ``make synth``), so
it is laid out unit by unit: ``lny_link``, ``lny_meso``, ``lny_switch``
with the slot unit, ``lny_ni``, ``lny_time`` and ``lny_cfg``. The small
router (345,092 cells after synthesis) is laid out whole. The results land
in ``build/pnr/<build>/<top>/``, and a top is laid out again only when its
netlist or the layout settings change. ``make -jN pnr`` lays out up to N
tops at once, each through the flow's makefile run serially, because that
makefile looks for its floorplan SDC before writing it when run in
parallel.

``syn/layout_summary.py`` reads the flow's reports and prints the figures
below, with the tie cells, the hold buffers, the routed skew of each clock
and, where a top has a link crossing, the crossing's slack with propagated
clocks. It fails when a report or a section is missing or a line does not
parse, when a clock does not run at its target period, and when a top has
a negative setup or hold slack at either corner, a DRC violation, an
unrouted net, a gap in its constraints, or a crossing that keeps less than
it must (below). The constraint check of the final report lists every
input or output port without both a minimum and a maximum delay, every
register without a clock, every untimed endpoint, combinational loops and
generated clocks without a master. Two kinds are expected and listed
apart: the forwarded clocks leaving on ``link_tx_clk_o``, which are clock
sources, and registers fed by the straps alone (``mesh_max_q`` in the NI),
whose paths are false because the straps are constant in a tile. Any
other entry fails the top. After the summary, ``make pnr`` runs ``make
equivalence`` on every routed netlist and, when the small router is among
the tops, ``make gls GLS_STAGE=synth``, and fails if either fails.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - clock or ports
     - constraint
     - reason
   * - ``clk_i`` (core)
     - 2,604 ps (384 MHz)
     -
   * - ``tck_i``
     - 20,000 ps (50 MHz). Paths to and from the core clock at most
       2,604 ps, clock latency ignored, not checked for hold
     - the CFGACC fields are held on TCK until the core has read them,
       at least two core cycles after its synchronizer sees the request
   * - ``link_rx_clk_i``, ``rx_clk_i`` (forwarded clocks)
     - 2,604 ps each, crossings to and from the core clock at most 1,100 ps,
       clock latency ignored, not checked for hold
     - the read point keeps every read more than 37/64 cycle (1,505 ps)
       after its write up to the drift retrain (:doc:`link`, Drift),
       which leaves 405 ps for the forwarded clock's tree arriving later
       than the core clock's. The same distance gives hold
   * - write pointer samples (``sample_rise_q``, ``sample_fall_q``)
     - at most 550 ps from the forwarded clock
     - each sample is used only when the write is at least a quarter cycle
       (651 ps) from its edge, and drift can take 1.5 steps (61 ps) off
       that before the sample is used
   * - ``link_tx_clk_o``, ``tx_clk_o``
     - generated from ``clk_i``
     - the outbound forwarded clock, against which the link wires are
       timed
   * - link outputs (``link_tx_o``, ``tx_wires_o``)
     - within 651.0 ps of the rising edge of their forwarded clock, timed
       against its falling edge
     - the far end writes its crossing FIFO on that edge (`Link budget`_)
   * - link inputs (``link_rx_i``, ``rx_wires_i``)
     - max 781.2 ps and min 130.2 ps after the rising edge of their own
       forwarded clock
     - `Link budget`_
   * - ``tile_xy_i``, ``mesh_max_i``
     - not timed
     - straps, constant for a tile
   * - ``rst_ni`` of the tile top
     - not timed
     - it only clears the reset synchronizer, which retimes its release.
       In a unit alone ``rst_ni`` is the synchronized reset and is timed.
   * - TAP ports
     - max 30 % and min 5 % of the TCK period
     -
   * - every other port
     - max 30 % and min 5 % of the core period, from the virtual clock
       ``core_clk_io``, which has a source latency of 300 ps
     - the flops at the other end sit behind a clock tree like ours
       (`Port delays and the clock tree`_)

Every data port thus has a separate minimum and maximum delay. The
forwarded clock outputs carry a clock and have none.

Port delays and the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core port's neighbour in the tile launches and captures on its own
clock tree, so its edge comes about one insertion delay after the edge at
``clk_i``. The port delays are therefore given against ``core_clk_io``, a
virtual clock with the tile's expected insertion delay (300 ps) as source
latency. Before the clock tree is built ``core_clk`` carries the same
300 ps as ideal latency, so both sides agree during placement. After the
tree, ``core_clk`` takes its real latency and ``core_clk_io`` keeps its
300 ps. A plain latency on a virtual clock would be dropped once clocks
are propagated, which is why it is a source latency.

With the port delays taken from the ideal edge, an input whose minimum
delay is 5 % of the period (130.2 ps) had to be padded by the whole
latency of the capturing tree, which is how the release layouts came to
hold 72,932 hold buffers in the switch and 31,326 in the NI. Now hold
repair covers only the part of the capturing tree's latency beyond
300 ps. For example, the clock tree of the small router's first layout
reached its flops 378 to 541 ps after ``clk_i`` (as the tree builder
reported it), so a path from an input to the latest flop needs about
110 ps of its own delay (541 ps less 300 ps and the 130.2 ps minimum),
where it needed 411 ps before. The exceptions
between the core clock and TCK or the forwarded clocks apply to
``core_clk_io`` as well.

Link budget
~~~~~~~~~~~

A link direction is timed in two tiles, the sender and the receiver, and
the wires between them belong to neither. Both ends count from the rising
edge of the forwarded clock at their own pins. The receiver writes its
crossing FIFO on the falling edge of that clock, so the word has half a
period (1,302 ps) from the edge to the write. The one-way flight of the
clock does not enter, because the data travels beside it. Only the lag of
the data wires behind their clock does.

.. list-table::
   :header-rows: 1

   * - part
     - time from the forwarded clock's rising edge (ps)
     - share of the period
     - where it is checked
   * - sender, TX register to its pins
     - 651.0
     - 25 %
     - output delay of the link outputs, 651.0 ps before the falling edge
   * - wires, lag of the data behind the forwarded clock
     - 130.2 (781.2 at the receiver's pins)
     - 5 %
     - by the integrator (:doc:`integration`, Port budgets)
   * - receiver, pins to the crossing FIFO
     - 520.8 (1,302 at the write)
     - 20 %
     - input delay of the link inputs, 781.2 ps
   * - setup of the FIFO entry
     - inside the receiver's 520.8 ps
     -
     -

The minimum delays of both ends constrain nothing, because the capture on
the falling edge leaves hold half a cycle of room.

The receiver's figure is the 30 % that every other input gets. The
sender's figure is tighter than the 70 % of the half period that it had
before, when the two ends did not add up: the sender could then deliver
its wires 911.4 ps after the edge while the receiver was timed for
781.2 ps. The outbound wires come straight from the TX register, so the
sender uses little of its 651.0 ps (see `Results of the constraint
change`_).

Results of the constraint change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The constraints above replaced a version in which the sender had
911.4 ps, the crossing was bounded at 1,500 ps and the pointer samples
at 600 ps, TCK was asynchronous to the core clock with nothing timed
between them, and the straps and ``rst_ni`` were timed as core inputs.
The RTL is that of e172d12 in both columns. The "before" figures are
those of the same targets on a6dcc94, whose RTL is the same, and
synthesis gives the same netlist for the same inputs (the ``lny_link``
run with the old constraints was repeated and gave +268.7 ps again).

.. list-table::
   :header-rows: 1

   * - target
     - before (ps)
     - after (ps)
     - worst path after
   * - ``make synth SYNTH_TOP=lny_router BUILD=large``
     - +103.5 (563,347 cells)
     - +136.1 (562,387 cells)
     - crossing FIFO entry to ``u_rx.wire_error_o``. Paths on the core
       clock alone from +191.5 (+196.8 before), link outputs +551.5,
       link inputs +456.5, pointer samples +326.1
   * - ``make synth SYNTH_TOP=lny_router BUILD=small``
     - +176.2 (348,313 cells)
     - +105.1 (347,835 cells)
     - crossing FIFO entry into the slot unit's claim
       (``u_tdm.claim_empty_q``). Paths on the core clock alone from
       +262.4 (+186.8 before)
   * - ``make synth SYNTH_TOP=lny_link BUILD=large``
     - +268.7 (34,371 cells)
     - +208.3 (34,405 cells)
     - crossing FIFO entry to the pad's ``length_q`` (1,205 ps). Link
       outputs +554.8, link inputs +458.3
   * - ``make synth SYNTH_TOP=lny_meso BUILD=large``
     - +388.8 (14,445 cells)
     - +338.8 (14,441 cells)
     - ``write_pointer_q`` to ``sample_rise_q``, 50 ps less with the
       550 ps bound

Both tiles still meet the clock. The crossing lost the 50 ps by which its
bound was tightened, and the two tiles' syntheses moved by a further
+83 ps (large) and -21 ps (small), which is the spread of runs seen
before. No path from ``tile_xy_i`` or ``rst_ni`` is timed any more. The
CFGACC fields are now timed into the core. A timing of the small tile's
netlist by hand, with the same libraries and constraints and not part of
the repository, gave +944.8 ps on the worst of them, ``addr_o`` through
the register decode into an event counter (arrival 1,619 ps against the
2,604 ps bound). Synthesis does not report hold, so hold at the link
ports was only checked in layout.

``make pnr PNR_TOPS="large/lny_link large/lny_meso"`` laid out both units
again at the first attempt, with the floorplans of ``syn/config.mk``
unchanged, and ``make equivalence`` with the same tops proved both
routed netlists equal to the RTL. Slacks are per clock as
``syn/layout_summary.py`` prints them, in picoseconds.

.. list-table::
   :header-rows: 1

   * - top
     - clock
     - setup WC
     - hold WC
     - setup BC
     - hold BC
   * - ``lny_link`` (large)
     - ``core_clk``
     - +155.0
     - +44.2
     - +419.0
     - +11.5
   * -
     - ``rx_clk_0``
     - +551.9
     - +68.1
     - +540.8
     - +30.3
   * -
     - ``tx_clk_0``
     - +457.5
     - +1,415.3
     - +555.4
     - +1,388.8
   * - ``lny_meso`` (large)
     - ``core_clk``
     - +401.6
     - +51.1
     - +484.1
     - +17.2
   * -
     - ``rx_clk_0``
     - +558.4
     - +68.1
     - +543.1
     - +30.6

``lny_link`` has 40,202 cells, 6 macros and 49.1 % utilization,
``lny_meso`` 17,206 cells and 27.7 %. Neither has a DRC violation.

Results
-------

The RTL is the release RTL (that of e172d12) and the constraints those of
c26cca6. Each row is one run of ``make pnr PNR_TOPS=<top>``, read by
``syn/layout_summary.py``. Slacks are in picoseconds after detailed routing
with extracted parasitics. Power is the flow's own figure at WC with its
default switching activity, so it is a rough guide only.

.. list-table::
   :header-rows: 1

   * - top
     - setup WC, core clock
     - hold BC, worst clock
     - TCK setup / hold
     - cells
     - macros
     - utilization
     - DRC
     - power (mW)
   * - ``lny_link`` (large)
     - +155.0
     - +11.5 (core)
     -
     - 40,202
     - 6
     - 49.1 %
     - 0
     - 18.5
   * - ``lny_meso`` (large)
     - +401.6
     - +17.2 (core)
     -
     - 17,206
     - 0
     - 27.7 %
     - 0
     - 3.5
   * - ``lny_time`` (large)
     - +644.8
     - +33.0 (core)
     -
     - 7,785
     - 0
     - 38.6 %
     - 0
     - 1.9
   * - ``lny_cfg`` (large)
     - +886.5
     - +19.2 (core)
     - +1,686.8 / +31.0
     - 40,852
     - 0
     - 51.0 %
     - 0
     - 8.1

   * - ``lny_switch`` (large)
     - -50.9
     - +11.7 (core)
     -
     - 345,827
     - 60
     - 43.0 %
     - 0
     - 180.0

The switch misses setup by 50.9 ps at WC on a port path (``in_valid_i[0]``
to ``bypass_flit_q``), which inside the tile starts at a link register
rather than 30 % of the period outside. That is the second attempt with
these constraints. The first, at 40 % utilization and a placement density
of 0.55, ran out of tracks in global routing beside the input buffers'
register files, so the second lowered them to 35 % and 0.50. With the
constraints before c26cca6, which differ for the switch only in timing
the straps, the same RTL at 40 % and 0.55 routed with +37.4 ps at WC and
+7.6 ps of hold at BC.

Two tops missed on the release RTL. Both now route clean:

* ``lny_ni`` (large) ended detailed routing of the release RTL with
  faults on M4 at the pin edges of the reorder buffer's
  ``fakeregfile_128x64`` macros, whose own M4 supply rails end 0.024 um
  from their signal pins. With a 2 um halo 3,407 faults were left, and
  with a 5 um halo and an M5 track at the inner end of each macro's pins
  (``syn/macro_tracks.tcl``) 580. With the register files in rows
  (below) it now routes clean.
* ``lny_router`` (small, whole) ended detailed routing with 2,051, 1,352
  and 1,516 faults on M4 and M5 at the pin edges of stacked register
  files in three attempts on earlier RTL. It was then laid out twice on
  the RTL of 938b65f with its 45 register files in rows at the top and
  bottom of the core, 12 um channels between them
  (``syn/macro_rows.tcl``), 35 % utilization and a 4 um halo. The first
  of these stopped in global routing, because the script had set the
  macros' positions directly and their M4 pins lay off the tracks. It now
  places them with ``place_macro``. The second completed detailed routing
  with 1,521 faults, all at the pin edges of the eleven
  ``fakeregfile_128x64`` of the reorder buffer in the bottom row (M4
  spacing, end-of-line and shorts against the macros' own M4 supply
  rails, a few on M5 and M6). Ten of them had been mirrored to face the
  middle of the die and one had not. The five in the top row, unmirrored,
  and every ``fakeregfile_32x46`` and ``fakeregfile_64x64``, mirrored or
  not, had none. Why the bottom row failed was not found. Its final
  report did not run, because extraction stops at shorts. The script now
  leaves every macro unmirrored, as in the NI layout below. With that
  and the other settings of this tree, the small router routed clean at
  the first attempt on the RTL of c13b80d, and again on the final RTL
  (`Layouts after release 1.0`_). Which change cleared the bottom row was
  not isolated.

With the port delays taken from ``core_clk_io``, the small router's
layout of 938b65f needed 5,273 hold buffers (412 after the clock tree and
4,861 after global routing) for 345,459 cells. The routed layout of
c13b80d held 10,997 (5,753 after the clock tree and 5,244 after global
routing) for 346,345 cells from synthesis, and that of the RTL now
5,249. Why the count moves that much between layouts was not looked into.
The release layouts held 72,932 in the switch and 31,326 in the NI,
because the port minimum delays were taken from the ideal clock edge
while the clock tree's latency was 294 to 605 ps.

Reset flops no longer take a tie cell each. The flow keeps the netlist's
one tie cell per value (``SKIP_REPAIR_TIE_FANOUT``), and layout splits
the tie nets by place where their load or wire needs it. The routed NI
holds 5,525 tie cells on the RTL now (5,513 for 22,813 reset flops on
c3fe902), and the routed small router 8,088, where the release flow
placed 44,542 tie cells in the small router, one per reset flop.

Layouts after release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~

The rows are from ``make synth`` and then ``make pnr``, both as typed, on
a fresh clone of the final code on an 8-core machine with nothing else
running: 1.6 minutes for synthesis and 44.3 minutes for ``make pnr`` (the
seven layouts in 31, the seven equivalence proofs in 9.7 and the
gate-level run in 3.4). ``make -j2 pnr`` on another fresh clone, of a
commit whose report script lacked only the share lines and whose summary
lacked the last checks, passed with the same figures in 32.2 minutes
beside a plain ``make pnr`` of the same commit. Each is a new
layout from a new netlist, with no ECO. Every top has every net routed,
no DRC violation and no gap in its constraints. Setup is the worst slack
of any clock at WC and hold the worst at BC, in picoseconds. Hold buffers
are the cells that hold repair inserted, counted by name in the routed
layout.

.. list-table::
   :header-rows: 1

   * - top
     - setup WC
     - hold BC
     - cells
     - utilization
     - hold buffers
     - tie cells
   * - ``lny_router`` (small, whole)
     - +165.7
     - +18.4
     - 391,093
     - 37.2 %
     - 5,249
     - 8,088
   * - ``lny_link`` (large)
     - +7.5
     - +19.3
     - 40,016
     - 47.7 %
     - 71
     - 497
   * - ``lny_meso`` (large)
     - +121.2
     - +21.6
     - 16,775
     - 27.0 %
     - 0
     - 11
   * - ``lny_switch`` (large)
     - +338.6
     - +26.8
     - 278,288
     - 37.8 %
     - 8,272
     - 8,203
   * - ``lny_ni`` (large)
     - +728.9
     - +14.7
     - 192,974
     - 37.0 %
     - 2,811
     - 5,525
   * - ``lny_time`` (large)
     - +450.0
     - +29.1
     - 8,528
     - 38.4 %
     - 0
     - 82
   * - ``lny_cfg`` (large)
     - +916.9
     - +21.7
     - 39,651
     - 49.7 %
     - 116
     - 190

The small router routes clean with its 45 register files in rows, every
one unmirrored. Its worst setup path is a crossing path, from a FIFO entry
of link 2 (``u_meso.entry_q``) into the slot unit's claim
(``u_switch.u_tdm.claim_single_q``), with +165.7 ps against the 1,100 ps
bound. TCK has +1,976.4 ps of setup at WC and +34.3 ps of hold at BC. The
routed skew of the core clock at WC is 177.5 ps, and 5.5 to 7.8 ps on
the forwarded clocks.

The NI's worst setup path runs from port to port (``mem_rsp_i`` to
``mem_req_o``), and paths captured by the core clock have +737.0 ps. The
switch's worst path also runs from port to port (``out_ready_i[3]`` to
``occupancy_o[97]``), and paths captured by the core clock have
+390.4 ps. The time unit's worst path runs from the ``clock_offset_i``
port into a sync holding register. The routed skew of the core clock at
WC is 92.2 ps in the NI, 188.3 ps in the switch and 11.6 ps in the time
unit. TCK in ``lny_cfg`` has +1,823.4 ps of setup at WC and +31.2 ps of
hold at BC.

``lny_link`` meets setup by 7.5 ps at WC on its tightest endpoint, from
``u_meso.entry_q[1][271]`` to the early flit port ``rx_early_flit_o[258]``.
That path is the FIFO read, the un-remap and the pad's tap select, and
the crossing bound of 1,100 ps less the port's output delay of 781.2 ps
leaves it 318.8 ps. Synthesis builds such paths for 90 % of their bound
(``syn/margin.sdc``) and gives it +48.2 ps at the full bound. Inside the
tile the early flit is timed whole into the slot unit's claim, which the
routed small router meets. Paths of ``lny_link`` captured by the core
clock have +234.6 ps.

The final report times the crossing read against its least distance of
37/64 cycle (1,505 ps) with both clock trees propagated, and the
write-pointer samples apart against theirs of 14.5 code steps (590 ps).
The crossing must keep at least 400 ps at the worst drift, or the routed
small router's core-clock skew plus two code steps if that is larger.
That is 177.5 ps plus 81.4 ps, or 258.9 ps, so 400 ps applies. A unit is
also held to its own skew. The summary fails a top whose read keeps less
at either corner, and a negative pointer sample.
The read keeps +858.0 ps at WC and +1,213.8 ps at BC in the routed small
router, where its worst path runs from a FIFO entry of link 2 into the
slot unit's claim, and +737.3 ps and +1,147.8 ps in ``lny_link``. The
core clock's tree in the small router is about 290 ps longer than a
forwarded clock's (421 ps against 135 ps at WC on link 3's sample path),
which adds to the time the read and the samples have. The pointer
samples keep +640.3 ps and +651.8 ps in the small router, +512.7 ps and
+560.5 ps in ``lny_link`` and +570.4 ps and +584.3 ps in ``lny_meso``.

In the large router laid out unit by unit, one crossing read spans two
layouts. The early flit leaves ``lny_link`` on ``rx_early_flit_o`` and
ends in the slot unit's claim inside ``lny_switch``. The link's report
times that read to the port's output delay (781.2 ps, the switch's
share) against 37/64 cycle, with the forwarded clock's tree counted. The
switch's report times its part from ``in_early_flit_i`` against the same
781.2 ps, from the port with no delay and with its own capturing tree
counted. Each report also writes the share it assumes, and the summary
holds them equal. The sum of the two is the tile's margin on that read,
less the wire between the two units and any difference in when the core
clock reaches their ``clk_i`` pins, which neither layout holds. The
summary fails the sum below 400 ps, or below the switch's own core skew
plus two code steps if that is larger, at either corner. Where the two
worst paths are different bits the sum understates the margin. In the
run below both are bit 258 of the flit (``rx_early_flit_o[258]`` and
``in_early_flit_i[1041]`` of port 3).

.. list-table::
   :header-rows: 1

   * - part of the early flit's read
     - WC
     - BC
   * - ``lny_link``, FIFO entry to ``rx_early_flit_o``
     - +260.4
     - +494.6
   * - ``lny_switch``, ``in_early_flit_i`` to the claim
     - +174.3
     - +531.4
   * - tile
     - +434.7
     - +1,026.0

We read the two worst paths at WC with the timer by hand on layouts
identical to these (the summary does not print them). The link's starts
152.6 ps down the forwarded clock's tree, and the switch's, from
``in_early_flit_i[1041]`` to ``u_tdm.claim_empty_q[4]``, takes 1,041.7 ps
and is captured 459.8 ps down the switch's core tree. So the switch's
part runs 260.5 ps past its share with clock latency ignored (285.4 ps
with the flop's setup time), and the 1,100 ps bound of the constraints
does not hold across the split. The margin is kept only because the
switch's core tree is longer than the forwarded one, and the wire
between the units has 34.7 ps of it at WC. In one attempt by hand
(``make pnr PNR_TOPS=large/lny_switch`` on a copy whose constraints
bounded the paths from ``in_early_flit_i`` to the core clock at their
input delay plus 781.2 ps, clock latency ignored, and whose synthesis
margin shortened that bound by 10 %) synthesis met it with 79.3 ps to
spare, but the switch's layout then failed global routing after the
timing repair, crowded beside input 0's buffer (an overflow of 6,026
before the router's last passes). That copy was not kept, and neither
was the bound.

The port reads of ``lny_meso`` end inside ``lny_link``, whose layout
holds the crossing unit and times them whole. ``lny_meso`` alone keeps
+392.6 ps at WC and +560.4 ps at BC on them, with no capturing tree, and
the summary holds them only to zero slack. The paths that ``lny_meso``
captures inside its own layout are those of the running flag's
synchronizer, with +1,486.8 ps and +1,506.2 ps.

At the fast corner the Liberty of the simple cells lacks the A-to-Y arc
group of ``XOR2x1``, ``XOR2x2``, ``XNOR2x1`` and ``XNOR2x2`` that the slow
corner's cells have, and the timer passes those arcs by with a warning.
Hold paths through the A pin of these cells are therefore not timed at BC.

Equivalence
-----------

``make equivalence`` proves each routed netlist (``6_final.v``) equal to a
word-level reference written from its RTL. The register-file macros are
black boxes compared at their pins. Registers are matched freely, and the
inner stages of synthesis guide the search. An x in the reference (an
unwritten memory word, a read past the end of an array) may take any
value in the netlist. On tops with more than one clock the check does not
look for glitches on clocks and resets, and it does not check the clock
crossings themselves. Only a proof passes. A failed or undecided proof
fails the target. Every row below is from the equivalence step of
``make pnr`` on the layouts of `Layouts after release 1.0`_, 9.7 minutes
for all seven one after the other.

.. list-table::
   :header-rows: 1

   * - top
     - result
     - macros compared at their pins
   * - ``lny_link`` (large)
     - equivalent
     - 6
   * - ``lny_meso`` (large)
     - equivalent
     - 0
   * - ``lny_time`` (large)
     - equivalent
     - 0
   * - ``lny_cfg`` (large)
     - equivalent
     - 0
   * - ``lny_switch`` (large)
     - equivalent
     - 60
   * - ``lny_ni`` (large)
     - equivalent
     - 42
   * - ``lny_router`` (small)
     - equivalent
     - 45

Gate-level run
--------------

``make gls`` runs the routed small router in the four-state simulator at
the centre of a plus of four RTL routers (``dv/gls``), with the slow
corner's delays from the layout and the timing checks off. The netlist is
tile (1, 1) of a 3 by 3 mesh, and each neighbour is an RTL router with its
own core and SRAM model. Every register of the netlist starts at X. After
reset the test reads IDCODE and TILE_XY over APB, waits for all four links
of the netlist to train, makes the netlist the time root and waits until
its NI takes requests. The NI takes no AR or AW until one TIMEOUT after
its time became valid, which is 65,536 cycles at the reset value, so this
wait takes most of the run. The test then writes and reads back a burst
from the centre's core to every neighbour, from three neighbours to the centre's
SRAM, and from the west neighbour to the east one straight through the
centre. From 16 cycles after reset every handshake, clock, link wire,
``irq_o`` and ``tdo_o`` of the netlist must be known, and every data field
while its valid is set. Data fields of idle channels come from data
registers that are not reset and may be X. Their cycles are counted and
printed, not failed.

``make gls GLS_STAGE=synth`` runs the same test on the synthesized
netlist, without delays. It passes on the release RTL: IDCODE and TILE_XY
read, all four links trained by cycle 223, traffic through all five
ports over 1,086 cycles and no X on an output. Idle data fields carry X in
1,061 cycles, which the test allows. The first runs failed because reset
registers loaded X from unwritten storage (the crossing FIFO's entries,
the injection register, the NI's read queue and the start-time RAMs),
which the RTL hid because an X condition takes the else branch there. The
RTL now keeps the crossing's read wires quiet until the first read point
is placed, resets the injection register and no longer loads the NI's tag
state from unwritten storage.

On the RTL of c13b80d the test as it was stopped at its watchdog (20,000
cycles) with the centre's first AW never taken, in both netlists and in
a run by hand with the RTL in the netlist's place, because it started the traffic 200 cycles after the time
root and the NI had been given its start wait in the meantime. The test
now reads the start-wait bit of the NI's STATUS until it clears. Both
``make gls`` (the routed netlist of
``make pnr PNR_TOPS=small/lny_router``, with its slow-corner delays) and
``make gls GLS_STAGE=synth`` then pass: IDCODE and TILE_XY read, all four
links trained by cycle 223, requests taken from cycle 65,924, traffic
through all five ports up to cycle 66,586 and no X on an output. Idle
data fields carry X in 66,561 cycles, which the test allows. The run
with delays took about 7 minutes. On the final RTL both passed again with
the same events on a fresh clone: ``make gls GLS_STAGE=synth`` as the
last step of ``make pnr`` (3.4 minutes), and then ``make gls`` on the
routed netlist of the layouts above (7.7 minutes), with nothing else
running.

Synthesis of every unit
-----------------------

Every unit and both tiles were synthesized with
``make synth SYNTH_TOP=<top> BUILD=<build>`` on the final RTL with the
constraints of this tree. Synthesis builds for 90 % of the period on every
clock and for 90 % of every path bound (``syn/margin.sdc``), and the
figures are reported against the constraints alone. They are the
synthesis tool's own, with ideal clocks and before placement. Every top
meets the clock.

.. list-table::
   :header-rows: 1

   * - top
     - cells
     - worst slack (ps)
     - worst path
   * - ``lny_link``
     - 36,043
     - +48.2
     - crossing FIFO entry to the ``rx_early_flit_o`` port (within the
       318.8 ps its output budget leaves)
   * - ``lny_meso``
     - 14,713
     - +161.4
     - crossing FIFO entry to the ``read_wires_o`` port
   * - ``lny_tdm``
     - 30,706
     - +596.4
     - ``sched_delivered_i`` into ``u_regs.delivered_q``
   * - ``lny_switch``
     - 236,902
     - +224.9
     - one input's ``request_moved_q`` to another's (see below)
   * - ``lny_ni``
     - 168,897
     - +492.9
     - ``u_regs.shared_q`` (INJECT_SHARED) into the write tags
   * - ``lny_time``
     - 7,333
     - +312.3
     - the ``sync_rx_msg_i`` port into ``u_sync.held_q``
   * - ``lny_cfg``
     - 34,253
     - +342.1
     - the error log's ``capture_valid_q`` to ``place_sequence_q``
   * - ``lny_router`` (large)
     - 582,307
     - +71.6
     - crossing FIFO entry to ``u_tdm.claim_single_q``
   * - ``lny_router`` (small)
     - 345,092
     - +95.5
     - crossing FIFO entry to ``u_tdm.claim_empty_q``

The switch's figure moves by about 250 ps with small changes. The RTL
before the reservation floor gave +0.3 ps, because synthesis left the
output of an AO21 in the input buffer's free-list logic driving 41 loads
unbuffered, and a first form of the floor, which differs only in how the
register block writes the same check, gave -41.1 ps on a free-list path
that the change does not touch. The figure above is therefore no measure
of spare slack, and the routed switch below is the one to go by.

