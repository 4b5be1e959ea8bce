Switch
======

``lny_switch`` is the five-port switch of a tile. It sits between the four
mesh links (ports N, E, S, W, numbered 0 to 3) and the network interface
(port L, number 4). Every input port has a shared flit buffer, and every
output is reached through a 5x5 crossbar with a registered output. Routing is
lookahead: a head flit arrives with the port set and primary port that the
upstream router looked up for this router, and this router looks up the same
for the next one while the head is allocated. Flow control is credit based
per VC, with a reserved share per VC and a shared pool.

The unit is built from ``lny_in`` (one per input port), ``lny_route`` (the
tables and lookups), ``lny_guard`` (the drop checks, one per input port),
``lny_alloc`` with ``lny_sw_alloc`` (output state and arbitration), ``lny_xbar`` and ``lny_switch_regs`` (register decode). The
register map is in :doc:`regs_router`.

Ports
-----

All signals run on ``clk_i`` with the active-low asynchronous reset
``rst_ni``. Arrays marked ``[4]`` are indexed by mesh port (N 0, E 1, S 2,
W 3). Types come from ``lny_pkg``. The module has the type parameters
``flit_t``, ``reg_req_t`` and ``reg_rsp_t``, which default to the package
types.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``tile_xy_i``
     - in
     - ``tile_xy_t``
     - coordinates of this tile, held constant
   * - ``mesh_max_i``
     - in
     - ``tile_xy_t``
     - coordinates of the south-east tile, held constant
   * - ``in_valid_i``, ``in_flit_i``
     - in ``[4]``
     - ``logic``, ``flit_t``
     - a flit at the input boundary (link ``rx_valid_o``, ``rx_flit_o``)
   * - ``out_valid_o``, ``out_flit_o``
     - out ``[4]``
     - ``logic``, ``flit_t``
     - a flit at the output boundary (link ``tx_valid_i``, ``tx_flit_i``),
       registered
   * - ``out_ready_i``
     - in ``[4]``
     - ``logic``
     - link ``tx_ready_o``. No flit is granted to the output in a cycle in
       which it is low.
   * - ``credit_out_o``
     - out ``[4]``
     - ``credit_t``
     - a slot freed in this input buffer, at most one per cycle, registered
   * - ``credit_in_i``
     - in ``[4]``
     - ``credit_t``
     - a credit from downstream for this output
   * - ``occupancy_o``
     - out ``[4]``
     - ``vc_occupancy_t``
     - flits held per VC in this input buffer
   * - ``reload_i``, ``reload_occupancy_i``
     - in ``[4]``
     - ``logic``, ``vc_occupancy_t``
     - load the output credit state from the downstream occupancy.
       ``out_ready_i`` must be low in the reload cycle and in the two
       cycles before it.
   * - ``link_up_i``
     - in ``[4]``
     - ``logic``
     - the link carries traffic. Low marks the neighbour dead, and the
       output's credit state is cleared until the next reload.
   * - ``link_masked_i``
     - in ``[4]``
     - ``logic``
     - the link's mask bit (STATUS.mask). High marks the neighbour dead
       and leaves the credit state alone.
   * - ``inject_valid_i``, ``inject_flit_i``
     - in
     - ``logic``, ``flit_t``
     - a flit from the NI into the local input
   * - ``inject_credit_o``
     - out
     - ``credit_t``
     - a slot freed in the local input buffer, registered
   * - ``eject_valid_o``, ``eject_flit_o``
     - out
     - ``logic``, ``flit_t``
     - a flit to the NI ejection buffer, registered
   * - ``eject_credit_i``
     - in
     - ``credit_t``
     - a flit of the local output credited back by the NI
   * - ``guard_error_valid_o``, ``guard_error_head_o``
     - out
     - ``logic``, ``head_t``
     - the head of a dropped request, held until taken
   * - ``guard_error_ready_i``
     - in
     - ``logic``
     - the NI takes the head in a cycle where valid and ready are both high
   * - ``bank_live_i``
     - in
     - ``logic [1:0]``
     - table bank ``b`` is live, draining or armed for a commit, so it
       cannot be written (``bank_live_o`` of the time base)
   * - ``bank_released_i``
     - in
     - ``logic [1:0]``
     - table bank ``b`` has been released after a commit's drain interval,
       so a packet whose epoch names it is dropped. It stays released
       while it is written and armed again, until a commit makes it
       current. After reset no bank is live or released. Both banks can
       then be written, and packets use bank 0 until the first commit.
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus for ``RegRouterBase`` (0x0200 to 0x02FF) and
       ``RegTableBase`` (0x1000 to 0x1FFF)
   * - ``event_o``
     - out ``[5]``
     - ``log_event_t``
     - one event port per input port (index = input port), valid for one
       cycle per dropped packet

