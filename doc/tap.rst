Test access port
================

Every router has an IEEE 1149.1 TAP on TCK (50 MHz) that reaches the same
register map as APB. A private instruction, CFGACC, turns one DR scan into
one access on the register bus, and the access crosses into the core clock
through a toggle handshake. The background is the reference document "JTAG
and SWD: how microcontroller debug works", sections "The TAP state
machine", "Instructions and registers", "Chip chains" and "OK, WAIT and
FAULT answers".

The TAP is part of ``lny_cfg``. Its pins are ``tck_i``, ``tms_i``,
``tdi_i``, ``trst_ni`` and ``tdo_o`` (see :doc:`cfg`).

Controller and instructions
---------------------------

The controller is the 16-state machine of the standard, moved by TMS at the
rising edge of TCK. TRST_N is asynchronous and active low. It puts the
controller in Test-Logic-Reset and selects IDCODE, as do five TCK cycles
with TMS high.

The instruction register is 5 bits long. Capture-IR loads ``00001``, so the
two bits nearest TDO are ``01``. Shift-IR and Shift-DR shift at the rising
edge of TCK, TDI entering the most significant bit and the least
significant bit leaving on TDO. TDO changes at the falling edge of TCK. It
carries the bit being shifted in Shift-IR and Shift-DR and is low in every
other state, because the chain is wired inside the die and has no tristate
TDO. The new instruction takes effect at the falling edge of TCK in
Update-IR, and Test-Logic-Reset loads IDCODE at the falling edge as well.

.. list-table::
   :header-rows: 1

   * - instruction
     - code
     - data register
   * - IDCODE
     - ``00001``
     - 32-bit identification, captured from the parameters below
   * - CFGACC
     - ``01000``
     - 48-bit configuration access register
   * - BYPASS
     - ``11111`` and every other code
     - 1-bit bypass register, captured as 0

The IDCODE value is set by three parameters of ``lny_cfg``. The global
IDCODE register (0x0000) reads the same value.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - parameter
     - default
   * - 31:28
     - version
     - ``IdVersion``
     - 0x2, release 1.1
   * - 27:12
     - part number
     - ``IdPart``
     - 0x0001 in the large build, 0x0002 in the small build
   * - 11:1
     - manufacturer identity
     - ``IdManufacturer``
     - 0x000, a placeholder for an assigned JEDEC code
   * - 0
     - always 1
     -
     -

So a router of the large build answers 0x20001001 and one of the small
build 0x20002001.

Chains
------

The routers of one mesh row form one chain, TDI entering the west tile and
TDO leaving the east tile. Addressing one router out of four takes a 20-bit
IR scan with BYPASS for the other three, and every data scan carries three
bypass bits besides the router's own register. In bring-up software the
routers of a row are numbered by column, 0 at the west (TDI) end.

CFGACC
------

The 48-bit register is shifted in with the access and captured with the
answer to the previous one.

.. list-table::
   :header-rows: 1

   * - bits
     - shifted in
     - captured
   * - 2:0
     - write data 2:0
     - acknowledgment
   * - 31:3
     - write data 31:3
     - read data 28:0
   * - 34:32
     - word address 2:0
     - read data 31:29
   * - 45:35
     - word address 13:3
     - zero
   * - 46
     - RnW, 1 for a read
     - zero
   * - 47
     - parity
     - zero

Parity is odd, so the 48 shifted bits together hold an odd number of ones.
An all-zero scan therefore fails the check. Nothing shifted acts before
Update-DR.

Capture-DR loads the acknowledgment into bits 2:0. Bits 34:3 hold the read
data of the previous access if it was a read that completed without an
error, and zero otherwise (after a write, a failed read, a parity error,
before the first access and before the first access accepted after
TRST_N). Reads are therefore posted. A read is started by
one scan, and its data comes back in the capture of the next scan, which
can be a second read or any other access.

.. list-table::
   :header-rows: 1

   * - ack
     - name
     - meaning
   * - ``001``
     - OK
     - the previous access has completed and FAULT is clear
   * - ``010``
     - WAIT
     - the previous access has not completed, or the core domain is in
       reset or not yet ready after it. The read data bits are zero.
   * - ``100``
     - FAULT
     - the previous access has completed, and FAULT is set or an access
       was lost in a core reset

WAIT takes precedence over FAULT. An Update-DR in CFGACC starts an access
only when the Capture-DR of the same scan answered OK or FAULT, even if the
previous access completes during the scan. After a WAIT capture the
Update-DR is ignored whatever was shifted, bad parity included, so the
debugger repeats the whole scan and an access never runs twice.

