Integrating the tile
====================

Every compute tile of the accelerator holds one ``lny_router``. The tile
feeds it its core clock and reset, connects the core's AXI4, APB and
scheduled ports, and wires the four mesh links to the neighbours. Each
link direction is a bundle of wires with a forwarded clock beside it, and
the receiving tile's PHY adds a 6-bit code for the phase of that clock.
Everything else, from link training to the time base, runs inside the
tile once software has written a few registers. The ports are listed in
:doc:`interface`, and ``lny_mesh`` shows the neighbour wiring that a
chip needs.

Clocks
------

.. list-table::
   :header-rows: 1

   * - clock
     - frequency
     - relation to ``clk_i``
   * - ``clk_i``
     - 384 MHz (2,604 ps)
     - the tile's core clock
   * - ``link_tx_clk_o[p]``
     - 384 MHz
     - ``clk_i`` itself, leaving beside the outbound wires of port ``p``
   * - ``link_rx_clk_i[p]``
     - 384 MHz
     - the neighbour's core clock, forwarded with the inbound wires.
       Same frequency, any phase.
   * - ``tck_i``
     - 50 MHz
     - asynchronous

Every tile runs its own clock, but all of them must come from one
reference, so the links are mesochronous. The phase between two tiles is
unknown and may wander slowly. The crossing follows the PHY's code, and
when the phase has moved more than half a cycle from its value at
training, the link starts a keep retrain and stays up (see :doc:`link`,
Drift). The drift analysis assumes the phase moves by less than one code
step (1/64 cycle) a cycle. The design assumes one frequency throughout.
Tiles on separate references would drift without end, retrain at every
half cycle of drift, and their time counters would part.

There are two crossings in the tile and no others. The inbound half of
each link crosses in ``lny_meso``, a four-entry FIFO written on the
falling edge of ``link_rx_clk_i[p]`` and read on the rising edge of
``clk_i`` at a read point placed from the phase code (see :doc:`link`,
Read point). The TAP reaches the register bus through a toggle handshake
built from ``lny_sync`` (see :doc:`tap`). The SDC's treatment of both is
given under `Port budgets`_.

Resets
------

``rst_ni`` is the tile's active-low core reset. It may be asserted at any
time, without a clock. Inside, ``lny_rst_sync`` releases it to the units
at the second rising edge of ``clk_i`` after ``rst_ni`` rises, so the
units' "first cycle after reset" in the other chapters is counted from
there. Every unit's control state is cleared asynchronously by this
reset. Nothing is reset synchronously. Storage that holds data only is
not reset: the RAMs behind ``lny_ram``, the crossing FIFO entries, the
pad delay line and some data registers. In RTL simulation this does not
show, but the gate-level run from X found control state that loads X
from such storage after reset (see :doc:`timing`, Gate-level run).

The core reset reaches two other clock domains, each through its own
``lny_rst_sync``.

.. list-table::
   :header-rows: 1

   * - domain
     - reset source
     - released at
   * - crossing write side of each link
     - core reset
     - the second falling edge of ``link_rx_clk_i[p]`` after the core
       release. A link does not start training until then, so a link
       whose neighbour's clock is stopped stays down.
   * - TCK side of the CFGACC handshake
     - core reset
     - the second rising edge of ``tck_i`` after the core release. The
       TAP answers WAIT until the fourth or fifth TCK edge (see
       :doc:`tap`), so TCK must run for the TAP to leave a core reset.
   * - TAP controller and instruction register
     - ``trst_ni`` (asynchronous), or five TCK cycles with TMS high
     - immediately. TRST_N clears nothing in the core domain and never
       makes a request edge.

While the logic behind a port is in reset, the port accepts no transfer.
The NI keeps its AXI readies low for one more cycle after its reset, and
it takes no AR or AW until its time is valid (see :doc:`ni`, Packet
lifetime).

Reset order
~~~~~~~~~~~

Tiles can leave reset in any order. A link trains when both ends are out
of reset, and a side whose neighbour is still in reset restarts training
every 1,024 cycles without an event. A dead tile is simply held in reset,
and its neighbours then never bring that link up. TRST_N needs no order
with ``rst_ni``.

We assume that the PHY's phase codes are valid and every forwarded clock
runs before ``rst_ni`` is released, because the first training starts
right after reset and places the read point from the code it sees then.
The RTL has no input that says the code is valid. If the codes settle
later, software can retrain each link by writing 0x3 to its CONTROL once
they are valid.