Pipeline
--------

A best-effort flit takes three cycles from the input boundary to the output
boundary. A flit with ``in_valid_i`` high in cycle t has ``out_valid_o`` (or
``eject_valid_o``) high in cycle t+3 when nothing else competes for its VC,
input or output. Each input port accepts one flit per cycle and each output
sends one flit per cycle, on any mix of VCs, including a single VC carrying
back-to-back single-flit packets.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
     - budget
   * - input
     - t
     - Write the flit into the buffer. For the candidate heads of every VC:
       mask the port set, run the guard checks and choose the output and VC
       class from the previous cycle's credit summary. The route arbiter
       picks one of them, and its choice and one-hot output port are
       registered with the destination and epoch for the next-hop lookup.
     - 1.2 ns
   * - allocate
     - t+1
     - Switch allocation picks one VC per input and one input per output,
       and a head's output VC is granted with its output. The switch grant
       is registered. Read the buffer for the flit each input offers.
       Compare the destination with the rectangles of the chosen output's
       table and take the first match, or XY on a miss.
     - 2.0 ns
   * - traverse
     - t+2
     - Write the next-hop route into a head, set the output VC and move the
       flit through the crossbar into the output register.
     - 0.8 ns

The buffer is written in the input stage and read in the allocate stage, so a
flit that arrives in an empty VC is offered for allocation in the next cycle.
Its control information (head and tail bits and the routing fields) goes
straight from ``in_flit_i`` to the input-stage logic. The data always passes
through the buffer.

Each input runs the input-stage work for one head per cycle. A head is
eligible when it is at the front of its VC, or second behind a flit that ends
a packet. The second position lets a VC carry one single-flit packet per cycle.
A head that loses allocation keeps its choice and requests again, and it is
re-evaluated with fresh credits in any cycle where the input has no new head
to process. A second head always goes before the re-evaluation of the front
of the same VC. A choice is always used together with the lookup made for
it, so the route written into a head always belongs to the output it leaves
on.

The budgets are shares of the 2.604 ns clock (384 MHz) and guide where
work goes. Synthesis checks only the clock. The measured worst path of each
stage is in :doc:`timing`. Each stage holds one arbitration, and the rest of
the work is arranged around it:

* Every VC keeps its first three flits in flops: slot, head and end flags,
  and the routing fields (destination, epoch, ordered flag, class and
  route). The input stage reads the candidates from there, or straight from
  ``in_flit_i`` when the head arrives in this cycle, and never from the slot
  arrays.
* The guard checks and the output choice run for the front and the second
  candidate of every VC at once, beside the route arbiter. The arbiter's
  one-hot grant only selects a finished choice, which is written straight
  into the held choice of its VC and position. The output port is held
  one-hot, so the allocators decode nothing.
* The switch grant goes into flops and nothing else. The queue pointers,
  free list, packet state, output VC state, credit counts and round-robin
  pointers take it one cycle later. In that cycle the granted VC is seen
  as if it had already moved, and its next flit requests from the second
  entry, so a VC still moves one flit per cycle.
* Each input VC forms its request twice, once for "granted last cycle"
  and once for "not granted", and a copy of the registered grant per VC
  only selects between them. The copy keeps the select off the queue
  view's fan-out.
* The allocate stage reads only registered state. Whether each output VC
  is free and whether it has a credit are flags, registered in every input
  one cycle ahead (see Allocation). Each input checks its requests against
  them, at the held and the chosen port, beside the rest of the request
  logic, so the allocator receives finished requests and starts with its
  arbiters.
* A head's output VC is granted together with its output by the output
  arbiter, so there is no separate VC arbiter and no grant reaches the
  flags, counts or ownership of the outputs in the same cycle. They take
  the registered grant one cycle later.
* The output port, output VC and route that a packet keeps follow the
  front's choice in every cycle in which the VC holds no packet, so the
  grant drives no wide register.
* A reload is registered before it changes the credit counts, so the
  reload port does not reach the shared-pool sum.
* The shared-pool size (``BufferFlits`` minus the sum of the reservations)
  is registered, so the flags follow a reservation write up to two cycles
  later. That is harmless because reservations only change while no
  traffic is in flight.
* ``out_ready_i`` and the scheduled masks are applied at the output
  arbiters. The input arbiters see ``out_ready_i`` of the previous cycle
  and the scheduled masks of this cycle, which come from flops. The slot
  unit registers the waiting test of the bypass (see :doc:`slots`, Order)
  a cycle ahead for both outcomes of the claiming input's scheduled grant,
  and the registered grant only selects.