FAULT is a sticky flag on the core side. It is set by a parity error, by
an access that ends with an error on the register bus (unmapped address,
write to read-only state, write to a live table bank, a time-out) and by
nothing else. An access with bad parity is not performed, but it still
passes through the handshake, so the capture after it answers WAIT for a
few cycles and then FAULT. Accesses are performed while FAULT is set.
FAULT is cleared by a CFGACC write of 1 to bit 0 of TAP_STATUS (0x000A)
that completes without an error, and by the core reset. The same write
from APB is accepted and has no effect. APB can read the flag in
TAP_STATUS.

The TAP keeps a second sticky flag of its own, LOST, because the core
reset that loses an access also clears FAULT and the read data. LOST is
set when the TAP sees a core reset (see below) while an answer is owed to
the debugger, that is from an accepted Update-DR until the Capture-DR that
gives its answer, whether the access was still in flight, already
performed or not yet seen by the core side. It is also set by an
Update-DR that the TAP drops because the core side is in reset or not yet
ready, after a capture of the same scan that answered OK or FAULT. A capture answers
FAULT while LOST is set (WAIT still comes first). The same CFGACC write
of 1 to bit 0 of TAP_STATUS that clears FAULT clears LOST when it
completes, and TRST_N clears it. APB cannot see LOST.

For example, to read SCRATCH (0x0003) a debugger shifts
``{parity, 1, 0x0003, 0x00000000}``, whose parity bit is 0 because the
other 47 bits already hold three ones. The capture of the next scan
answers OK with the register's value in bits 34:3.

Handshake with the core clock
-----------------------------

At the falling edge of TCK in an accepted Update-DR, the TAP toggles its
request flop and loads the held fields (address, write data, write and
parity result) from the shift register. The core side sees the toggle
through ``lny_sync`` and presents the access to the register-bus arbiter
from the second core clock edge that samples the new toggle. The
core side performs the access, stores the result and toggles its
acknowledge in the cycle in which the bus answers. The acknowledge returns
to TCK through ``lny_sync``. The TAP answers WAIT until the synchronized
acknowledge equals the request, and the held fields do not change in that
time, so the core reads them without a synchronizer.

The core side keeps the answer of each access in flops that the core
reset does not touch: the read data, and FAULT as it stands after the
access, so the access's own failure always shows. It loads them only in
the cycle in which it toggles the acknowledge. The TAP copies the answer
into TCK flops at every rising edge of TCK while an access is in flight,
the last time at the edge at which the synchronized acknowledge changes,
when the core side has held the answer still for at least one TCK cycle.
A capture at any later rising edge answers OK or FAULT from the copy. The
acknowledge toggles at the end of the cycle after the owning unit answers
on the register bus, and the synchronizer output follows at the second
rising edge of TCK that samples the new acknowledge. At 384 MHz and
50 MHz a capture answers OK or FAULT at most four TCK cycles after the
unit's answer. An access to a global register, such as SCRATCH, is
answered by a capture at the fourth rising edge of TCK after its
Update-DR or later, which is the capture of a scan that spends one TCK
cycle in Run-Test/Idle after the Update-DR. Its acknowledge toggles
within six core cycles of the Update-DR (see the table below), before
the second rising edge.

Until the TCK side has left reset, and for the first three cycles after
the core reset, the core side's acknowledge follows the synchronized
request. Both are 0 in that time, so this is not visible at the pins, but
it keeps a simulation that starts with random flop values and TCK stopped
from seeing a request edge that no scan made. A request edge made while
the core side follows would be taken as no access at all, so the core
side reports from a flop when it has stopped following, and the TAP
answers WAIT and takes no Update-DR until that report has crossed
through ``lny_sync`` on TCK.

A TAP reset (TRST_N or Test-Logic-Reset) leaves the request toggle and the
held fields alone, so it can never create a request edge. An access that
was in flight completes normally, and the TAP answers WAIT until it has.
TRST_N clears the TAP's copy of the answer. In the first TCK cycles after
TRST_N is released, long before the controller can reach a CFGACC
capture, the TAP loads FAULT into the copy again from the core side's
sticky flag. It takes no read data then, because the core side's answer
flops have no reset and hold no defined value before the first access.
The TAP copies the core side's answer only for an access accepted after
TRST_N. For an access that was in flight across TRST_N it takes the
sticky FAULT alone, so the capture after it answers with zero read data
and with FAULT as that access left it.