Core reset under traffic
~~~~~~~~~~~~~~~~~~~~~~~~

A reset of one tile's core domain while the mesh carries traffic is
supported, and the tile rejoins without a mesh-wide step. The sequence
is:

#. The tile's links go down. Each neighbour raises LINK_DOWN (and
   ``irq_o`` if enabled) and sets the mask bit of its link to the tile.
   A masked port counts as dead, so packets toward the tile are dropped
   at the neighbour, and requests among them are answered with an error.
   A packet cut by the link-down is closed with a poisoned tail (see
   :doc:`link`, Link-down).
#. After the release the links train again. The neighbours send syncs,
   and the tile takes its time from the first one (see :doc:`time`,
   Reset). Its epoch is 0, its tables are empty and its own mask bits are
   clear.
#. Software brings the tile up again with the rejoin rows of the table in
   `Bring-up`_.
#. Once the drain interval has passed since the tile's bring-up ended,
   software clears the neighbours' mask bits toward the tile. Only then
   may the tile's core send, because answers to its requests are dropped
   at the masked neighbours until then.

Transactions of the reset tile are forgotten. Requests to, from or
through it can end with SLVERR, and a write or atomic ended that way may
still have been performed. Scheduled flows through the tile lose flits
until the masks are cleared, and flows that share an input with them may
arrive late (see :doc:`slots`, Reset). The mesh test for this case holds
``rst_ni`` low for 40 cycles (see :doc:`testplan`, Resets).

Link PHY and wire flight
------------------------

Each inbound link needs a phase code on ``link_phase_i[p]``:

   code = floor(64 x d / T)

where d is the time from a rising edge of ``clk_i`` to the next rising
edge of ``link_rx_clk_i[p]``, both taken at the tile's ports, and T is
the period. The code must be synchronous to ``clk_i`` and meet the core
input budget below. It may dither, because the drift monitor unwraps
steps of less than half a cycle between cycles, but it must never show a
value that is not a true measurement, because training places the read
point from the code of a single cycle. Every PHY must use this
definition, including the rounding down. The read point, the flight
measurement and the clock offset are all computed from it (see
:doc:`link`, Flight and clock offset), and a code that is biased at one
end moves the read point by the same amount.

The documents do not say where the PHY measures the two clocks. Training
places the read point from the code, so any difference in insertion
delay between the forwarded clock's tree (to the crossing FIFO) and the
core clock's tree (to the read registers) changes the real read distance
without showing in the code. The SDC's crossing bound ignores clock
latency, so layout must keep that difference small.

Flight
~~~~~~

The one-way flight f is the time from the sender's launch to the
receiver's port. The data and the forwarded clock of one direction travel
together, and the data may lag the clock by at most 130.2 ps on the way
(see `Port budgets`_).
Training measures the sum of both directions' flights and shows it as 2f
in ROUND_TRIP (see :doc:`regs_link`).

.. list-table::
   :header-rows: 1

   * - quantity
     - rule
   * - one-way flight
     - below 0.39 cycle (1.0 ns), every L from 4 to 16 trains at every
       phase. A longer flight raises the smallest L that trains, and a
       link with no room for L fails training with reason 2.
   * - round trip R
     - at most 28 cycles, or training fails with reason 3
   * - difference between the two directions' flights
     - as small as the wiring allows. The method cannot see it, and half
       of it adds to the clock offset error of every hop.

The time base assumes symmetric flights. A router h hops from the root
has a phase error below h (T/128 + a/2), where a is the difference
between the flights of the two directions of each link on its path (see
:doc:`time`, Error bound). Software places the cut in a gap between tile
phases, and every pair of counters agrees within one cycle when that gap
is at least twice the error. For an 8x8 mesh with the root at the centre
(at most 8 hops), :doc:`time` gives these figures:

.. list-table::
   :header-rows: 1

   * - flights
     - phase error
     - gap needed around the cut
   * - equal
     - below 163 ps (1/16 cycle)
     - 326 ps (1/8 cycle)
   * - 20 ps apart, as in the mesh tests
     - below 243 ps
     - 486 ps (0.187 cycle)

So the integrator must build the two directions of every link alike:
equal wire length and buffering for data and forwarded clock both ways.
No figure for a has been set as a requirement. The 20 ps is what the
tests use (``+flight_skew=20``). Note that with many tiles the phases
leave only narrow gaps. With 64 phases spread evenly the widest gap is
41 ps, and then the bound promises nothing (see :doc:`time`). The bound
also grows with the hop count. With a centre root on a 128 by 128 mesh a
router can be 128 hops away, and its error bound reaches one cycle even
with equal flights. This follows from the formula and was not measured.