* The next-hop lookup runs entirely in the allocate stage, against the
  chosen output's table only, in parallel with the allocators. Only the
  route it produces is stored, so it never delays a grant.

Injection adds one cycle before the local input boundary. A flit with
``inject_valid_i`` high in cycle t enters the local input in cycle t+1 and
leaves in cycle t+4. In that cycle the switch looks up its own table (table 4)
and writes the route for this router into every head.

Buffer and credits
------------------

Each input port has a buffer of ``BufferFlits`` flits (64 large, 32 small)
shared by all VCs. Flits are stored in a 1R1W RAM through ``lny_ram``, and a
free list (a FIFO of slot indices, full at reset) hands out slots without
search. Each VC keeps its flits as a linked list of slots. The buffer takes
any mix of VCs up to its size. It relies on the upstream sender to respect
the reservation rule below, and an assertion fires on a flit arriving with
no free slot.

In the large build the 64 slots sit in two RAM banks of 32. A bank is read
in every cycle in which a VC whose front flit lies in it requests the
switch, so the read enables do not wait for the input arbiter. The bank
bit of the picked slot is registered and selects the data in the traverse
stage.

Output credit state is kept per output and VC. For a mesh output, ``occ[w]``
counts the flits sent on VC ``w`` and not yet credited, ``res[w]`` is the
reservation register of VC ``w`` and ``shared`` counts the flits held beyond
their reservation. The shared pool size is ``BufferFlits`` minus the sum of
all ``res`` (50 large, 22 small at reset). A flit may be sent on VC ``w`` when

* ``occ[w] < res[w]`` (it takes a reserved slot), or
* ``shared < BufferFlits - sum(res)`` (it takes a shared slot).

On a send, ``shared`` grows by one if ``occ[w] >= res[w]`` before the send.
On a credit, ``shared`` shrinks by one if ``occ[w] > res[w]`` before the
credit. A send and a credit on the same VC in one cycle leave both counts
unchanged. A credit is counted in the cycle ``credit_in_i.valid`` is high,
and a send in the allocate stage of the flit.

The reservation registers are one set for the whole switch. The same values
define what this router assumes of every downstream buffer, so software must
program every router alike. They may only be changed while no traffic is in
flight. Reset gives two flits per VC.

Every request and response VC needs at least one reserved flit, and the
switch refuses a write of 0 to any of them. Only the scheduled VC may be
set to 0. With one reserved slot per VC in every downstream buffer, each VC
behaves like a dedicated VC at least one flit deep with the shared pool on
top, and the usual deadlock argument holds. The escape VCs form no cycle and
have slots of their own, an adaptive head can always fall back to its escape
VC, and responses always sink at the NI, so requests drain as well.

A VC without a reservation moves on the shared pool alone, and wormhole
packets of such VCs can hold the pool slots that each other waits for. For
example, the body flits of adaptive packets around a square of four routers
can fill each other's pools. A response on an adaptive response VC can also
wait for a shared slot that only requests can free, while those requests
wait for their destination NI, which takes them only as its own responses
leave. We allow 0 on the scheduled VC because a scheduled flit is a one-flit
packet that holds no VC, follows the acyclic primary route and sinks at the
NI. It only waits for pool slots that the traffic of the other VCs frees.

The local output has no shared pool. The switch sends at most
``NiEjectDepth`` (4) flits of a VC that the NI has not credited back, and
``eject_credit_i`` returns them one at a time. A credit in cycle c lets the
next flit of its VC leave on ``eject_valid_o`` in cycle c+3, so one VC
alone streams at one flit per cycle only when the NI credits each flit in
the cycle after it arrives. The NI does that on the request escape VC
only (see :doc:`ni`, Flow control).

The local input is accounted by the NI. The switch only requires that the
NI never has more than ``BufferFlits`` flits outstanding in total.

A slot is freed when its flit leaves the buffer, either through the crossbar
or as part of a dropped packet. At most one flit leaves an input per cycle,
and its credit appears on ``credit_out_o`` (``inject_credit_o`` for the
local input) in the next cycle with the VC of the flit. ``occupancy_o[p][v]``
is the number of flits of VC ``v`` in the buffer, and it drops in the same
cycle the credit is presented.