Both ends of the handshake and the sticky FAULT are cleared only by the
core reset, and the core side's answer flops by nothing. The core reset
reaches the TCK side through ``lny_rst_sync`` on TCK, which clears the
request toggle and the ready sent to the core side at once, even with TCK
stopped, and releases them at the second rising edge of TCK after the
core's internal reset is released, at the second rising edge of ``clk_i``
after ``rst_ni`` rises. The rest of the TAP sees the reset only through a
second ``lny_sync`` on TCK behind it (the live copy), because the
reset falls at any time against TCK and every flop must take the same view
of it at an edge. The TAP sees the reset at the second rising edge of TCK
after it starts, or at the third if the first stage of the synchronizer
goes metastable, and sees the release two rising edges after
``lny_rst_sync`` releases. The core side's ready follows the release by
the same two edges. While the TAP sees the reset it clears its copy of the
answer, answers WAIT and drops Update-DR. At 384 MHz and 50 MHz the TAP
takes Update-DR from the fourth rising edge of TCK after the release on,
and a Capture-DR at the fifth or later stops answering WAIT for the reset
and answers with zero read data.

The core reset also clears the acknowledge. For an access in flight with
the acknowledge at 1 this looks like the access's completion, and the
acknowledge synchronizer may show it one TCK cycle before the live copy
shows the reset, because the first stages of the two synchronizers can
resolve a sample taken as the reset starts in different directions. A
capture therefore also answers WAIT while the first stage of the live
copy's synchronizer, which ``lny_sync`` brings out as ``first_stage_o``,
shows the reset. That stage holds the reset from the
second rising edge of TCK after the start at the latest, before the
acknowledge synchronizer can show an edge that the reset made, and a
capture reads it a full TCK cycle after it was loaded, as a second stage
would. So a capture at the second rising edge after a reset starts may
already answer WAIT, and one at the third or later does.

Until the TAP sees a reset that has started, it answers and takes
Update-DR as before. A capture then answers from the copy, and the reset
cannot change the core side's answer flops while they are copied, so an
OK answer belongs to an access that the core side has completed and
carries that access's data. A reset that starts at the core clock edge
that loads the answer flops can leave a mix of old and new bits in them,
but it clears the acknowledge at the same edge, so that access is never
answered OK, and the next access loads the flops again before the TAP
copies them. The one bit of the copy that a reset can change as it is
loaded is FAULT when it is taken from the sticky flag after TRST_N.
Either value is a true answer, and the capture reads it at least a TCK
cycle later. An Update-DR taken before the TAP sees the reset never
reaches the core side, because the request toggle is held, and the answer
it owes sets LOST when the TAP sees the reset.

A core reset therefore never loses an access unseen. For example, a
debugger reads a register and, before its next scan, the core is reset.
The next capture answers WAIT while the reset lasts and then FAULT with
zero data, not OK, so the debugger knows that its read was lost. It
clears the flag with a write of 1 to TAP_STATUS and reads again. If that
capture comes before the TAP sees the reset and the read had completed,
it answers OK with the read data, and the read is not lost. A scan whose capture answered OK before
the reset and whose Update-DR falls before the fourth rising edge after
the release is dropped the same way and answered with FAULT. The TAP
forgets an answer owed when TRST_N is asserted, so a core reset after
TRST_N and before the next CFGACC capture loses an access in flight
without setting LOST.

For example, with request and acknowledge both 0, Update-DR sets the
request to 1 and TCK stops. The core performs the write and sets its
acknowledge to 1. TRST_N is asserted before the TAP has seen the
acknowledge. The request stays 1, so the core sees no new edge, and the
write happens exactly once. The first capture after TCK restarts answers
OK.

Meeting an APB access
---------------------

The TAP and APB share one register bus through an arbiter ahead of the
decoder, which serves one access at a time. An access is performed in the
order in which the requests reach the arbiter. When both arrive in the same
core cycle, the APB access goes first and the TAP access takes the next bus
slot. The access that waits is never dropped.

An APB request reaches the arbiter in the cycle after the first cycle with
PSEL and PENABLE high. A TAP request reaches it in the cycle that begins
with the second core clock edge sampling the new request toggle. For
example, if PSEL and PENABLE are first sampled high at edge 2, the APB
request is at the arbiter from edge 2, and a toggle first sampled at edge 1
puts the TAP request there from edge 2 as well, which is the same cycle. The table below
counts core cycles from cycle 0, the cycle in which the first of two writes
to SCRATCH reaches the arbiter. APB and TAP write different values, and
the register is read back afterwards from either master.

