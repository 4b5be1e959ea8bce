Counter registers
-----------------

The counters of a router sit in the configuration unit and take word
addresses 0x0800 to 0x0FFF. They count the flits that leave each output
port and the events that the units report on their ``log_event_t`` ports,
so software can watch traffic and faults without reading the error log.
Every counter is 32 bits wide. Flit counters wrap, so software takes
differences modulo 2^32. Event counters stop at 0xFFFFFFFF.

A flit or event on the inputs of ``lny_cfg`` in cycle n is added at the end
of cycle n + 1, so a read in cycle n + 2 or later sees it. The block
answers one cycle after ``valid``. A write to a counter, whatever its
value, zeroes that counter at the end of the first ``valid`` cycle, and
the increment added at the same edge is kept. So an event presented in
the cycle before that first ``valid`` cycle is counted after the clear.
COUNT_CLEAR does the same for every counter. Reads of COUNT_CLEAR return
zero. An address in the block that is not listed answers with an error.
Reset zeroes every counter.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - counts
   * - 0x0800 + 4 x p + c
     - FLITS[p][c]
     - flits leaving output port p (N 0, E 1, S 2, W 3, L 4) of class c:
       0 request, 1 response, 2 scheduled. Word 3 of each port is not
       listed.
   * - 0x0820 + p
     - CRC_ERRORS[p]
     - CRC_ERROR events of mesh port p
   * - 0x0824 + p
     - REWINDS[p]
     - REWIND events of mesh port p
   * - 0x0828 + p
     - RETRAINS[p]
     - RETRAIN events of mesh port p
   * - 0x082C
     - DROPS
     - packets dropped by the guard (TURN_DENIED, DEAD_OUTPUT, EMPTY_SET
       and RELEASED_BANK events)
   * - 0x082D
     - TIMEOUTS
     - TIMEOUT events of the network interface
   * - 0x082E
     - DEMOTIONS
     - DEMOTION events of the slot logic
   * - 0x0830
     - COUNT_CLEAR
     - writing 1 to bit 0 zeroes every counter

A flit is counted on a mesh port when the link sends it on the wires for
the first time, and on the local port when the switch ejects it. The
link takes flits for two cycles after ``tx_ready`` falls, so counting at
the router boundary on ``tx_valid`` and ``tx_ready`` would miss those.
Replays after a rewind are not counted again (REWINDS counts the
rewinds), and a flit that the link discards while it is down is never
sent and not counted. The link raises its strobe in the cycle in which
the flit's word is on the wires, and the rule above applies from that
cycle. Its class
follows its VC, so a demoted scheduled flit counts as best effort from
the hop where it was demoted.

Each link reports one event per cycle, the most severe first, so a CRC
error in the same cycle as a rewind or retrain of that link is counted only
as the latter. The link's own CRC_ERRORS, REWINDS and RETRAINS registers
(see :doc:`regs_link`) count every one, and the two can therefore differ.
DEMOTION events come from the slot logic of each output port.

For example, to measure the request flits sent east over a run, software
reads FLITS[1][0] (0x0804) before and after and subtracts modulo 2^32.
