Configuration unit
==================

``lny_cfg`` makes the registers of a tile reachable from the local core's
APB4 port and from the TAP. It turns each APB transfer or CFGACC scan into
one access on the register bus, hands that access to the unit that owns
the address, and returns the answer on PREADY, PRDATA and PSLVERR or in
the next CFGACC capture. It also holds the global registers, the error
log, the counters and the interrupt output (see :doc:`regs_global` and
:doc:`regs_count`).

The unit is built from ``lny_cfg_apb`` (the APB front end), ``lny_cfg_tap``
(the TAP on TCK, see :doc:`tap`), ``lny_cfg_tap_core`` (the core side of
the TAP's handshake), ``lny_cfg_bus`` (arbitration, decode, fan-out and
time-out), ``lny_cfg_global`` (the global block), which contains
``lny_cfg_log``, and ``lny_cfg_count`` (the counters).

Ports
-----

All signals except the TAP pins run on ``clk_i`` with the active-low
asynchronous reset ``rst_ni``. Types come from ``lny_pkg``. The type
parameters ``apb_req_t``, ``apb_rsp_t``, ``reg_req_t`` and ``reg_rsp_t``
default to the package types, ``EventCount`` sets the number of event
inputs (at most 16, and by default the tile top's 15), and ``IdVersion``, ``IdPart`` and ``IdManufacturer`` set the
IDCODE (see :doc:`tap`).

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``tile_xy_i``
     - in
     - ``tile_xy_t``
     - coordinates of this tile, read through TILE_XY
   * - ``mesh_max_i``
     - in
     - ``tile_xy_t``
     - largest coordinates of the mesh, read through MESH_MAX
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 subordinate port
   * - ``target_req_o``, ``target_rsp_i``
     - out, in
     - ``reg_req_t [7]``, ``reg_rsp_t [7]``
     - register bus to the units, indexed as in the table below
   * - ``event_i``
     - in
     - ``log_event_t [EventCount]``
     - events for the error log, interrupts and counters
   * - ``flit_valid_i``
     - in
     - ``logic [PortCount]``
     - a flit leaves output port p in this cycle, for the counters
   * - ``flit_vc_i``
     - in
     - ``vc_t [PortCount]``
     - the VC of that flit
   * - ``tck_i``, ``tms_i``, ``tdi_i``
     - in
     - ``logic``
     - TAP clock (50 MHz), mode select and data in
   * - ``trst_ni``
     - in
     - ``logic``
     - active-low asynchronous TAP reset
   * - ``tdo_o``
     - out
     - ``logic``
     - TAP data out, launched on the falling edge of TCK
   * - ``irq_o``
     - out
     - ``logic``
     - interrupt, high while an enabled IRQ_STATUS bit is set

APB transfers
-------------

The byte address PADDR carries the word address in bits 15:2. Bits 1:0
and PPROT are ignored. A transfer starts when the unit sees PSEL and
PENABLE, and PREADY stays low until the owner of the address has
answered. PREADY is then high for one cycle, with PSLVERR set if the
access failed. PRDATA is zero after a write.

A write whose PSTRB is not 0xF ends with PSLVERR and never reaches the
register bus, because every register is written as a whole word. PSTRB
is not looked at on reads.

The front end registers the request and the bus decoder registers each
target's ``valid``, so the path from the APB pins to the units is two
flops deep in both directions. An access to a unit that answers in the
first cycle of ``valid`` sees PREADY rise four cycles after the first
access-phase cycle, and one to the global block five cycles after.

Register bus
------------

The bus carries one access at a time. The decoder drives ``addr``,
``write`` and ``wdata`` to every target and raises ``valid`` for the one
that owns the address. The target keeps its answer for one cycle on
``ready``, with ``rdata`` and ``error``, and ``valid`` falls in the next
cycle. A target can answer in the first cycle of ``valid``.

.. list-table::
   :header-rows: 1

   * - word addresses
     - target
   * - 0x0000 to 0x00FF
     - global block, inside the unit
   * - 0x0100 to 0x01FF
     - link of port p (0 to 3) for 0x0100 + 64 x p to 0x013F + 64 x p
   * - 0x0200 to 0x02FF, 0x1000 to 0x1FFF
     - switch (``RegTargetSwitch``)
   * - 0x0300 to 0x03FF
     - network interface (``RegTargetNi``)
   * - 0x0400 to 0x07FF, 0x2000 to 0x3FFF
     - time unit (``RegTargetTime``)
   * - 0x0800 to 0x0FFF
     - counters, inside the unit

Each unit checks the addresses inside its own block and answers an
unknown one with an error.

Time-out
^^^^^^^^

A target has 64 cycles to answer, counted from the first cycle of
``valid``. An answer in the 64th cycle is taken. Otherwise ``valid``
falls after the 64th cycle, the APB transfer ends with PSLVERR, the
BUS_TIMEOUTS counter is incremented and IRQ_STATUS.BUS_TIMEOUT is set.
A target must drop an access when ``valid`` falls without its answer, and
must not answer it later, because the next access could take that answer.

Error log and interrupts
------------------------

Every unit reports events on its ``log_event_t`` port, and ``event_i``
gathers them. The log registers the events of a cycle together with the
value of a 32-bit cycle counter. In the next cycle it numbers them,
lowest ``event_i`` index first, and in the cycle after that it writes
them into consecutive slots of a ring of 16. An event presented in cycle
n is therefore seen by an access whose first ``valid`` cycle is n + 3 or
later. Events presented in the same cycle are all logged, so none is
dropped. When the ring is full, each new event overwrites the oldest slot
and increments the lost count in LOG_STATUS.

For example, if inputs 2, 5 and 9 report events in one cycle and the
next slot is 14, input 2 takes slot 14, input 5 slot 15 and input 9 slot
0, with consecutive sequence numbers. With 15 entries already in the
ring, the entry count becomes 16 and the lost count grows by two.

The stamp is the counter value in the cycle the event was on
``event_i``. The counter is local to the unit, starts at zero after
reset and wraps. It stands in for the 64-bit time until the time base is
built.

Software reads the log through a window of 64 words, four per slot. For
example, to read the log in order, it reads LOG_STATUS, takes the
newest entry from the slot before the next slot, and walks backwards
for as many entries as LOG_STATUS reports. Each entry carries an 8-bit
sequence number, so an entry overwritten during the walk shows up as a
jump in the sequence.

LOG_CLEAR empties the log at the end of the cycle after the first
``valid`` cycle of its write. If that first cycle is n, events presented
on ``event_i`` in cycle n - 1 or later stay in the log, and earlier ones
are removed. The next slot and the sequence number carry on.

IRQ_STATUS is set by the log and by the bus. A link-down event from mesh
port p sets LINK_DOWN bit p, every logged event sets LOG, and a
time-out sets BUS_TIMEOUT. A bit set in the same cycle as a write that
clears it stays set.

Two masters
-----------

APB and the TAP master the bus through an arbiter ahead of the decoder.
When the bus is idle the arbiter takes the APB request if there is one and
the TAP request otherwise, and the owner keeps the bus until its answer has
been passed back. An access that waits is never dropped, and its time-out
starts only when it owns the bus. The cycles of an APB and a TAP access
meeting are given under Meeting an APB access in :doc:`tap`.

Reset
-----

While ``rst_ni`` is low, PREADY and every target ``valid`` are low and no
transfer is accepted, so nothing in the unit or behind it acts. The TAP
answers WAIT until the reset has reached TCK and been released there (see
:doc:`tap`). A
transfer that is in progress when reset is asserted is lost, and the APB
manager must start it again. A transfer can start in the first cycle
after reset. The global registers and the log return to their reset
values.

Verification
------------

The testbench ``dv/tb/cfg_apb`` drives the unit with an APB manager and
places a target model on each of the seven register-bus ports. The
models answer after a random latency of zero to 62 cycles and answer
with an error or not at all on fixed address patterns. A reference model
in the testbench predicts every answer, the target that sees each access
and the log and interrupt state. The runs cover reads and writes across
the map and its block boundaries, partial strobes, unmapped addresses,
the decode of the counters block, time-outs at 63 and 64 cycles of latency, log fill,
wrap and clear, interrupt enables and clears (including a set meeting a
clear in one cycle), reset during accesses and during an attempted
transfer, and an access in the first cycle after reset. The testbench has
the tile top's 15 event inputs. Directed steps put an event on every input
in one cycle and then in two cycles running, so the ring overflows within
one cycle's events, clear the log while every input reports an event in
every cycle, and run the lost count into saturation.

The testbench ``dv/tb/cfg_count`` drives ``lny_cfg_count`` alone with
random flits and events on every input and random reads and clears, and
checks every answer against a model of :doc:`regs_count`. Two of its runs
use 6-bit counters, so that wrap and saturation are reached. The testbench
``dv/tb/tap`` chains four configuration units and checks the TAP, CFGACC,
the handshake and the meeting with APB against a reference model written
from :doc:`tap`. The bring-up path with OpenOCD is checked by
``dv/tb/tap_mesh`` (see :doc:`tap`).