``reload_i`` in cycle r sets ``occ[w]`` of that output to
``reload_occupancy_i[w]`` and recomputes ``shared`` as the sum of
``max(0, occ[w] - res[w])``. The reload is registered, so the counts change
at the end of cycle r + 1. A credit in cycle r is ignored, and a credit in
cycle r + 1 counts against the reloaded values. A flit granted to that
output in cycle r is added on top. The link holds ``out_ready_i`` low in
cycle r and the two cycles before it, so no other grant meets the reload.
Note that the credit checks of cycle r + 1 still see the counts from before
the reload, which is harmless because no flit can be granted to the output
in that cycle.

While ``link_up_i`` of an output is low, the link discards every flit it is
sent and the credits of the flits in its replay buffer are lost. The switch
therefore clears ``occ`` and ``shared`` of that output from the cycle after
``link_up_i`` falls, keeps them at zero and ignores ``credit_in_i`` until
``link_up_i`` is high again. A packet that holds an output VC when its
link goes down still sends its remaining flits there, so its input VC
drains and the packets behind it move on. The request it carried is lost
and is answered by the timeout at its source. A link comes back up only
through a reload, which sets the counts again.

VCs
---

VC numbers follow ``lny_pkg``. Large: 0 request A0, 1 request A1, 2 request
escape, 3 response A0, 4 response A1, 5 response escape, 6 scheduled. Small:
0 request A0, 1 request escape, 2 response A0, 3 response escape, 4
scheduled. A packet keeps its class at every hop. The scheduled VC is treated
as a best-effort VC with its own credits. Every flit on it is a packet of its
own, whatever its tail bit, and it always leaves on the scheduled VC of the
primary port.

Routing
-------

A head carries ``route`` (``port_set`` and ``primary``) for the router it is
arriving at. On arrival the port set is masked with the dead mask, and the
input port itself is removed because U-turns are never taken.

The dead mask has a bit per mesh port. A port is dead when its software bit
is set (``DEAD_MASK``), when ``link_up_i`` is low, when the link's mask bit is
set (``link_masked_i``, STATUS.mask in :doc:`regs_link`), or when the port
leads off the mesh: N when ``tile_xy_i.y`` is 0, E when ``tile_xy_i.x`` equals
``mesh_max_i.x``, S when ``tile_xy_i.y`` equals ``mesh_max_i.y``, and W when
``tile_xy_i.x`` is 0. L is never dead.

The output and VC class are chosen as follows, for a packet that passed the
guard:

#. A packet that arrived on an escape VC, an ordered request
   (``head.ordered``) and a scheduled flit use only the primary port. The
   first two take the escape VC of their class, the third the scheduled VC.
#. Any other packet is adaptive. The candidates are the ports of the masked
   set that have an adaptive VC of the packet's class that is free (not held
   by a packet) and has a credit. Among them the port with the largest
   credit level wins, and on a tie the primary port if it is tied, else the
   lowest port number. The credit level of a port and class is the shared
   pool space plus the unused reservations of that class's adaptive VCs,
   saturated at 15 (for L, the NI credits of those VCs).
#. When no port of the set has a free adaptive VC with a credit, the packet
   falls back to the escape VC of its class on the primary port, if that VC
   is free, has a credit and the primary port is alive. The fall-back
   requests only once the head's escape wait has passed (see Escape wait
   below).
#. When neither is available the packet waits on the best adaptive port by
   the rule in step 2 and is re-evaluated later.

The choice uses the credit summary registered in the previous cycle. The
specific output VC is picked in the allocate stage from the flags described
under Allocation: the escape or scheduled VC, or for the adaptive class the
lowest-numbered adaptive VC of the class whose free and credit flags are
set.

Escape wait
~~~~~~~~~~~

A fall-back is for good, because a packet that has entered the escape VC
stays there to its destination. Under load that crowds the escape links,
which also carry the ordered requests. ``ESCAPE_WAIT`` (see
:doc:`regs_router`) therefore lets an adaptive head wait a number of cycles
for an adaptive VC before it falls back. The reset value 0 keeps the
fall-back immediate.

Every input VC counts the wait of its front head. The count is 0 in the
cycle after a new head is first routed at the front, and in the cycle in
which a head routed as the second one reaches the front. It grows by one
per cycle and saturates at 255. A head whose current choice is the
fall-back makes no request while its count is below ``ESCAPE_WAIT``. It is
routed again like any waiting head, and it takes an adaptive VC as soon as
the credit summary shows one free with a credit. Routing it again does not
restart its count. Because the fall-back is only delayed, never removed,
deadlock freedom is unchanged. A waiting head makes no request, so its age
counter does not run either.

