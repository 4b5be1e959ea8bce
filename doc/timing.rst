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

Estimate of the layout
----------------------

Synthesis also estimates the layout (wires, clock tree and port buffers).
By that estimate the clock was missed by 21 ps before the changes and is met
with 109 ps to spare after them. This is the tool's estimate, not a placed
result, and it is not the figure used above.
