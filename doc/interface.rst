Interface specification
=======================

Linyi-NoC is delivered as two tops. ``lny_router`` is the tile top that
goes into every compute tile, and ``lny_mesh`` places ``ROWS`` by ``COLS``
routers and joins neighbours wire for wire. Both builds (large and small)
come from the configuration struct ``lny_pkg::CFG``. The small build is
selected at compile time with the define ``LNY_BUILD_SMALL`` (see
``rtl/lny_small.f``). How a chip places the tile and brings a mesh up is
described in :doc:`integration`.

All widths below are given for the large build, with the small build in
parentheses where it differs.

Tile top ``lny_router``
-----------------------

Type parameters: ``axi_req_t``, ``axi_rsp_t``, ``apb_req_t``,
``apb_rsp_t``, ``reg_req_t`` and ``reg_rsp_t``, defaulting to the
``lny_pkg`` types.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - port
     - dir
     - width or type
     - meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset of the core domain, released
       synchronously inside
   * - ``tile_xy_i``
     - in
     - ``tile_xy_t`` (2 x 7, small 2 x 5)
     - coordinates of this tile, static
   * - ``mesh_max_i``
     - in
     - ``tile_xy_t``
     - coordinates of the south-east tile of the mesh, static. A mesh
       port that leads off the mesh is absent.
   * - ``link_tx_o[p]``
     - out
     - 4 x 298 (166)
     - wires of the outbound link on mesh port ``p`` (N=0, E=1, S=2,
       W=3), launched on ``clk_i``
   * - ``link_tx_clk_o[p]``
     - out
     - 4 x 1
     - forwarded clock of the outbound link
   * - ``link_rx_i[p]``
     - in
     - 4 x 298 (166)
     - wires of the inbound link
   * - ``link_rx_clk_i[p]``
     - in
     - 4 x 1
     - forwarded clock of the inbound link
   * - ``link_phase_i[p]``
     - in
     - 4 x 6
     - PHY code of the inbound forwarded clock's phase against
       ``clk_i``, in 1/64 cycle
   * - ``core_req_i``, ``core_rsp_o``
     - in, out
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 subordinate port from the tile core (see :doc:`ni`)
   * - ``mem_req_o``, ``mem_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager port into tile SRAM (see :doc:`ni`)
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 register port of the local core (see :doc:`cfg`)
   * - ``tck_i``, ``tms_i``, ``tdi_i``, ``trst_ni``, ``tdo_o``
     - in, out
     - 1 each
     - IEEE 1149.1 test access port, TCK at 50 MHz
   * - ``irq_o``
     - out
     - 1
     - level interrupt to the local core
   * - ``sched_tx_valid_i``, ``sched_tx_i``
     - in
     - 1, ``sched_tx_t``
     - a scheduled flit from the tile core: launch time ``launch_time``
       (64 bits), destination ``dst`` and ``payload`` (215 bits, small
       95). It enters the local input in the cycle in which the time
       equals ``launch_time`` (see :doc:`slots`).
   * - ``sched_tx_ready_o``
     - out
     - 1
     - the NI takes the flit in a cycle in which valid and ready are
       both high. Low in reset and in the first cycle after it.
   * - ``sched_rx_valid_o``, ``sched_rx_o``
     - out
     - 1, ``sched_rx_t``
     - a scheduled flit delivered to the tile core: ``late`` (it was
       demoted or injected late on its way), ``epoch``, source ``src``
       and ``payload``. Held until taken.
   * - ``sched_rx_ready_i``
     - in
     - 1
     - the core takes the flit in a cycle in which valid and ready are
       both high

The AXI4 channels carry the fields of ``lny_pkg::axi_req_t`` and
``axi_rsp_t``: 8-bit IDs, 40-bit addresses, 256-bit (128-bit) data, and a
2-bit AWUSER holding the atomic opcode. Signals that AXI4 defines and
these structs leave out (AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, WUSER,
RUSER, BUSER, ARUSER) are not used.

Mesh top ``lny_mesh``
---------------------

Parameters: ``ROWS`` and ``COLS`` (1 to 128 each) and the same type
parameters as ``lny_router``. Tile ``t`` sits at row ``t / COLS`` and
column ``t % COLS``, with x equal to the column and y equal to the row.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - port
     - dir
     - width or type
     - meaning
   * - ``clk_i[t]``, ``rst_ni[t]``
     - in
     - ``TILES`` x 1
     - core clock and reset of each tile
   * - ``link_phase_i[t][p]``
     - in
     - ``TILES`` x 4 x 6
     - PHY phase code of each inbound link
   * - ``core_req_i[t]``, ``core_rsp_o[t]``
     - in, out
     - ``TILES`` x struct
     - AXI4 subordinate port of each tile
   * - ``mem_req_o[t]``, ``mem_rsp_i[t]``
     - out, in
     - ``TILES`` x struct
     - AXI4 manager port of each tile
   * - ``apb_req_i[t]``, ``apb_rsp_o[t]``
     - in, out
     - ``TILES`` x struct
     - APB4 port of each tile
   * - ``tck_i[r]``, ``tms_i[r]``, ``tdi_i[r]``, ``trst_ni[r]``, ``tdo_o[r]``
     - in, out
     - ``ROWS`` x 1
     - one TAP chain per row, TDI entering the west tile and TDO leaving
       the east tile
   * - ``irq_o[t]``
     - out
     - ``TILES`` x 1
     - interrupt of each tile
   * - ``sched_tx_valid_i[t]``, ``sched_tx_i[t]``, ``sched_tx_ready_o[t]``
     - in, in, out
     - ``TILES`` x (1, ``sched_tx_t``, 1)
     - scheduled injection port of each tile
   * - ``sched_rx_valid_o[t]``, ``sched_rx_o[t]``, ``sched_rx_ready_i[t]``
     - out, out, in
     - ``TILES`` x (1, ``sched_rx_t``, 1)
     - scheduled delivery port of each tile