Bring-up
--------

After reset the tile needs no register write to train its links, and it
routes by bank 0 of its tables until the first commit. Software (over
APB, or over the TAP with the same addresses) then brings the mesh up in
the order of the table. Addresses are word addresses, and the APB byte
address is four times the word address. A link register sits at
0x0100 + 64 x port + offset, so STATUS of the east link (port 1) is
0x0143.

The cores must not send until the last step. The NI already accepts
requests once the time is valid, and a request sent before the tables
are written would miss them and be routed by XY.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - step
     - register (word address)
     - value or rule
   * - reset release
     - none
     - Release ``rst_ni`` of every live tile and hold dead tiles in
       reset. Links train with CONTROL.enable at 1 and LATENCY at 8.
   * - link latency, if not 8
     - LATENCY (link + 0x01), then CONTROL (link + 0x00)
     - L from 4 to 16 on both ends of every live link, then 0x3 to
       CONTROL (enable kept, retrain). Writing 0x2 would clear the enable
       and take the link down.
   * - CRC error limit, optional
     - CRC_LIMIT (link + 0x14)
     - below RETRY_LIMIT (8), for example 4, so a stuck wire is remapped
       by a keep retrain (see :doc:`link`, Training)
   * - link training
     - STATUS (link + 0x03)
     - Poll until bit 0 (up) is 1 and bit 1 (training) is 0 on every
       link to a live neighbour. The mesh tests allow 40,000 cycles.
   * - time sync
     - ROOT (0x0400), STATUS (0x0407)
     - Write 1 to ROOT of the router nearest the mesh centre, then poll
       bit 0 of STATUS on every router until the time is valid.
   * - cut placement
     - PHASE (0x0408), CUT (0x0401), COMMAND (0x0406)
     - Read PHASE everywhere, write CUT of the root with the middle of
       the widest gap between the phases, taken around the circle of 256
       and mapped to 1 to 256, then write 0x1 (flood) to COMMAND of the
       root. The example is in :doc:`regs_time`.
   * - dead ports
     - DEAD_MASK (0x020A)
     - bits 3:0 (N, E, S, W) set for every port to a dead tile or over a
       dead link
   * - routing tables and turn masks
     - tables at 0x1000, TURN_MASK_REQ (0x0208), TURN_MASK_RSP (0x0209)
     - Bank 0 entries and bank 0 turn masks as the table builder gives
       them for the fault map (``make tables``). No bank is live before
       the first commit, so these writes are accepted. Entry layout in
       :doc:`regs_router`.
   * - scheduled class, if used
     - RESERVE (0x0200 + v), INJECT_SHARED (0x0302), slot tables at
       0x2000, SLOT_LENGTH (0x0600 + o)
     - RESERVE of the scheduled VC from the schedule's peak, with
       INJECT_SHARED equal to the buffer minus every reservation. Then
       bank 0 slot tables, and SLOT_LENGTH, whose write starts the
       counters (see :doc:`slots`).
   * - drain interval
     - TIMEOUT (0x0300), DRAIN (0x040D), SETTLE (0x0301)
     - TIMEOUT first, the same on every NI and above 64. Then DRAIN at
       least TIMEOUT, because the time unit refuses a smaller value.
       SETTLE at least the time a destination takes to perform its queued
       requests. A TIMEOUT of 0 turns off the packet-lifetime checks and
       should not be used where a tile may be reset.
   * - incarnation
     - EPOCH (0x0409), rejoin only
     - There is no incarnation register. Request heads carry a 32-bit
       stamp from the time base instead, which tells a late answer from
       before a reset from a new one (see :doc:`ni`, Packet lifetime).
       A rejoining tile gets EPOCH set to the mesh's epoch, read from bit
       4 of a neighbour's STATUS (0x0407), before any arm.
   * - interrupts, optional
     - IRQ_ENABLE (0x0005)
     - bits 3:0 for LINK_DOWN of each mesh port
   * - check
     - PORT_STATUS (0x020C)
     - bits 3:0 equal the expected dead mask, bits 5:4 are 0
   * - masks cleared
     - STATUS (link + 0x03), CONTROL (link + 0x00), IRQ_STATUS (0x0004)
     - For every link whose bit 3 (mask) is set, wait DRAIN cycles, then
       write 0x5 to CONTROL (enable kept, mask cleared) and 1 to its
       IRQ_STATUS bit. The wait starts at the LINK_DOWN, or at the end of
       the neighbour's bring-up if the neighbour was reset (see
       :doc:`link`, Link-down). After a reset elsewhere this is the
       neighbours' step.
   * - traffic
     - HOLD (0x0304)
     - The cores may send once HOLD bit 5 is clear, one TIMEOUT after the
       tile's time became valid (see :doc:`ni`, Packet lifetime). At the
       first bring-up of the whole mesh no request of an earlier
       incarnation is in flight, so software may write TIMEOUT 65 until
       bit 5 clears on every NI and then the mesh's TIMEOUT, as the mesh
       testbench does. A tile that rejoins after its own reset keeps the
       whole wait.