For example, with both adaptive request VCs at E held by open packets, a
request that arrives on input N in cycle t with set {E} leaves on the
request escape VC at E in cycle t+3 when ``ESCAPE_WAIT`` is 0, and in cycle
t+3+N when it is N. If one adaptive VC at E frees during the wait, the
head leaves on that VC instead.

A write to ``ESCAPE_WAIT`` applies from the cycle after its answer, to the
heads that already wait as well. A head whose count has already reached
the new value falls back at once, and one that has not waits until its
count reaches it.

We suggest about one best-effort credit loop, L + 7 cycles (15 at L = 8),
for a mesh with dead tiles, because a held adaptive VC or a spent credit
mostly frees within one loop. On the 8x8 small mesh at L = 8 (``make
saturation``) a wait of 15 raised the three-dead-tile maps ``dead3`` and
``pair3`` from 59.9 to 63.6 % and from 49.0 to 58.7 % of the fault-free
figure, while ``edge3`` and ``random3_seed1`` did slightly better with 0,
and the fault-free mesh itself saturated lower with 15 (1.893 against
2.077 transactions per cycle). On a fault-free mesh we therefore keep 0.

We also measured larger reservations for the response class with dead
tiles, 2, 2, 8, 6 and 2 flits for VC 0 to 4 of the small build (12
shared), because past the knee the request class fills the shared pool
and the responses are then left with their own reservation a hop. The
table gives ``make saturation MAP=tests/maps/<map>.map ESCAPE_WAIT=15
RESERVE=<values>`` on the 8x8 small mesh, in transactions per cycle.

.. list-table::
   :header-rows: 1

   * - Map
     - ``RESERVE``
     - Fault-free
     - Three dead tiles
     - Ratio
   * - ``dead3``
     - 2,2,2,2,2
     - 1.905
     - 1.305
     - 68.5 %
   * - ``dead3``
     - 2,2,8,6,2
     - 1.797
     - 1.257
     - 69.9 %
   * - ``edge3``
     - 2,2,2,2,2
     - 1.905
     - 1.299
     - 68.2 %
   * - ``edge3``
     - 2,2,8,6,2
     - 1.797
     - 1.279
     - 71.1 %
   * - ``pair3``
     - 2,2,2,2,2
     - 1.905
     - 0.927
     - 48.7 %
   * - ``pair3``
     - 2,2,8,6,2
     - 1.797
     - 1.050
     - 58.4 %
   * - ``random3_seed1``
     - 2,2,2,2,2
     - 1.905
     - 1.265
     - 66.4 %
   * - ``random3_seed1``
     - 2,2,8,6,2
     - 1.797
     - 1.183
     - 65.8 %

The ratio rises on three of the four maps, mostly because the fault-free
mesh saturates about 6 % lower with these values. Of the dead-tile maps
only ``pair3``, the worst one, delivers more, and ``random3_seed1`` drops
slightly at a wait of 15 but reaches 70.4 % (1.309 against 1.860) at a
wait of 0. Because the gain comes mostly from the fault-free figure,
we keep the reset values as the recommendation on every mesh, and
``RESERVE`` stays a knob of ``make saturation``.

Note that each figure rests on the one load step at the knee, which
either holds or jams within its window, so a small shift in timing moves
the ratio by several points. The 63.6 % of ``dead3`` above was measured
with an earlier version of the testbench. The current one gives 66.6 %
(1.257 against 1.887) without ``RESERVE``, and 68.5 % with the reset
values written once more, which only starts the traffic 48 cycles later.
A finer load grid (``+loads=15,18,20,22,...,36,40,50``) with the new
values did not help either, with 68.3 % on ``dead3`` and 49.4 % on
``pair3``.

The table was measured before the NI returned the request escape VC's
credits early and stopped taking AW on a full park buffer. On the RTL
with both changes, at a wait of 15 (0 for ``random3_seed1``), the reset
values give 69.0, 74.7, 48.6 and 67.6 % for ``dead3``, ``edge3``,
``pair3`` and ``random3_seed1`` (fault-free 1.845 and 1.905), and
2, 2, 8, 6 and 2 give 56.9, 67.1, 54.9 and 66.4 % (fault-free 1.869 and
1.875). This confirms the reset values.

The router does not check that the ports of a set lie on a minimal path.
The table builder (see Table building below) puts only such ports into a
set and keeps the primary port inside the turn mask. The primary need not
be in the set, but a set is never empty.

Tables
~~~~~~

The switch holds ten tables, five per bank. Table 0 to 3 is the exception
table of the neighbour on side N, E, S, W, and table 4 is the switch's own
table, used only for injected packets. Each table has ``RectCount`` entries
(32 large, 8 small). An entry is a destination rectangle with inclusive
bounds, a port set and a primary port, all valid at the router that owns the
table, and a valid bit. The entry layout is in :doc:`regs_router`.