Edge ports of the mesh are absent. Their inbound wires and clock are tied
low, and the router never trains them.

Register map
------------

Every register is 32 bits wide and sits at a word address (14 bits). On
APB the byte address is four times the word address. The map is split
into blocks, each decoded by the unit that owns it.

.. list-table::
   :header-rows: 1

   * - word addresses
     - block
     - specified in
   * - 0x0000 to 0x00FF
     - global registers and error log
     - :doc:`regs_global`
   * - 0x0100 to 0x01FF
     - links, 64 words per mesh port starting at 0x0100 + 64 x port
     - :doc:`regs_link`
   * - 0x0200 to 0x02FF
     - switch (reservations, turn masks, dead-neighbour mask, age, escape
       wait)
     - :doc:`regs_router`
   * - 0x0300 to 0x03FF
     - network interface
     - :doc:`regs_ni`
   * - 0x0400 to 0x05FF
     - time base, sync and commit
     - :doc:`regs_time`
   * - 0x0600 to 0x07FF
     - slot control: lengths and offsets per bank and output, counter
       status, reservation check, scheduled-flit counts
     - :doc:`regs_slot`
   * - 0x0800 to 0x0FFF
     - counters of flits, link events, drops, timeouts and demotions
     - :doc:`regs_count`
   * - 0x1000 to 0x1FFF
     - routing tables, both banks
     - :doc:`regs_router`
   * - 0x2000 to 0x3FFF
     - slot tables, both banks
     - :doc:`regs_slot`

An access to an address that no register decodes, a write to read-only
state, or a write to a table bank that is live or armed ends with an
error (PSLVERR on APB). Such a write has no effect. The time base is
specified in :doc:`time`.

Requests that meet
------------------

Wherever two requests can reach one address or resource, the outcome is
fixed as follows, or stated to be free.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two AXI writes from one core with the same AWID to one tile
     - performed at the destination in issue order. The NI sends the
       later write ordered behind the earlier one, or holds it until the
       earlier one has completed (see Ordering in :doc:`ni`). A write
       whose earlier one timed out is performed after it or the earlier
       one is never performed. An atomic keeps this order with the
       earlier writes of its pair. Later writes of the pair to other
       beats may be performed before it, and later requests to its beat
       wait for it.
   * - two AXI writes from one core with different IDs, or from two cores,
       or one AWID's writes to different tiles, to one address
     - order is free. The last one performed at the destination wins.
   * - an AXI read and an AXI write from one core to one address
     - order is free unless the core waits for the write's B before
       issuing the read
   * - a network atomic and network writes to its word
     - the atomic's read starts only after every earlier network write
       received by that tile has its B, and later network requests to
       the word wait until the atomic's write completes (see :doc:`ni`)
   * - a network atomic and the local core's own access to the word
     - not atomic. The local core reaches SRAM without the network
       interface.
   * - APB and TAP accesses to one register in the same cycle
     - both are performed, the APB access first and the TAP access in the
       next bus slot. After two writes the register holds the TAP's value,
       and a read sees every write performed before it.
   * - APB and TAP accesses to one register on adjacent cycles
     - performed in the order in which they reach the register-bus
       arbiter, the later one waiting for the earlier one's answer. The
       cycles are given under Meeting an APB access in :doc:`tap`.
   * - events from several units in one cycle
     - all are entered in the error log, lowest ``event_i`` index first, in
       consecutive slots. Entries they overwrite are counted as lost (see
       :doc:`cfg`).
   * - a LOG_CLEAR write and events near it
     - events presented in the cycle before the write's first ``valid``
       cycle, or later, stay in the log (see :doc:`cfg`)
   * - a table write and a packet using the same bank
     - cannot happen. A write to a live bank is refused.
   * - a table write in the cycle of a commit, or in the cycle before or
       after it
     - refused, because both banks refuse writes from the arm until the
       old bank is released. No bank becomes live except by an accepted
       COMMIT_ARM, which is itself a bus access.
   * - a COMMIT_ARM and the commit it would replace
     - the arm is refused while a commit is armed or the old bank drains
   * - COMMAND.disarm in the cycle before the commit
     - refused, and the commit takes effect
   * - an old-epoch and a new-epoch scheduled flit claiming one output in
       one slot
     - the old-epoch flit takes the bypass and the other is demoted (see
       :doc:`slots`)
   * - two scheduled flits from the core with the same launch time
     - the first is on time and the second is late
   * - a demoted scheduled flit and a later scheduled flit of the same
       router input
     - they leave in arrival order. The later flit is demoted too when the
       earlier one still waits for its switch grant in the cycle in which
       the later one arrives (see :doc:`slots`)

.. include:: regs_global.rst
.. include:: regs_link.rst
.. include:: regs_router.rst
.. include:: regs_ni.rst
.. include:: regs_time.rst
.. include:: regs_slot.rst
.. include:: regs_count.rst