A tile that rejoins after its own reset repeats on itself every row from
link latency to the check except time sync and cut placement. Its
LATENCY is back at 8, so a mesh that runs another L must retrain the
tile's links after writing it. It writes both banks' tables and turn
masks (bank 1 at 0x020E and 0x020F), since neither bank is live before
its next arm. It takes its time from its neighbours and writes no ROOT,
unless it was the root. A rejoining root writes CUT with the mesh's
value and then ROOT (see :doc:`time`, Reset). New tables later go in by
a commit, which :doc:`regs_time` describes (Committing new tables).

The OpenOCD procs of :doc:`tap` load tables and commit over the TAP. At a
real TCK of 50 MHz the OpenOCD run takes far longer than in simulation, so
software reads TIME_LO and TIME_HI first and commits at a T well ahead of
it.

Register-file macros
--------------------

Every RAM in the tile sits behind the 1R1W wrapper ``lny_ram``. Up to
4,096 bits it is a flop
array. Above that it is tiled from the platform's register-file macros,
and the kind with the smallest total cell area is chosen per instance
from ``fakeregfile_64x64``, ``fakeregfile_128x64`` and
``fakeregfile_32x46``. In the large build this makes macros of the input
buffers, the link replay buffers, the NI's write buffers and the reorder
buffer. ``lny_ram`` is the only RTL that names a macro, so a chip with
other register files changes that one wrapper. Both clocks of a macro
take ``clk_i``, each row of tiles gets its own write and read enables, and
the write mask is tied to all ones.

``lny_ram`` relies on three behaviours of the macros that their Liberty
files do not state.

.. list-table::
   :header-rows: 1

   * - behaviour assumed
     - why it matters
   * - the read data holds its value until the next read of that macro
     - Only the row of tiles being read is enabled, and the output mux
       keeps that row selected from a register until the next read, so
       its macros must hold their data that long. The flop version holds
       its read register the same way.
   * - the write mask is active high, and a bit is written where its
       mask bit is 1
     - The mask is tied to ones. With an active-low mask no macro would
       ever be written.
   * - a read and a write of one address in the same cycle return the old
       data
     - The flop version does, and ``lny_ram`` promises it to its
       callers.

The simulation models in ``dv/macros`` behave this way, so every
simulation assumes the same. The equivalence runs treat the macros as
black boxes compared at their pins, so nothing checks these behaviours
against the real macros. They must be confirmed from the macro's own
datasheet, or the wrapper changed to match it.

Two more points concern the layout. The macros' Liberty has one
corner, so setup at the slow corner and hold at the fast corner time
them alike. The GDS merge is set to accept these cells without layout
(``GDS_ALLOW_EMPTY`` in ``syn/config.mk``), so a chip must replace them
with real register files of its own PDK.

Port budgets
------------

``syn/constraints.sdc`` gives each data port an external share of the
period, 30 % for the maximum and 5 % for the minimum delay, except the
link outputs. The table gives the values for the tile top
(``lny_router``). How the half cycle of a link is split between the
sender, the wires and the receiver is set out in :doc:`timing` (Link
budget).

