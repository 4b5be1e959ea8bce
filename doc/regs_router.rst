Switch registers
================

The switch decodes two blocks of word addresses: its control registers at
``RegRouterBase`` (0x0200) and the routing tables at ``RegTableBase``
(0x1000). Every access answers with one ``ready`` cycle, one cycle after
``valid`` is first seen. An address in either block that is not listed below
answers with ``error``, as does a write to a read-only register, a write to a
table entry or turn mask of a live bank, a reservation write that would make
the reservations add up to more than the buffer, and a reservation write of 0
to any VC but the scheduled one (VC 6 large, VC 4 small). A refused write
changes nothing. Bits not listed read as zero and ignore writes, and a
reservation write is judged on its listed bits alone.

Control registers
-----------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - bits
   * - 0x0200 + v
     - ``RESERVE[v]``
     - read-write
     - 2
     - flits reserved for VC ``v`` in every downstream buffer, for ``v``
       below ``VcCount`` (7 large, 5 small), in bits [6:0] (large) or [5:0]
       (small). At least 1, except on the scheduled VC (see :doc:`router`,
       Buffer and credits). Changed only while no traffic is in flight.
   * - 0x0208
     - ``TURN_MASK_REQ``
     - read-write
     - 0x0A0A
     - [15:0] forbidden escape-to-escape turns of the request class in
       bank 0, bit ``4 * input + output``
   * - 0x0209
     - ``TURN_MASK_RSP``
     - read-write
     - 0x0A0A
     - [15:0] the same for the response class in bank 0
   * - 0x020A
     - ``DEAD_MASK``
     - read-write
     - 0
     - [3:0] software dead bits, N E S W
   * - 0x020B
     - ``AGE_LIMIT``
     - read-write
     - 32
     - [7:0] cycles a request waits before its age flag is set
   * - 0x020C
     - ``PORT_STATUS``
     - read-only
     - --
     - [3:0] effective dead mask (software, link down, link mask bit or
       off the mesh),
       [5:4] ``bank_live_i``
   * - 0x020D
     - ``SHARED_SIZE``
     - read-only
     - 50 large, 22 small
     - ``BufferFlits`` minus the sum of the reservations, in the same bits as
       ``RESERVE``
   * - 0x020E
     - ``TURN_MASK_REQ`` of bank 1
     - read-write
     - 0x0A0A
     - [15:0] as in bank 0
   * - 0x020F
     - ``TURN_MASK_RSP`` of bank 1
     - read-write
     - 0x0A0A
     - [15:0] as in bank 0
   * - 0x0210
     - ``ESCAPE_WAIT``
     - read-write
     - 0
     - [7:0] cycles an adaptive head waits for an adaptive VC before it
       falls back to the escape VC (see :doc:`router`, Escape wait)

The turn-mask bits with equal input and output are stored but have no
effect, because U-turns are always refused.

The turn masks belong to the table banks. A write to a turn mask of a bank
for which ``bank_live_i`` is high answers with ``error`` and changes
nothing, exactly as a table write does, and reads are always answered.

Routing tables
--------------

Each entry takes two words at::

  RegTableBase + ((bank * 5 + table) * RectCount + entry) * 2 + word

with ``bank`` 0 or 1, ``table`` 0 to 3 for the neighbour on side N, E, S, W
and 4 for the own table, and ``entry`` below ``RectCount`` (32 large, 8
small). The block ends at 0x127F in the large build and 0x109F in the small
build.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - ``x_lo``
   * - 0
     - [15:8]
     - ``x_hi``
   * - 0
     - [23:16]
     - ``y_lo``
   * - 0
     - [31:24]
     - ``y_hi``
   * - 1
     - [4:0]
     - ``port_set``, bit ``n`` for port ``n`` (N 0, E 1, S 2, W 3, L 4)
   * - 1
     - [10:8]
     - ``primary``, a port number
   * - 1
     - [31]
     - ``valid``

Coordinates occupy the low ``CoordBits`` (7 large, 5 small) of their byte.
The upper bits of each byte are not stored and read as zero. Reset clears
every field, so every entry is invalid and every lookup misses until
software writes the tables.

Example: to make table 1 of bank 1 send every destination with x from 5 to 7
and y from 4 to 6 through {E, S} with primary S, in entry 0 of the large
build, write 0x06040705 to 0x1000 + ((1 * 5 + 1) * 32 + 0) * 2 = 0x1180
and 0x80000206 to 0x1181.