.. list-table::
   :header-rows: 1

   * - arrival at the arbiter
     - first write performed
     - second write performed
     - APB PREADY
     - TAP acknowledge toggles
     - SCRATCH afterwards
   * - both in cycle 0
     - APB, end of cycle 1
     - TAP, end of cycle 5
     - cycle 4
     - end of cycle 7
     - TAP value
   * - APB in cycle 0, TAP in cycle 1
     - APB, end of cycle 1
     - TAP, end of cycle 5
     - cycle 4
     - end of cycle 7
     - TAP value
   * - TAP in cycle 0, APB in cycle 1
     - TAP, end of cycle 1
     - APB, end of cycle 5
     - cycle 8
     - end of cycle 3
     - APB value

Without the other master, an APB write to a global register is performed
at the end of the cycle after it reaches the arbiter, and PREADY is high
three cycles later. A read from either master sees every write performed
before it.

Bring-up with OpenOCD
---------------------

``tests/openocd/chain4.cfg`` declares the four routers of one row on a
remote_bitbang adapter at 127.0.0.1, port 44853 unless the environment
variable ``LNY_BITBANG_PORT`` names another, and defines these procs:

.. list-table::
   :header-rows: 1

   * - proc
     - action
   * - ``lny_idcode``
     - reads the IDCODE of every router with the IDCODE instruction and
       prints it
   * - ``lny_load_table ROUTER FILE``
     - writes a table file into the shadow bank of one router through
       CFGACC. An entry of the file gets both words. Every other entry of
       the bank gets a zero second word, which clears its valid bit, and
       its rectangle is left as it was because an invalid entry's
       rectangle is never used.
   * - ``lny_flood ROUTER``
     - writes 1 to ROOT of one router, which starts a flood of the time
       base from it (see :doc:`time`)
   * - ``lny_time ROUTER``
     - reads TIME_LO and then TIME_HI of one router, prints the time and
       returns it
   * - ``lny_commit T``
     - writes COMMIT_LO, COMMIT_HI and COMMIT_ARM (see the time registers)
       of every router with T, then checks each router's FAULT and fails
       if any refused

The procs other than ``lny_idcode`` select CFGACC on a router with a
20-bit IR scan that puts the other three in BYPASS. WAIT repeats a scan,
and FAULT stops a proc with an error (``lny_commit`` goes on to the other
routers first). The first access after the IR scan also shows a FAULT
left over from earlier, and the proc then clears it through TAP_STATUS
and makes that access again. A read's value comes back with the next scan,
so the procs chain their accesses and add a scan only to collect the last
read or the answer of the last write.

``lny_load_table`` takes the number of rectangles from the part number
of the IDCODE that OpenOCD read when it examined the chain (32 for part 1,
8 for part 2), and the shadow bank from PORT_STATUS. Bank 0 is written
when only bank 1 is live, bank 1 when only bank 0 or neither is live, and
the proc fails while both are live.

With ``make tap`` running, the bring-up sequence is::

  openocd -f tests/openocd/chain4.cfg -c "lny_idcode; lny_load_table 2 tests/maps/dead3.tbl; lny_commit 0x9C40; shutdown"

Table files
-----------

A table file holds the exceptions of one router, one rectangle a line.
``#`` starts a comment, and blank lines are ignored. Each line has eight
fields separated by spaces:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - table
     - ``N``, ``E``, ``S`` or ``W`` for the neighbour's table on that side,
       ``L`` for the router's own
   * - entry
     - entry number, below the rectangle count of the build
   * - x_lo, x_hi, y_lo, y_hi
     - the destination rectangle, decimal
   * - ports
     - the port set as port letters (``N``, ``E``, ``S``, ``W``, ``L``),
       for example ``ES``
   * - primary
     - the primary port, one letter

Every line becomes a valid entry with the word layout of the routing
tables (see :doc:`regs_router`). For example ``L 0 2 2 3 3 E E`` writes
0x03030202 and 0x80000102 to entry 0 of table 4.

A line ``turn REQ RSP`` gives the router's turn masks for the request and
the response class in hex, for example ``turn 0x0a0a 0x0a0a``. They belong
to the same bank as the entries, so a loader writes them to
TURN_MASK_REQ and TURN_MASK_RSP of the shadow bank (0x0208 and 0x0209 for
bank 0, 0x020E and 0x020F for bank 1). A file without the line leaves the
masks as they are.