A lookup for output ``o`` uses table ``o`` of the bank named by the packet's
epoch bit. The valid entry with the lowest index whose rectangle contains the
destination (``x_lo <= x <= x_hi`` and ``y_lo <= y <= y_hi``) gives the route.
On a miss the route is XY for the neighbour's coordinates: the port set holds
only ``xy_port(neighbour, dst)`` and that port is the primary. The neighbour
of port N is (x, y-1), of E (x+1, y), of S (x, y+1) and of W (x-1, y). For
the own table the miss uses this tile's coordinates. A head leaving on L keeps
its route unchanged.

Example: a tile at (3, 2) sends a head east to (4, 2), destination (6, 5).
With table 1 empty the new route is port set E only, primary E, because (6,
5) is east of (4, 2). If entry 0 of table 1 held x 5 to 7, y 4 to 6, port set
{E, S}, primary S, the route would be that set and primary.

The input stage registers the destination and epoch of the head it
processes. In the allocate stage, when the output is known, the
destination is compared with the ``RectCount`` rectangles of that output's
table and the first match is taken. Tables are flops. Only a bank that is not live can be
written, and a write lands one cycle after its request, in the cycle the
answer is given, so a read that follows the answer sees it.

Table building
~~~~~~~~~~~~~~

Software computes the tables and turn masks of every router from the fault
map. The builder lives in the reference model (``lny_ref_pkg``), and
``make tables MAP=<file>`` runs the same code to write one table file per
router (see :doc:`tap`, Table files).

The escape VCs carry the ordered requests (a write or atomic that
follows another of its AWID to the same tile, see :doc:`ni`) and every
adaptive packet that has fallen back, so the escape routes must stay
close to XY on a faulty mesh. The builder
therefore starts from XY's turn set, which is acyclic, and changes turns
only near faults. Around a dead tile whose four diagonal neighbours are
live, packets pass on a ring through those four corners, clockwise or
counterclockwise. We allow the turn from Y to X at three corners and
forbid the XY turn at the fourth. That closes both rings and still
carries every pair of tiles around the dead one. On a mesh edge the ring
does not exist, and the corners that exist get their turns.

The primary ports for one destination form a sink tree, grown outward
from the destination. A tile joins a neighbour already in the tree when
the turn from the tile into the neighbour's primary port is allowed at
the neighbour, so a destination-only table works whatever port a packet
arrived on. Among equal choices the tile takes its XY port, then the less
loaded link. If the tree stops short, the one turn that lets the nearest
waiting tile join is allowed.

The allowed turns of all routers are then searched for a cycle of the
escape channel-dependency graph (a channel is a directed link). Each
cycle loses one turn, preferring a turn that no detour asked for. On
meshes of up to 64 tiles the builder grows the affected trees again
without each candidate turn and forbids the one that leaves the busiest
escape link least loaded, weighing eight routes on that link like one
added hop of route length. On larger meshes the number of routes through
the turn stands in for this. Trees that used a lost turn are grown again, and the search repeats
until no cycle is left. A router's turn mask holds its own forbidden
turns, and both classes get the same mask.

The search need not settle: a tree may need back a turn that a cycle
lost, and on larger maps the two can take turns for ever. After 400
rounds, or once it has grown 40 trees per live tile, the builder says so and falls back to up*/down* over a
breadth-first order from the centre tile, which serves every connected
map but loads the links near the root far more than XY does.

