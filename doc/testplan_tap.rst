TAP test plan
=============

The TAP testbench (``dv/tb/tap``) places four ``lny_cfg`` instances in one
row chain, TDI entering tile 0 and TDO leaving tile 3, as ``lny_mesh``
wires a row. Every tile runs its own 384 MHz core clock with a random
phase, and the testbench drives TCK at 50 MHz from its JTAG driver, so TCK
has no fixed relation to any core clock. Each of the seven register-bus
ports of every tile has a target model, and each tile has an APB manager.
The testbench was written from the TAP, configuration unit and interface
specifications and the port list of ``lny_cfg`` only.

Tile 0 keeps the default IDCODE parameters. Tiles 1 to 3 set
``IdVersion`` to 3, 4 and 5, so a chain with TAPs out of order or an
IDCODE taken from the wrong tile shows up.

Components
----------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``tap_pkg.sv``
     - the controller's transitions from the standard, the CFGACC word
       layout, the bit-level model of one TAP and of the chain, and the
       log of register-bus accesses
   * - ``tap_env_pkg.sv``
     - the JTAG driver (TCK cycles, state navigation, IR and DR scans,
       scans with a stay in Pause-DR) and the CFGACC checker
   * - ``tap_target.sv``
     - register-bus target with the behaviour of the ``cfg_apb`` models
       (error on word offset 0xE of every 16, no answer on offset 0x3F of
       every 64, an answer one cycle too late on 0x3C), a random or forced
       latency fixed when an access starts, and a log entry for every
       access it answers or loses
   * - ``tb_tap.sv``, ``tb_tap_apb.svh``, ``tb_tap_tests.svh``
     - the chain, clocks and resets, the APB manager with its checks, and
       the tests

The reference model
-------------------

The chain model steps every TAP's controller, instruction register and
data register on each TCK cycle and predicts TDO before each rising edge.
Its transitions, the Capture-IR pattern, the IDCODE layout and bypass
chaining follow the reference document "JTAG and SWD: how
microcontroller debug works", sections "The TAP state machine",
"Instructions and registers" and "Chip chains".
The driver compares every bit of TDO with it, in every state, so a wrong
transition, a wrong register length or a wrong capture shows up at the
next scan. TDO must be low outside Shift-IR and Shift-DR. The simulator
has no unknown value, so the model marks the bits of a CFGACC capture
with a mask and never compares them. The CFGACC checker judges those
bits at transaction level.

The CFGACC checker keeps, for every TAP, the access in flight, FAULT, the
read data of the last access and the register contents (SCRATCH,
TAP_STATUS and every word the target models hold). It takes each
capture and each Update-DR as the edge passes, and matches every logged
bus access to the TAP access or the APB transfer it belongs to. An access
that nobody started, or one started once and seen twice, fails the test.

A capture must answer WAIT while the unit has not answered, may answer
WAIT for four TCK cycles after the answer (the bound of the TAP
specification), and must answer OK or FAULT after that. For the global
block and for a parity error the answer cannot be seen at a port, so WAIT
is allowed for 120 core cycles plus four TCK cycles after the update,
which covers an APB access that holds the bus for its full 64-cycle
time-out. OK or FAULT and the read data then follow from the model. The TAP logic
is taken to see a core reset at the second rising edge of TCK after it
starts, and to take Update-DR again from the fourth after the release, as
specified. The checker keeps its state from just before each core reset.
A capture at one of the first two rising edges of a reset, and one taken
before the reset but checked after it, is judged against that state, and
one that gives the owed answer leaves LOST as it was before the reset.
The capture at the second rising edge may also answer WAIT, because the
TAP waits on the first synchronizer stage. A later capture must answer
WAIT with zero data until the release, and an Update-DR after the start
and before the fourth rising edge after the release must not be
performed and must set LOST. TRST_N clears the model's read data, and an
access in flight across TRST_N is answered with zero data.

Background APB traffic goes to the link block (0x0100 to 0x01FF), which
the TAP tests leave alone, and every APB answer is checked against the
same register contents.

Timing of the same-cycle test
-----------------------------

The test ``tap_apb_same_cycle`` first measures, with each master alone,
the core cycle in which the unit sees the write, counted from a reference
edge. The Update-DR falling edge sits at a random offset in the core
period. It then launches both writes so that the APB write arrives three
cycles before to three cycles after the TAP write, to a unit's register
and to SCRATCH, and reads each register back over APB and over the TAP.
The expected order and value come from the specification (APB first on a
tie), and the measured arrival difference is checked against the arrival
rules of the TAP specification.

Answer time
-----------

