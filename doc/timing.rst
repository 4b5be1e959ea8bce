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

Result
------

The figures in this section are of the switch before the scheduled bypass
was merged in. The next section gives those with the bypass.

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack (ps)
     - total negative slack (ps)
     - cells
     - registers
   * - before the restructuring
     - -308
     - -92,678
     - 193,600
     - 31,092
   * - now
     - +16
     - 0
     - 188,333
     - 35,301

Both rows come from ``make synth SYNTH_TOP=lny_switch BUILD=large NPROC=2``.
The clock is met, but with 16 ps (0.6% of the period) to spare. The last
change, which only kept the allocator's send flops from being merged with
the grant flops of the inputs, moved the worst slack from -18 ps to +16 ps,
so small RTL changes can still move this figure by a few tens of
picoseconds either way.

With the scheduled bypass
-------------------------

The figures above are of the switch before the slot unit (``lny_tdm``) and
its bypass were merged in. With them, the same target gives a different
picture, because the block grew from 188,000 to 235,000 cells and the bypass
decision now reaches the input stage.

.. list-table::
   :header-rows: 1

   * - switch with the bypass
     - worst slack (ps)
     - total negative slack (ps)
     - worst path
   * - as merged
     - -127
     - -2,460
     - ``out_ready_i`` through the bypass decision into the arrival of
       ``lny_in`` and the route arbiter, ending in ``lookup_port_q``
   * - now
     - -228
     - -10,770
     - ``u_tdm.time_q`` to ``u_tdm...u_rem.value_q`` in the slot unit

Both rows come from ``make synth SYNTH_TOP=lny_switch BUILD=large``. To
take the bypass decision off the input stage, a flit that the bypass takes
is now still offered to the input stage, and the decision (``in_cancel_i``
of ``lny_in``) only gates the stores and the choice writes at the end of
the cycle. The worst paths that remain in the switch's own stages, from the
same re-timing as below, are:

.. list-table::
   :header-rows: 1

   * - stage
     - worst path
     - slack (ps)
   * - input
     - ``in_flit_i`` to ``front_choice_q``
     - +321
   * - allocate
     - ``u_alloc.send_q`` to ``pending_q``
     - -86
   * - allocate, from the output-ready port
     - ``out_ready_i`` through the bypass decision to ``next_q``
     - +148

The allocate stage did not change between the two builds, yet it lost about
100 ps in the larger block. It misses the clock again there, and so does the
slot unit's remainder logic, which is not part of the switch stages.

Worst path per stage without the bypass
---------------------------------------

The timing report lists only the 20 worst endpoints, and all of them are
now in the allocate stage. To get the worst path of the other stages we
timed the netlist written by ``make synth`` again, with the same libraries
and constraints, and asked for the worst path into each group of
endpoints. That re-timing gives the same +16 ps for the whole block. It was
run by hand and is not part of the repository.

.. list-table::
   :header-rows: 1

   * - stage
     - worst path now
     - slack (ps)
     - slack before (ps)
   * - input
     - ``in_flit_i`` to ``second_choice_q``: arrival decode, route arbiter,
       selection of a finished choice
     - +240
     - -167
   * - allocate
     - ``u_alloc.send_q`` to ``pending_q``: previous cycle's send, credit
       check, VC and switch allocation, registered grant
     - +16
     - -308
   * - allocate, VC grant into the held choice
     - ``u_alloc.send_q`` to ``front_choice_q``
     - +107
     - (not listed)
   * - allocate, from the output-ready port
     - ``out_ready_i`` to ``pending_q``
     - +1041
     - -308
   * - traverse
     - ``u_alloc.u_sw_alloc.success_q`` to ``u_xbar.out_flit_q``
     - +1161
     - +1519
   * - injection
     - ``inject_flit_i`` to ``inject_flit_q``: own-table lookup
     - +52
     - +105
   * - register write
     - ``reg_req_i`` to ``u_regs.reservation_q``
     - +130
     - +312

The logic of the injection stage and of the register write was not
changed. Their slack moved only because synthesis built the rest
differently.

What was changed
----------------

Each stage now holds one arbitration, and the work around it was moved so
that no long chain follows an arbiter. The structure is described in
:doc:`router` (Pipeline). Against the RTL before, three changes did most:

* The switch grant goes into flops and nothing else. Before, the pop of the
  granted VC into its queue pointers and the shared-pool update followed the
  grant in the same cycle. Now they, the held choices, the packet and output
  VC state and the round-robin pointers take the registered grant in the
  next cycle.
* Each input VC forms its request twice, as if the previous grant took it
  or not, and the registered grant selects at the end. The registered grant
  drives several hundred multiplexers per input, and this keeps that
  fan-out off the request logic.
* The guard and the output choice run for both candidates of every VC from
  flops beside the route arbiter, instead of after it on fields read from
  the slot array.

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
=======
By that estimate the clock is met with 9 ps to spare, and the latest path is
the injection lookup from ``inject_flit_i`` to ``inject_flit_q``. Before the
restructuring the estimate showed 109 ps to spare. With the bypass merged in
it shows 10 ps to spare, on a path from ``inject_flit_i`` into the slot
unit. This is the tool's
estimate, not a placed result, and it is not the figure used above.

Network interface timing
=================