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
   * - ``time_i``
     - in
     - ``logic [31:0]``
     - low bits of the tile's time, for the error log's stamps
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
     - a flit is sent on link p for the first time (``tx_sent_o`` of
       ``lny_link``) or ejected at the local port in this cycle, for the
       counters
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
low 32 bits of the tile's time (``time_i``, from ``lny_time``). In the
next cycle it compares each event with the event logged just before it,
which is the valid event on the next lower ``event_i`` index in the same
cycle or, for the lowest, the last event of an earlier cycle. An event
with the same reason and port is a repeat and is counted in place, in the
repeat count of that entry. The other events are numbered, lowest
``event_i`` index first, and in the cycle after that they are written
into consecutive slots of a ring of 16. An event presented in cycle n is
therefore seen by an access whose first ``valid`` cycle is n + 3 or
later. Events presented in the same cycle are all logged, as new entries
or as repeats, so none is dropped. When the ring is full, each new entry
overwrites the oldest slot and increments the lost count in LOG_STATUS.

For example, if inputs 2, 5 and 9 report events of different kinds in
one cycle and the next slot is 14, input 2 takes slot 14, input 5 slot 15
and input 9 slot 0, with consecutive sequence numbers. With 15 entries
already in the ring, the entry count becomes 16 and the lost count grows
by two. If input 5 reported the same reason and port as input 2, it
would add one to the repeat count of slot 14 instead, and input 9 would
take slot 15.

A flood of one kind on one port, such as a stream of demotions on one
output, therefore keeps one entry whose repeat count grows, and the
entries before it stay in the ring. The repeat count stops at 127. An
event of another kind or port in between starts a new entry, and the
next event of the flood starts another after it.

The stamp is the time of the first event of the entry, the low 32 bits of
``time_o`` of ``lny_time`` in the cycle the event was on ``event_i``.
Because every router's time agrees within one cycle once the time base
is set, stamps of different routers can be ordered, with the usual care
at the 32-bit wrap (every 11.2 s at 384 MHz). Before the time is valid
the stamp counts from reset, and a load of the time moves it.

Software reads the log through a window of 64 words, four per slot. For
example, to read the log in order, it reads LOG_STATUS, takes the
newest entry from the slot before the next slot, and walks backwards
for as many entries as LOG_STATUS reports. Each entry carries an 8-bit
sequence number, so an entry overwritten during the walk shows up as a
jump in the sequence.

LOG_CLEAR empties the log at the end of the cycle after the first
``valid`` cycle of its write. If that first cycle is n, events presented
on ``event_i`` in cycle n - 1 or later stay in the log, and earlier ones
are removed. The next slot and the sequence number carry on. An event of
cycle n - 1 that repeats the newest entry removed takes that entry's slot
and sequence number back as a new entry, with its own stamp, and the
repeats after it count there.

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
