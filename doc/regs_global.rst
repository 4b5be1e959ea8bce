Global registers
----------------

The configuration unit decodes word addresses 0x0000 to 0x00FF itself.
Every register is 32 bits wide. Bits not listed read as zero and ignore
writes. A write to a read-only register, and any access to an address in
the block that is not listed, ends with an error and has no effect. The
block answers one cycle after ``valid``.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x0000
     - IDCODE
     - 31:0
     - read-only
     - 0x20001001 (small build 0x20002001)
     - the TAP's IDCODE (IEEE 1149.1 layout): version 2 in 31:28, part
       number 0x0001 (small build 0x0002) in 27:12, manufacturer identity
       0x000 in 11:1 and 1 in bit 0. The manufacturer field is a
       placeholder that must be replaced by an assigned JEDEC code.
   * - 0x0001
     - TILE_XY
     - 7:0
     - read-only
     - input
     - x coordinate of this tile (``tile_xy_i``)
   * -
     -
     - 15:8
     - read-only
     - input
     - y coordinate of this tile
   * - 0x0002
     - MESH_MAX
     - 7:0
     - read-only
     - input
     - largest x coordinate in the mesh (``mesh_max_i``)
   * -
     -
     - 15:8
     - read-only
     - input
     - largest y coordinate in the mesh
   * - 0x0003
     - SCRATCH
     - 31:0
     - read-write
     - 0
     - no function, for software and bus tests
   * - 0x0004
     - IRQ_STATUS
     - 3:0
     - write one to clear
     - 0
     - LINK_DOWN, one bit per mesh port (N 0, E 1, S 2, W 3), set by a
       link-down event from that port
   * -
     -
     - 4
     - write one to clear
     - 0
     - LOG, set by every event entered in the error log
   * -
     -
     - 5
     - write one to clear
     - 0
     - BUS_TIMEOUT, set when a register-bus access times out
   * - 0x0005
     - IRQ_ENABLE
     - 5:0
     - read-write
     - 0
     - one enable per IRQ_STATUS bit. ``irq_o`` is high while any
       enabled status bit is set.
   * - 0x0006
     - BUS_TIMEOUTS
     - 15:0
     - read-only
     - 0
     - register-bus accesses that timed out, saturating at 0xFFFF
   * - 0x0008
     - LOG_STATUS
     - 4:0
     - read-only
     - 0
     - entries in the log, 0 to 16
   * -
     -
     - 11:8
     - read-only
     - 0
     - slot that the next event will take
   * -
     -
     - 31:16
     - read-only
     - 0
     - entries that overwrote an entry since the last clear, saturating
       at 0xFFFF
   * - 0x0009
     - LOG_CLEAR
     - 0
     - write, reads as zero
     - 0
     - writing 1 empties the log and zeroes the lost count. The next
       slot does not move.
   * - 0x000A
     - TAP_STATUS
     - 0
     - read, write one to clear from the TAP
     - 0
     - FAULT of the TAP's CFGACC answers (see :doc:`tap`). Only a CFGACC
       write of 1 clears it. The same write from APB is accepted and has
       no effect.
   * - 0x0040 + 4 x s
     - LOG_STAMP[s]
     - 31:0
     - read-only
     - 0
     - low 32 bits of the tile's time at the first event of the entry
       in slot s (0 to 15)
   * - 0x0041 + 4 x s
     - LOG_INFO[s]
     - 3:0
     - read-only
     - 0
     - reason, coded as in the table below
   * -
     -
     - 6:4
     - read-only
     - 0
     - port (``port_e``)
   * -
     -
     - 10:8
     - read-only
     - 0
     - VC
   * -
     -
     - 23:16
     - read-only
     - 0
     - sequence number, the low 8 bits of the count of entries made
       since reset before this one, so the first entry has 0
   * -
     -
     - 30:24
     - read-only
     - 0
     - repeats, the events of the same reason and port that followed the
       entry's first one directly, saturating at 127
   * -
     -
     - 31
     - read-only
     - 0
     - the slot holds an event
   * - 0x0042 + 4 x s
     - LOG_HEAD_LOW[s]
     - 31:0
     - read-only
     - 0
     - bits 31:0 of the event's ``head_base_t``
   * - 0x0043 + 4 x s
     - LOG_HEAD_HIGH[s]
     - 31:0
     - read-only
     - 0
     - the remaining bits of the event's ``head_base_t`` (40:32 in the
       large build, 32 in the small one)

The words of an empty slot read as zero. A set of an IRQ_STATUS bit in the
same cycle as a write that clears it wins, so the bit stays set.

LOG_INFO.reason takes these codes:

.. list-table::
   :header-rows: 1

   * - code
     - reason
     - raised by
     - event
   * - 1
     - LINK_DOWN
     - link
     - the link went down (see :doc:`link`)
   * - 2
     - RETRAIN
     - link
     - a training started from an up link or after a link-down
   * - 3
     - CRC_ERROR
     - link
     - a received word failed its CRC
   * - 4
     - REWIND
     - link
     - the transmitter rewound to replay words
   * - 5
     - TURN_DENIED
     - guard
     - a packet was dropped for a U-turn or a forbidden escape turn
   * - 6
     - DEAD_OUTPUT
     - guard
     - a packet that uses only its primary port was dropped because
       that port is dead
   * - 7
     - EMPTY_SET
     - guard
     - a packet was dropped because its masked port set is empty
   * - 8
     - RELEASED_BANK
     - guard
     - a packet of a released table bank was dropped
   * - 9
     - POISONED_REQ
     - network interface
     - a poisoned request was dropped and answered with an error
   * - 10
     - TIMEOUT
     - network interface
     - a request of the core timed out
   * - 11
     - DEMOTION
     - slot logic
     - a scheduled flit missed its slot and was demoted
   * - 12
     - TRAIN_FAIL
     - link
     - a training failed (STATUS shows the reason)
   * - 13
     - STALE_REQUEST
     - network interface
     - a request from the network was too old and was dropped
   * - 14
     - STALE_RESPONSE
     - network interface
     - a response was dropped for its stamp or its age