The test ``answer_time`` makes an access, spends n TCK cycles in
Run-Test/Idle (n = 0 goes from Update-DR straight to Select-DR-Scan) and
then makes the next CFGACC scan, for n = 0 to 7. Each n runs eight times
with SCRATCH and eight times with a register of a unit whose target
answers within three cycles, a read or a write at random, each time after
a random delay that moves TCK against the core clocks. For the unit the
checker knows the answer time from the target, and a capture four TCK
cycles or more after it must answer OK or FAULT. The global block's
answer cannot be seen at a port, so for SCRATCH the bound is the fourth
TCK rising edge after the Update-DR, that is n = 1, which the
specification gives at 384 MHz and 50 MHz. The answer and its data are
judged by the CFGACC checker. The run prints the OK or FAULT and WAIT
counts for each n and each kind. The bench runs TCK at 50 MHz only, so
no other clock ratio is tested here.

Core reset at every TCK phase
-----------------------------

The test ``reset_edges`` starts a core reset at every half TCK cycle from
three cycles before to two cycles after an Update-DR falling edge, and
the same around a Capture-DR rising edge, and one picosecond either side
of every edge in that span, with TCK running. The access under test is a
write or a read of a unit's register whose target answers within three
cycles, and the reset lasts up to four core cycles or, in a quarter of
the rounds, up to 60. The test bypasses the CFGACC checker and judges at
the pins, with the target log as the record of what was performed. An
access answered OK must have been performed exactly once, and a read
answered OK must return the data the target gave. No access may be
performed twice, and every answer must be OK, WAIT or FAULT. The run
prints how many answers were OK and how many FAULT, and fails if the
Capture-DR sweep never saw both OK and FAULT or the Update-DR sweep never
saw FAULT.

The TAP reads the core reset through one synchronized copy because flops
that read it through separate paths could take different values at the
same TCK edge. Its capture also waits on the first stage of that copy,
because the core reset clears the acknowledge, which the acknowledge
synchronizer could show as a completion one edge before the copy shows the
reset. These races lie inside one edge. A zero-delay simulation evaluates
every flop at an edge with the same values, so it does not show them. What
``reset_edges`` can show is a wrong answer that needs no race, such as a
capture that answers OK with read data that the reset has already cleared.

The structure is checked by reading the RTL and by assertions in
``lny_cfg_tap``, which run in every simulation of the TAP. The TCK flops
of ``lny_cfg_tap`` take the core reset as follows.

.. list-table::
   :header-rows: 1

   * - flops
     - view of the core reset
   * - ``u_handshake_rst``
     - the core reset itself, as an asynchronous reset
   * - ``request_q``
     - cleared at once by ``handshake_rst_n``, the output of
       ``u_handshake_rst``
   * - ``u_live_sync``
     - ``handshake_rst_n`` as data, through two stages, whose first
       stage comes out as ``live_first`` and second as
       ``handshake_live``
   * - ``u_acknowledge_sync``, ``u_core_ready_sync``
     - the core side's acknowledge and ready as data, which the core
       reset clears
   * - ``answer_data_q``, ``answer_fault_q``
     - the core side's answer flops, which the core reset never touches,
       as data while an access is in flight, the sticky FAULT as data
       after TRST_N, and ``handshake_live``
   * - ``issued_q``
     - ``handshake_live``, and ``request_q`` as data while it reloads
   * - ``busy_q``, ``accepted_q``, ``lost_q``, held fields
     - ``handshake_live`` only
   * - ``dr_q``, ``capture_wait_q``, ``delivered_q``
     - ``handshake_live`` and ``live_first``, through the capture's
       answer
   * - ``state_q``, ``ir_shift_q``, ``ir_q``, ``tdo_q``, ``reload_q``
     - none

The assertions in ``lny_cfg_tap`` check that the copy of the answer does
not change at an edge at which the live copy is high and no access is in
flight, that its read data changes only for an access accepted since
TRST_N, that a capture answers OK or FAULT only from the copy, only with
both stages of the live copy high, the core side ready and no access in
flight, and that ``issued_q`` is loaded after TRST_N while the controller
is still in Test-Logic-Reset. In ``lny_cfg_tap_core`` an assertion checks
that the answer flops change only in a cycle in which the acknowledge
toggles. They do not show that the live copy is the only path from the
reset, which is checked by reading the RTL.

Plusargs
--------

.. list-table::
   :header-rows: 1

   * - plusarg
     - meaning
   * - ``+test=NAME``
     - one of the tests in :doc:`testplan` (default ``cfgacc``)
   * - ``+seed=N``
     - seed of the phases, addresses, data and timing

What is not checked
-------------------

The model samples TDO just before each rising edge of TCK, so the exact
moment TDO changes after the falling edge is not checked. The value of
TAP_STATUS read over APB while a TAP access is in flight is not checked.
The testbench collects no coverage yet, and the transitions of the
controller are counted by the driver only.