.. list-table::
   :header-rows: 1
   :widths: 28 22 12 12 26

   * - ports
     - reference
     - max (ps)
     - min (ps)
     - left inside for setup
   * - ``clk_i``
     - clock ``core_clk``, 2,604 ps
     -
     -
     -
   * - ``link_rx_clk_i[p]``
     - clock ``rx_clk_p``, 2,604 ps
     -
     -
     -
   * - ``link_tx_clk_o[p]``
     - generated from ``clk_i``, divide by 1
     -
     -
     -
   * - ``tck_i``
     - clock ``tck``, 20,000 ps
     -
     -
     -
   * - ``link_rx_i[p]``
     - rising edge of ``rx_clk_p``
     - 781.2
     - 130.2
     - 520.8 ps to the crossing FIFO, which writes on the falling edge
   * - ``link_tx_o[p]``
     - falling edge of ``tx_clk_p``
     - 651.0
     - 65.1
     - 651.0 ps from the rising edge
   * - ``tms_i``, ``tdi_i``, ``trst_ni``, ``tdo_o``
     - rising edge of ``tck``
     - 6,000
     - 1,000
     - 14,000 ps for the inputs, 4,000 ps for ``tdo_o``, which changes
       on the falling edge
   * - every other input and output, including ``link_phase_i``
     - rising edge of ``core_clk``
     - 781.2
     - 130.2
     - 1,822.8 ps
   * - ``rst_ni``, ``tile_xy_i``, ``mesh_max_i``
     - as above, but not timed
     -
     -
     - see below

The forwarded clock outputs carry a clock and have no delays. Both link
checks capture on a falling edge, which leaves hold half a cycle of
room, so the minimum delays of the link ports constrain nothing.

The integrator's part of the link budget is the wiring between two tiles.
At the receiver's pins the data wires of one direction may lag their
forwarded clock by at most 130.2 ps more than they did at the sender's
pins. They may lead it by almost half a cycle, because the capture is on
the falling edge. The flight itself is free up to the limit under
`Flight`_.

Crossings and exceptions
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - from
     - to
     - constraint
     - reason given
   * - ``rx_clk_p`` (crossing FIFO entries, running flag)
     - ``core_clk``
     - at most 1,100 ps, clock latency ignored, hold not timed
     - The read point keeps every read more than 37/64 cycle (1,505 ps)
       after its write up to the drift retrain, and the same distance
       gives hold (see :doc:`link`, Drift).
   * - ``core_clk`` (write-side reset)
     - ``rx_clk_p``
     - at most 1,100 ps, clock latency ignored, hold not timed
     - the reset passes a two-flop synchronizer
   * - ``rx_clk_p`` (write pointer)
     - ``sample_rise_q``, ``sample_fall_q``
     - at most 550 ps, clock latency ignored, hold not timed
     - Each sample is used only when the phase code puts the write at
       least a quarter cycle (651 ps) from the sampling edge, less the
       drift of 1.5 cycles.
   * - ``core_clk`` and ``tck``
     - each other
     - at most 2,604 ps, clock latency ignored, hold not timed
     - The CFGACC fields are held on TCK from the request toggle to the
       acknowledge, and the core reads them at least two core cycles
       after its synchronizer first sees the request. The bound keeps
       them and the synchronizer inputs inside that time.
   * - ``rst_ni``
     - the tile's reset synchronizer
     - not timed
     - It may rise at any time, and ``lny_rst_sync`` retimes its release.
   * - ``rst_ni`` of a unit laid out alone
     - ``rx_clk_p``
     - not timed
     - It clears only the write side's reset synchronizer, which retimes
       its release.
   * - ``tile_xy_i``, ``mesh_max_i``
     - anywhere
     - not timed
     - straps, constant for a tile

These are the only exceptions. Inside a unit laid out alone, ``rst_ni``
is the synchronized reset and stays timed to the core clock. The SDC
sets no clock uncertainty, input transition, driving cell or output
load. A chip flow adds its own.

The crossing bound ignores clock latency, so the difference between the
insertion delays of the forwarded clock's tree and the core clock's tree
counts against the 405 ps that the bound leaves below 1,505 ps. A core
tree that is later than the forwarded clock's tree adds room. The small
router has been routed whole, and with both trees propagated its worst
crossing read ends 858.0 ps before the read at the slow corner, and its
write-pointer samples settle 640.3 ps before their least distance of
14.5 code steps (see :doc:`timing`, Layouts after release 1.0). The
large router has been laid out only unit by unit. Its early flit's read
spans the link and the switch, and the two parts keep 434.7 ps between
them at the slow corner before the wire that joins them, although the
switch's part alone runs past its share of the 1,100 ps bound.

Open points
-----------

* No limit on the flight difference between a link's two directions is
  set. The mesh tests use 20 ps.
* The point where the PHY measures the clocks, and the insertion delay
  difference it allows between the forwarded and core clock trees, are
  not specified.
* The macro behaviours above are assumed, not taken from a datasheet.
* The time base's bound has been worked out only for 8x8. On larger
  meshes it grows with the hop count, and no run has measured it there.
