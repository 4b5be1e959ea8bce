Test access port
================

The TAP is not built in this version. This section fixes its behaviour so
that the register map, the test plan and bring-up software can rely on
it. The background is the reference document "JTAG and SWD: how
microcontroller debug works", sections "The TAP state machine",
"Instructions and registers", "Chip chains" and "OK, WAIT and FAULT
answers".

Controller and instructions
---------------------------

Each router has the 16-state IEEE 1149.1 controller on TCK (50 MHz) with
a 5-bit instruction register. Test-Logic-Reset selects IDCODE, and
Capture-IR loads ``00001`` so that the last two bits are ``01``.

.. list-table::
   :header-rows: 1

   * - instruction
     - code
     - data register
   * - IDCODE
     - ``00001``
     - 32-bit identification (the value of the global IDCODE register)
   * - CFGACC
     - ``01000``
     - 48-bit configuration access register
   * - BYPASS
     - ``11111`` and every other code
     - 1-bit bypass register, captured as 0

The routers of one mesh row form one chain, TDI entering the west tile.
Addressing one router out of four takes a 20-bit IR scan and three bypass
bits on every data scan.

CFGACC
------

The 48-bit register holds, from bit 0: 32 data bits, a 14-bit word
address, RnW and an odd parity bit over the other 47 bits. Nothing
shifted acts before Update-DR. Update-DR with good parity starts one
register access. Capture-DR loads a 3-bit acknowledgment into bits 2:0
and the data of the previous read into bits 34:3.

.. list-table::
   :header-rows: 1

   * - ack
     - meaning
   * - ``001`` OK
     - the previous access completed. Its read data, if any, is returned.
   * - ``010`` WAIT
     - the previous access has not completed. An Update-DR in this state
       is ignored.
   * - ``100`` FAULT
     - a parity error, an error answer from the register bus (unmapped
       address, read-only state, a live table bank). FAULT is sticky
       until a register write clears it. An all-zero scan has even
       parity, so it answers FAULT.

Handshake with the core clock
-----------------------------

Update-DR toggles a request flop on TCK and holds the access fields. The
core side sees the toggle through ``lny_sync``, performs the access on the
register bus and toggles an acknowledge, which returns to TCK through
``lny_sync``. The TAP answers WAIT until the synchronized acknowledge
equals the request.

A TAP reset (TRST_N or Test-Logic-Reset) leaves the request toggle and
the held access fields alone, so it can never create a request edge. An
access that was in flight completes normally, and the TAP answers WAIT
until it has. Both ends of the handshake are cleared only by the core
reset, which reaches the TCK side through ``lny_rst_sync`` on TCK.

For example, with request and acknowledge both 0, Update-DR sets the
request to 1 and TCK stops. The core performs the write and sets its
acknowledge to 1. TRST_N is asserted before the TAP has seen the
acknowledge. The request stays 1, so the core sees no new edge, and the
write happens exactly once.

Meeting an APB access
---------------------

The TAP and APB share one register bus. When both present an access in
the same core cycle, the APB access is performed first and the TAP access
in the next bus slot, so two writes to one register leave the TAP's
value, and a read sees every write performed before it.
