Link registers
--------------

Each mesh port's link decodes 64 word addresses starting at
0x0100 + 64 x port (N = 0, E = 1, S = 2, W = 3). The table gives the
offset within that block. Every register is 32 bits wide. Bits not
listed read as zero and ignore writes, except in LATENCY, which judges
the whole written word. A write of 0xEB892365 to LATENCY is therefore
refused although bits 4:0 hold 5. CRC_WINDOW judges bits 15:0 alone. A
write to a read-only register, a write of an unsupported value, and any
access to an offset that is not listed end with an error and have no
effect. The link answers one cycle after ``valid``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x00
     - CONTROL
     - 0
     - read-write
     - 1
     - enable. Clearing it takes the link down and keeps it quiet.
       Changing it from 0 to 1 starts a full training. Writing 1 while it
       is 1 has no effect.
   * -
     -
     - 1
     - write 1
     - 0
     - retrain. Starts a keep retrain on an up link and a full
       training on a failed one. Reads as 0.
   * -
     -
     - 2
     - write 1
     - 0
     - clears STATUS.mask. Reads as 0.
   * - 0x01
     - LATENCY
     - 4:0
     - read-write
     - 8
     - link latency L in cycles, 4 to 16. Other values answer with an
       error. Takes effect at the next training.
   * - 0x02
     - RETRY_LIMIT
     - 7:0
     - read-write
     - 8
     - rewinds without progress that the link tolerates. One more
       takes it down.
   * - 0x03
     - STATUS
     - 0
     - read-only
     - 0
     - up (``link_up_o``)
   * -
     -
     - 1
     - read-only
     - 0
     - training
   * -
     -
     - 2
     - read-only
     - 1
     - down (the inverse of bit 0)
   * -
     -
     - 3
     - read-only
     - 0
     - mask, sticky. Set by every link-down, cleared only through
       CONTROL bit 2. A link-down in the cycle of the clear wins. The
       router treats the port as dead while it is set.
   * -
     -
     - 5:4
     - read-only
     - 0
     - reason of the last training failure: 0 none, 1 more than two
       bad wires in a group, 2 no room for L, 3 round trip above 28
       cycles or a negative flight
   * -
     -
     - 10:8
     - read-only
     - 0
     - training step, 1 PATTERN to 5 DONE, 0 when not training
   * -
     -
     - 11
     - read-only
     - 0
     - the current or last training is a keep retrain
   * -
     -
     - 12
     - read-only
     - 0
     - credit reload in progress
   * - 0x04
     - ROUND_TRIP
     - 7:0
     - read-only
     - 0
     - measured unpadded round trip R in cycles
   * -
     -
     - 11:8
     - read-only
     - 1
     - current pad P in cycles, including ``pad_adjust_i`` steps
   * -
     -
     - 31:16
     - read-only
     - 0
     - twice the wire flight (2f), signed, in 1/64 cycle
   * - 0x05
     - PHASE
     - 5:0
     - read-only
     - 0
     - trained phase code, taken when training last started
   * -
     -
     - 13:8
     - read-only
     - (input)
     - current ``phase_i``
   * -
     -
     - 21:16
     - read-only
     - 0
     - neighbour's trained phase code
   * -
     -
     - 31:24
     - read-only
     - 96
     - read distance D in 1/64 cycle, 72 to 135. The reset value is
       the distance of phase code 0.
   * - 0x06
     - CLOCK_OFFSET
     - 31:0
     - read-only
     - 0
     - ``clock_offset_o`` sign-extended, in 1/256 cycle
   * - 0x07 + g
     - REMAP
     - 6:0
     - read-only
     - 127
     - group g (0 to 4, small build 0 to 2, the last being the
       sideband group): position of the lower bad wire found on the
       inbound direction, 127 for none
   * -
     -
     - 14:8
     - read-only
     - 127
     - inbound, upper bad wire
   * -
     -
     - 22:16
     - read-only
     - 127
     - outbound (as reported by the neighbour), lower bad wire
   * -
     -
     - 30:24
     - read-only
     - 127
     - outbound, upper bad wire
   * - 0x10
     - CRC_ERRORS
     - 31:0
     - read, write clears
     - 0
     - the CRC_ERROR events: words that failed their CRC while RX
       checks words, valid training messages excepted. Saturates.
   * - 0x11
     - REWINDS
     - 31:0
     - read, write clears
     - 0
     - TX rewinds. Saturates.
   * - 0x12
     - RETRAINS
     - 31:0
     - read, write clears
     - 0
     - trainings started from an up link or after a link-down (the
       RETRAIN events). Saturates.
   * - 0x13
     - CRC_WINDOW
     - 15:0
     - read-write
     - 1024
     - length in cycles of the window over which CRC errors are
       counted against CRC_LIMIT. 0 is refused.
   * - 0x14
     - CRC_LIMIT
     - 7:0
     - read-write
     - 0
     - CRC errors within one window that start a keep retrain, as a
       write to CONTROL.retrain would, whether or not any word in the
       window passed. 0 turns the limit off. It must be below
       RETRY_LIMIT to catch a wire stuck under a word that every replay
       repeats, because that word's rewinds otherwise take the link down
       first.

A write to a counter clears it whatever the data. An increment in the
same cycle as the clearing write is lost. Like every register, the
counters return to their reset value on ``rst_ni``, so they count the
events since the last reset of their own tile.
