Time registers
--------------

The time base decodes the word addresses 0x0400 to 0x05FF. Every
register is 32 bits wide. Bits not listed read as zero and ignore
writes, except in CUT, which judges the whole written word and so
refuses a write with any bit above bit 8 set. Every other register
judges its listed bits alone. A write to a read-only register, a write
that the table says is refused, and any access to an address that is
not listed end with an error and have no effect. The unit samples a request in the cycle in
which ``valid`` rises and answers in the next cycle. A write takes
effect in the cycle of the answer, and a read returns the state of the
sampling cycle.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x0400
     - ROOT
     - 0
     - read-write
     - 0
     - this router is the root. Writing 1 sets the time valid and
       starts a flood with the next generation, also when ROOT is
       already 1. Writing 0 makes the router an ordinary one again and
       leaves its time valid.
   * - 0x0401
     - CUT
     - 8:0
     - read-write
     - 128
     - the edge of the root's window in 1/256 cycle, 1 to 256. Other
       values are refused. Only the root's CUT is used, and it takes
       effect with the next flood.
   * - 0x0402
     - TIME_LO
     - 31:0
     - read-only
     - 0
     - bits 31:0 of the time in the sampling cycle. The read also
       copies bits 63:32 of that cycle into TIME_HI.
   * - 0x0403
     - TIME_HI
     - 31:0
     - read-only
     - 0
     - bits 63:32 copied by the last read of TIME_LO
   * - 0x0404
     - LOAD_LO
     - 31:0
     - read-write
     - 0
     - bits 31:0 of a time to load with COMMAND
   * - 0x0405
     - LOAD_HI
     - 31:0
     - read-write
     - 0
     - bits 63:32 of a time to load with COMMAND
   * - 0x0406
     - COMMAND
     - 0
     - write 1
     - 0
     - flood. Starts a flood with the next generation. Refused unless
       ROOT is 1.
   * -
     -
     - 1
     - write 1
     - 0
     - load. ``time_o`` shows LOAD_HI:LOAD_LO in the cycle after the
       answer, and ``time_load_o`` is high in that cycle. The time
       becomes valid.
   * -
     -
     - 2
     - write 1
     - 0
     - disarm. Cancels an armed commit, and the shadow bank can be
       written again. Refused when no commit is armed, and in the cycle
       before the commit.
   * - 0x0407
     - STATUS
     - 0
     - read-only
     - 0
     - time valid
   * -
     -
     - 1
     -
     - 0
     - a commit is armed
   * -
     -
     - 2
     -
     - 0
     - the old bank is draining
   * -
     -
     - 3
     -
     - 0
     - the old bank has been released since the last commit
   * -
     -
     - 4
     -
     - 0
     - the epoch
   * -
     -
     - 5
     -
     - 0
     - a commit has been armed since reset, so the current bank is live
   * -
     -
     - 10:8
     -
     - 7
     - parent link (0 to 3), or 7 when the router has no parent: the
       root, a router whose time was not set by a sync, and a router
       that has lost its parent. A router loses its parent when the
       parent link goes down or the parent loses its own, and it reads
       7 until every neighbour has answered its query and one of them
       offers hops. That neighbour then becomes the parent, whether or
       not the old parent link has come back. The parent can also move
       to a nearer neighbour without a flood (see :doc:`time`, Parents
       and hops).
   * -
     -
     - 23:16
     -
     - 0
     - generation
   * - 0x0408
     - PHASE
     - 31:0
     - read-only
     - 0
     - φ, this router's phase relative to the root in 1/256 cycle,
       signed
   * - 0x0409
     - EPOCH
     - 0
     - read-write
     - 0
     - the epoch. A write is refused once a commit has been armed since
       reset. Used to bring a reset tile back to the mesh's epoch.
   * - 0x040A
     - COMMIT_LO
     - 31:0
     - read-write
     - 0
     - bits 31:0 of the commit time T
   * - 0x040B
     - COMMIT_HI
     - 31:0
     - read-write
     - 0
     - bits 63:32 of the commit time T. COMMIT_LO and COMMIT_HI are
       refused while a commit is armed.
   * - 0x040C
     - COMMIT_ARM
     - 0
     - write 1
     - 0
     - arms the commit at T. Refused while a commit is armed, while the
       old bank drains, while HEADS counts a head of the epoch that is
       not current, when T is less than the time in the sampling cycle
       plus 64, and when bit 0 is 0. Reads as 0.
   * - 0x040D
     - DRAIN
     - 31:0
     - read-write
     - 0x00020000
     - drain interval in cycles. Refused below the network interface's
       TIMEOUT and while the old bank drains.
   * - 0x040E
     - HEADS
     - 9:0
     - read-only
     - 0
     - head flits of epoch 0 in the router
   * -
     -
     - 25:16
     -
     - 0
     - head flits of epoch 1 in the router
   * - 0x040F
     - SYNCS
     - 15:0
     - read-only
     - 0
     - cycles in which a sync was received on any link, wrapping
   * -
     -
     - 23:16
     -
     - 0
     - syncs lost because their link's holding register was full,
       wrapping
   * -
     -
     - 31:24
     -
     - 0
     - cycles in which a pad step was requested, wrapping

Syncing the mesh
~~~~~~~~~~~~~~~~

After reset every link trains on its own. Software then:

1. writes ROOT with 1 on the router nearest the mesh centre;
2. waits until STATUS.time_valid is 1 on every router (a flood over an
   8x8 mesh at L = 8 takes well under 200 cycles);
3. reads PHASE on every router, finds the widest gap between the values
   taken around the circle of 256, and writes CUT on the root with the
   middle of that gap, mapped to 1 to 256;
4. writes COMMAND with the flood bit on the root.

For example, if the phases read -120, -80, -40, 0 and 40, the widest
gap runs from 40 to -120 + 256 = 136, so CUT is 88 and the window
becomes [-168, 88).

Committing new tables
~~~~~~~~~~~~~~~~~~~~~

On every router software:

1. checks that STATUS.draining is 0 and that HEADS shows no head of
   the epoch that is not current;
2. writes the shadow bank (the bank named by the inverse of
   STATUS.epoch) of the routing and slot tables;
3. writes COMMIT_LO and COMMIT_HI with T, then COMMIT_ARM with 1.

T must leave time for the arms of all routers. If any arm is refused,
software disarms the others and starts again with a later T. The old
bank can be written again once STATUS.released is 1 on that router.