On meshes of up to 64 tiles a tree grows by cost rather than by hops,
where a link costs more the more routes of other destinations it already
carries, and every tree is grown three times over. The builder also
tries each way of closing the rings (the same corner for every dead tile,
or each tile's corner with the fewest XY routes through it) and both tree
costs, and keeps the tables that fit with the least loaded busiest link.

The adaptive port set of a destination holds the live ports on minimal
paths of the live mesh. A port whose next router's primary port points
straight back is left out, because a packet arriving there on an adaptive
VC could fall back to the escape VC only by a U-turn. The primary port
joins the set only when no minimal port is left. If the escape route
from that router is then longer than its shortest live path, the router
is closed to adaptive packets for that destination, and the ports into it are left out of its neighbours'
sets, which can close further routers in turn.

A packet that has entered the escape VC stays there to its destination,
so every adaptive hop shortens the live distance and every escape hop
follows the tree, and no packet loops. In a fault-free region every port
of a minimal path is kept.

The entries that differ from XY are covered greedily with rectangles,
where dead tiles and cells already won by an earlier entry may be covered
freely. A router whose table needs more than ``RectCount`` rectangles is
named in the run's output with its excess. Its rectangles are then merged
by narrowing port sets one destination at a time: a destination takes
the common part of its set and the set of a neighbouring destination with
the same primary, or its primary alone, whichever saves the most
rectangles for the fewest ports. The output gives the number of ports
taken out. If the table does not fit with primary ports alone, the build
fails. A fault-free mesh comes out as plain XY with
the reset turn mask and four quadrant rectangles per table.

The builder then checks its own result and fails rather than hand out
tables it cannot stand behind. The rectangles must give back every wanted
entry. For every pair of live tiles it walks every path the switch may
take, adaptive hops on each live port of the set but the input and the
escape fall-back on the primary port, with an ordered request starting on
the escape VC. A dead or empty output, a U-turn (also as the escape hop
of an adaptive arrival), a forbidden escape turn, a loop or a delivery
at the wrong tile fails the build. The escape turns that the walks take
must leave the channel-dependency graph acyclic.

Before a commit that changes the map, software checks the escape turns
of the old and new tables together, because old- and new-epoch packets
share the escape VCs during the drain. If their union has a cycle,
software makes a quiet commit: it sets CONTROL.quiet in every NI (see
:doc:`regs_ni`), so no NI injects a new-epoch request until the old bank
is released. For example, going from the fault-free map to one that
routes around a dead tile forbids an XY turn at one corner and allows
turns from Y to X at the others. Old-epoch packets still take the XY
turn, new-epoch packets take the new ones, and together they can close
the ring.

Guard
-----

The guard checks a head when it is processed in the input stage. The first
rule that applies drops the packet:

.. list-table::
   :header-rows: 1

   * - order
     - rule
     - event reason
   * - 1
     - ``bank_released_i[head.epoch]`` is high
     - ``EVENT_RELEASED_BANK``
   * - 2
     - the input is a mesh port and ``primary`` equals it (a U-turn)
     - ``EVENT_TURN_DENIED``
   * - 3
     - the packet arrived on an escape VC from a mesh port, and the turn
       from that input to ``primary`` is set in the turn mask of its class
       and of the bank named by ``head.epoch``
     - ``EVENT_TURN_DENIED``
   * - 4
     - the packet uses only the primary port (escape VC, ordered or
       scheduled) and the primary port is dead
     - ``EVENT_DEAD_OUTPUT``
   * - 5
     - the masked port set is empty
     - ``EVENT_EMPTY_SET``

The turn mask has one bit per (input, output) pair of mesh ports, bit
``4 * input + output``. A set bit forbids the turn on escape-to-escape hops.
Entering the escape VC from an adaptive VC is always legal, and the local
port never takes part in a turn. The reset value 0x0A0A forbids the XY
turns from a Y direction to an X direction: a packet arriving on N or S may
not leave on E or W.

The turn masks are banked like the routing tables. Each class has one mask
in bank 0 and one in bank 1, and a head is checked against the mask of the
bank that its epoch names, at every hop. During the drain after a commit
both banks are in use, so an old-epoch packet keeps making a turn that
only the new map forbids, while a new-epoch packet making it is dropped.
Software writes the shadow bank's masks together with its tables, and a
write to the mask of a live bank is refused like a table write.

Examples with the reset turn mask:

* A request arrives on input N on the request escape VC with primary E. Rule
  3 drops it, and it is answered with an error response.
* The same request arrives on request A0. No rule applies. If the adaptive
  VCs at E are busy it falls back to the escape VC at E.
* A response arrives on input W on the response escape VC with primary S.
  The turn is allowed (X to Y).
* An ordered write arrives with primary W while the W link is down. Rule 4
  drops it.
* Bank 1's request mask is 0x0A4A, which adds the turn E to S, and both
  banks are live. A write arriving on input E on the request escape VC with
  primary S is forwarded if its epoch is 0 and dropped by rule 3 if its
  epoch is 1.

A dropped packet is removed from the buffer flit by flit as each flit
reaches the front of its VC, up to and including the flit that ends it
(tail or poisoned tail). Each removed flit returns its credit like a flit
that left. Dropping the head also raises one event on ``event_o`` of that
input with the reason, the input port, the input VC and the head's
``head_base_t``. When the packet is a request (``kind`` below 8), the whole
head is also passed to the NI on ``guard_error_head_o`` whatever the
reason, and the NI answers it with an error response. A request that meets
a released bank is therefore answered at once, not by the timeout at its
source. Each input has one holding register for that head. A head that
must be passed on while its input's register is still full stays at the
front of its VC until the register empties.

Zero-load drop timing, for a head arriving at an input in cycle t on an
empty VC: the head leaves the buffer in t+1, its credit is presented in t+2,
``event_o`` is valid in t+3, and ``guard_error_valid_o`` rises in t+4 when no
earlier head is waiting. The five holding registers are served round robin
into one output register, which is held until ``guard_error_ready_i``.

Poisoned tails
--------------

A flit with head and tail set that arrives on a best-effort VC while a packet
is open on that VC is a poisoned tail. It ends the open packet like a tail,
is forwarded with both bits still set and with its route untouched, and is
never taken as a new head. The same rule applies at the injection stage.

Allocation
----------

A head that passed the guard requests an output VC and the switch at the
same time (a speculative request). A flit of a packet that already holds an
output VC requests the switch non-speculatively.

Allocation is separable, input first. Each input picks one VC among those
that can move a flit this cycle, then each output picks one input. In both
arbiters non-speculative requests win over speculative ones, and among the
remaining requests those whose age flag is set are served first, round
robin otherwise. A head names one output VC (see Routing), and the output
arbiter that grants the head its output grants it that VC too. Two heads
that name one output VC name one output, so only one of them can win it.
A head that loses keeps no VC and requests again, and a packet of more than
one flit holds its output VC from the grant of its head until the grant of
the flit that ends it. A single-flit packet never holds a VC.

The requests are checked against two flags per output VC, registered in
the cycle before:

* free: no packet holds the VC, and none could have taken it in the cycle
  before, that is no head of a longer packet that its input picked named
  it;
* credit: the VC has a reserved or a shared slot downstream, counting one
  more flit on the VC in the cycle before if its credit flag was set and
  any request named its output, and one more in the shared pool if the
  pool's flag was set and any request named the output.

Both flags are therefore conservative. The credit counts, the shared pool
and the ownership stay exact and take each grant one cycle later, and the
flags of cycle t + 1 are worked out in cycle t from those counts without
the grant of cycle t. A flag can be low for one cycle when the last credit
or the VC itself was contested and not taken, and is exact again in the
cycle after. A head may also take an output VC whose free flag is low when
the packet ahead of it on the same input VC ended on that output VC in the
previous cycle and the head chose the same output. No other input can ask
for that VC in that cycle, so a VC still carries back-to-back packets at
one flit per cycle.

A flit requests an output only when its output VC is free (or held by its
packet) and has a credit, and ``out_ready_i`` of that output was high in the
previous cycle. The output
arbiter then grants only while ``out_ready_i`` is high in the current cycle,
so no flit is granted to an output in a cycle in which it is low, and the
first grant after ``out_ready_i`` rises comes one cycle later. Removing a
dropped flit also takes the input's one departure per cycle and wins the
input arbiter like a non-speculative request.

The round-robin pointers of the switch arbiters move one cycle after a
grant. A requester can therefore win twice in a row before the pointer
passes it.

A head whose chosen output has died since its choice (the dead mask as
registered one cycle earlier) makes no request. It is routed again ahead of
the other waiting heads of its input, and the guard then drops, answers and
logs it as at arrival, or picks another live port of its set. A head that
is granted in the cycle in which its output dies still leaves on it, and a
packet that holds an output VC sends its remaining flits to the output as
after a link-down.

The slot logic can hold an input or an output for a scheduled flit in any
allocate cycle (``sched_in_mask_i`` and ``sched_out_mask_i`` of
``lny_alloc``). A held input gets no switch grant, not even for a dropped
flit, and no best-effort flit is granted to a held output. Both act on the
output arbiters in the current cycle.

The age flag of an input VC is set when its front flit has been waiting for
at least ``AGE_LIMIT`` cycles with a request. The counter saturates at 255,
restarts in the cycle after the flit's grant, and the flag is registered, so
it follows the counter by one cycle.

Ordering
--------

Flits of one packet leave in order on one output VC, and packets on one
input VC that go to one output VC leave in arrival order. Scheduled flits
keep this order across the bypass (see :doc:`slots`). An ordered request
uses only the escape VC on the primary port of each hop, so ordered requests
between two tiles that enter on the same VC and use the same epoch keep their
order end to end. The NI must therefore inject ordered requests on the
request escape VC. Adaptive packets may be delivered in any order.

Reset
-----

Reset empties every buffer and queue, fills every free list, clears every
output VC, sets every output's ``occ`` and ``shared`` to zero, invalidates
every table entry, and loads the register reset values. No flit, credit,
event or error head is presented in the first cycle after reset. An
injected flit presented in the first cycle after reset is accepted.
