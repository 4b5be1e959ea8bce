Switch timing
=============

The switch is synthesized on its own for the large build at the 384 MHz
core clock (2.604 ns period), at the ASAP7 slow corner, with
``make synth SYNTH_TOP=lny_switch BUILD=large``. The results land in
``build/synth/large/lny_switch/``. The slacks below are those of that run's
reports: ideal clocks and wire loads estimated from fan-out, before
placement and before any repair. They are not layout figures. Synthesis
also prints its own estimate of the layout, and that estimate is quoted
separately at the end.

The constraints give every port of the switch 30% of the period outside
the block (0.781 ns). Some inputs arrive much earlier in the router.
``out_ready_i``, for example, comes straight from a register in the link
(``tx_ready_o``). We still count paths from ports at the full input delay,
because the block is timed against its own constraints.

Worst path per stage
--------------------

The timing report lists only the 20 worst endpoints. To get the worst path
of each stage we timed the netlist written by ``make synth`` again, with the
same libraries and constraints, and grouped the endpoints by stage. The
input stage ends in the input-stage register (``pipe_*``), the route
arbiter, the lookup registers in ``lny_route`` and the buffer writes. The
allocate stage ends in the queue pointers and free list, the held choices
and packet state, the allocator and output credit state, the buffer read
and the registers into traverse. Traverse ends in the crossbar output
registers. The injection register and the register block with the table
write are listed apart. That grouping script was run by hand and is not
part of the repository.

"Before" is the switch as first written. "After" is the RTL now in the
repository. A negative slack misses the clock.

.. list-table::
   :header-rows: 1

   * - stage (budget)
     - before: worst path
     - slack (ps)
     - after: worst path
     - slack (ps)
   * - input (1.2 ns)
     - ``inject_flit_q`` to ``u_route.match_q``: arrival decode, route
       arbiter, routing fields read from the slot array, then the
       rectangle compare against four tables
     - -469
     - ``in_flit_i`` to ``pipe_choice_q``: arrival decode, route arbiter,
       routing fields read from the slot array, guard and output choice
     - -167
   * - allocate (2.0 ns)
     - ``u_regs.reservation_q`` to ``u_alloc.shared_q``: shared-pool size
       summed from the reservations, credit check, switch allocation, then
       a shared-pool update chained over seven VCs
     - -471
     - ``out_ready_i`` to ``second_q``: output-ready gate, switch
       allocation, pop of the granted VC into its queue pointers
     - -308
   * - traverse (0.8 ns)
     - ``trav_port_q`` to ``u_xbar.out_flit_q``
     - +1445
     - ``trav_port_q`` to ``u_xbar.out_flit_q``
     - +1519
   * - injection
     - ``inject_flit_i`` to ``inject_flit_q``: own-table lookup
     - +150
     - the same path
     - +105
   * - register write
     - ``reg_req_i`` to ``u_route.tables_q``: table write decode
     - -13
     - ``reg_req_i`` to ``u_regs.reservation_q``
     - +312

The traverse path arrives at 1.07 ns (1.15 ns before), above its 0.8 ns
share but with 1.5 ns of slack on the clock, so it was left alone.

For the whole switch the worst slack went from -471 ps to -308 ps and the
total negative slack from -631,554 ps to -92,678 ps, with 203,043 cells
before and 193,600 after.

Among paths that start at a register, the worst after the changes are
``pipe_valid_q`` to ``second_q`` in the allocate stage (-269 ps) and
``second_q`` to ``pipe_choice_q`` in the input stage (-105 ps).

What was changed
----------------

* The rectangle compare moved from the input stage to the allocate stage.
  The input stage only registers the destination and epoch, and the
  allocate stage compares them with the chosen output's table alone. The
  route is stored, not used by the allocators, so it runs beside them.
  This removed the worst input path and three quarters of the comparators.
* The input stage selects the routed head by the arbiter's one-hot grant,
  and the output choice compares every pair of credit levels instead of
  computing a running maximum.
* The shared-pool size is registered in the register block, and each
  output's pool count moves by at most one per cycle from flags computed
  off the registers.
* The output, port and drop flag of each input's picked VC are selected
  while the output arbiters run, so only the grant arrives late at the
  credit counters. Each VC's third slot is looked up ahead of the pop.
* Table writes are registered and land one cycle after the request.

Open
----

The input and allocate stages still miss the clock, and both have had the
two synthesis attempts allowed for them. A second attempt kept the routing
fields of each VC's front and second flit in flops, selected the target VC
per output before the request mux, and formed the output requests from the
one-hot pick. It brought the input stage to -110 ps, but the allocate stage
fell to -356 ps (total negative slack -255,328 ps), so it was not kept.

In both stages the remaining depth is the arbitration itself (the route
arbiter in the input stage, the input and output switch arbiters and the
pop that follows them in the allocate stage). Further gains need that work
split differently between the stages, for example by reading the routing
fields of waiting heads from flops and by registering the one-hot port of
each request.

With the slot unit
------------------

With the slot unit and its bypass inside the switch, the same target
(``make synth SYNTH_TOP=lny_switch BUILD=large``) reports -365 ps over
241,340 cells. The worst path is still the allocate stage, from
``out_ready_i`` through switch allocation into ``second_q``. The tile top
synthesized whole (``make synth SYNTH_TOP=lny_router BUILD=large``) reports
-386 ps over 546,425 cells, on the same stage.

A third restructuring registered the switch grant and moved the queue
pointer update one cycle later, kept each VC's front flits and their
routing fields in flops, and carried output requests one-hot. It met the
clock on its own (+16 ps) and reached -68 ps with the slot unit, where the
worst path started at ``reload_occupancy_i``. It passed the switch
testbench, but in the 2x2 mesh test ``link_kill`` a write was never
answered, so it is not in the RTL. In that run of the tile top the worst
path moved to the error log, whose per-cycle slot choice for every event
source missed by 264 ps.

Estimate of the layout
----------------------

Synthesis also estimates the layout (wires, clock tree and port buffers).
By that estimate the clock was missed by 21 ps before the changes and is met
with 109 ps to spare after them. This is the tool's estimate, not a placed
result, and it is not the figure used above.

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

The same run still misses the clock by 278 ps (363 ps in the run before
the change, which does not touch this path) in ``u_sched.ahead_q``. That
register adds a constant to the 64-bit ``time_i``, which arrives at the
port with 30% of the period gone. In the tile top ``time_i`` comes from
the time unit's register, and the path met the clock with 9 ps to spare
in the small build, also with the re-pipelined switch. The fix would be
to register ``time_i`` on entry and add one more to the constant, which
also moves the cycle in which a time load suppresses the launch
check. That is a change to scheduled injection and was not made here.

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

These runs used the switch before its re-pipelining, so the worst slack of
the whole tile is still in the switch's allocate stage (-212 ps large,
-148 ps small). A negative slack misses the clock.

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