``make tables MAP=<file>`` writes one file per live router, named
``tile_X_Y.tbl``, into ``build/tables/<map name>``, with the turn line
first, then the router's own table and its neighbours' tables. The build
is small unless ``BUILD=large`` is given, which sets the rectangle count
that the tables must fit. ``tests/maps/dead3.tbl`` is the file that
``make tables MAP=tests/maps/dead3_4x4.map`` writes for the router at
column 2 of row 0 of a 4x4 mesh with the dead tiles (1,1), (2,2) and (0,3).

Simulation with OpenOCD
-----------------------

``make tap`` builds ``dv/tb/tap_mesh``, a 4x4 mesh of the small build
with idle AXI and APB ports, and serves row 0's chain as a remote_bitbang
server on 127.0.0.1:44853. Each bitbang write holds the pins for one core
cycle (``+tck_half=1``), so TCK runs at half the core clock. With
``+tck_half=4`` a write takes four core cycles (TCK at 48 MHz), and with
``+tck_ps=10000`` it takes 10 ns whatever the core clock does, so TCK runs
at 50 MHz. The server stops when OpenOCD quits, when no client connects
within 300 s, when a connected client is silent for 60 s, and at a cycle
limit.

The test ``tap_mesh`` in ``make test`` starts the bring-up command above
itself against a free port, passed in ``LNY_BITBANG_PORT``. It follows the
chain from the pins with its own model of the controller and checks that
``lny_idcode`` read the IDCODE of each router alone. It reads every word of
the shadow bank of each router of the row over APB and compares router 2
with the table file (the first word only where the entry is valid) and
the others with zero, and checks that COMMIT_LO, COMMIT_HI and COMMIT_ARM
with 0x9C40 reached the time block of every router. With ``+commit`` it
also requires OpenOCD to exit without an error and every router of the
row to change its epoch exactly once, in the cycle whose time is 0x9C40.
It prints the TCK cycles of the session (OpenOCD's own examination of the
chain included), the CFGACC scans and WAIT answers of each router, and
the cycle of each router's arm.

The time base counts from reset, so the fixed T of 0x9C40 works only for
a session that starts at reset and arms every router before time 39,936,
the last time that leaves the 64 cycles the arm needs. The CI run
(``make test TEST=tap_mesh``) stops the clocks of the other three rows
(``+quiet_rows``) and runs TCK at half the core clock. Its session takes
8,903 TCK cycles and ends at core cycle 18,141, and 58 of the 118 scans to
router 2 answer WAIT and are repeated. At 50 MHz (``+quiet_rows
+tck_ps=10000``) nothing answers WAIT, and the session takes 5,151 TCK
cycles, 60 CFGACC scans to router 2 and 4 to each other router. Router 3
is armed at time 39,809, only 127 cycles before the last arm time, and
all four routers commit at 0x9C40. This run is in ``runs.long``. At
48 MHz (``+tck_half=4``, every tile clocked) the same session arms
router 3 at time 41,465, which the router refuses.

A real bring-up starts long after reset, so it sets the time base first,
reads the time and commits at a later T::

  openocd -f tests/openocd/chain4.cfg -c "lny_idcode; lny_flood 1; lny_load_table 2 tests/maps/dead3.tbl; lny_commit [expr {[lny_time 1] + 0x4000}]; shutdown"

The lead must cover the rest of the session after the time is read, about
1,100 TCK cycles or 8,500 core cycles at 50 MHz. On a chip the debugger
adds its own delay between scans, so a far larger lead is normal there,
for example 2^20 cycles (2.7 ms at 384 MHz). If the lead is too short,
the routers refuse the arm and ``lny_commit`` fails, so nothing commits
at a wrong time.

``tap_mesh`` runs this command with ``+timed``, which also releases the
tiles from reset one cycle apart, so that their times agree only after the
flood. Its entry in ``runs.long`` clocks every tile and runs TCK at
50 MHz, and with ``+commit`` it requires every tile's time to be valid
after the flood, the commit words of every router to hold the time that
router 1 answered plus 0x4000, and each router of the row to change its
epoch exactly once, in the cycle whose time is that T and within one
cycle of router 0. Two more entries of ``runs.long`` clock every tile
with TCK at 48 MHz and do not judge the commit.
