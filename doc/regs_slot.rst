Slot registers
--------------

The slot logic decodes the control block 0x0600 to 0x07FF and the slot
tables 0x2000 to 0x3FFF (see :doc:`slots`). Every register is 32 bits
wide. Bits not listed read as zero and ignore writes, and a value is
judged on its listed fields alone. A write to a read-only register, a
write of an unsupported value, a write to a live bank (``bank_live_i``),
and any access to an address that is not listed end with an error and
have no effect. The slot logic answers one cycle
after ``valid``, and a write takes effect in the cycle of the answer.

In the tables below ``b`` is the bank (0 or 1) and ``o`` the output (N 0,
E 1, S 2, W 3, L 4).

.. list-table::
   :header-rows: 1

   * - address
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x0600 + 8b + o
     - SLOT_LENGTH
     - 7:0
     - read-write
     - 128 (32)
     - length n of the table of bank b, output o, 1 to ``SlotEntries``
   * -
     -
     - 23:16
     - read-write
     - 0
     - offset f, 0 to n - 1. Both fields are written together, and a
       write starts the counter of that bank and output (see
       :doc:`slots`). A length of 0 or above ``SlotEntries``, or an
       offset of n or more, answers with an error.
   * - 0x0610
     - SLOT_READY
     - 4:0
     - read-only
     - 0
     - counter of bank 0, output o (bit o), is ready
   * -
     -
     - 12:8
     - read-only
     - 0
     - counter of bank 1, output o (bit 8 + o), is ready
   * - 0x0611
     - SLOT_CHECK
     - 0
     - read-write
     - 0
     - bank to check. A write starts the reservation check.
   * -
     -
     - 13:8
     - read-write
     - 0
     - window W in slots, 1 to 63. A write of 0 answers with an error.
   * -
     -
     - 16
     - read-only
     - 0
     - busy, the check is running
   * -
     -
     - 17
     - read-only
     - 0
     - done, the result below is from a finished check. Cleared by a
       write.
   * -
     -
     - 23:20
     - read-only
     - 0
     - fail, one bit per mesh output o (bit 20 + o): its peak is above
       the bypass limit ``R - min(R, 2)``
   * - 0x0612
     - SLOT_PEAK
     - 31:0
     - read-only
     - 0
     - peak owned slots in any window, 8 bits per mesh output (bits
       8o + 7 to 8o)
   * - 0x0613
     - SCHED_INJECTED
     - 31:0
     - read-only
     - 0
     - scheduled flits injected by the NI, wrapping
   * - 0x0614
     - SCHED_LATE
     - 31:0
     - read-only
     - 0
     - scheduled flits injected late, wrapping
   * - 0x0615
     - SCHED_DELIVERED
     - 31:0
     - read-only
     - 0
     - scheduled flits handed to the tile core, wrapping

The counters advance two cycles after the event at the NI.

Slot tables
~~~~~~~~~~~

Entry s of the table of bank b and output o is the word at
0x2000 + 0x1000 b + 0x100 o + s, for s below ``SlotEntries``. Other
addresses in the range answer with an error.

.. list-table::
   :header-rows: 1

   * - bits
     - access
     - reset
     - meaning
   * - 2:0
     - read-write
     - 7
     - input that owns output o in slot s (N 0, E 1, S 2, W 3, L 4), or 7
       for none. A write of 5 or 6 answers with an error.

Entries at or above the bank's length are kept but never used. Reads of
either bank are always allowed.
