# Linyi-NoC

Linyi-NoC is a fault-tolerant mesh router subsystem for wafer-scale
accelerators. Every compute tile holds one `lny_router`: a five-port
router with mesochronous links, table-driven routing around dead tiles and
links, a time-slotted traffic class with exact hop latency, a wafer-wide
time base, an AXI4 network interface, and JTAG and APB4 configuration.
`lny_mesh` joins up to 128 by 128 tiles wire for wire.

```
                 N link                       lny_router (one per tile)
                   |                 +-------------------------------------+
          +--------+--------+        |  lny_link x4 (TX replay, CRC,       |
 W link --+   lny_switch    +-- E    |   training, remap)                  |
          |  in / route /   |        |  lny_meso x4 (crossing, pad)        |
          |  guard / alloc  |        |  lny_switch (lny_in, lny_route,     |
          |  / tdm / xbar   |        |   lny_guard, lny_alloc, lny_tdm,    |
          +--------+--------+        |   lny_xbar)                         |
                   |     |           |  lny_time (time base, commit)       |
                 S link  | local     |  lny_ni (AXI4 sub and manager, ROB, |
                         |           |   scheduled stream)                 |
                         |           |  lny_cfg (TAP, APB4, counters, log) |
                         |           +-------------------------------------+
               +---------+---------+
   core AXI4 --+      lny_ni       +-- AXI4 to tile SRAM
 scheduled  ---+                   |
               +-------------------+
```

## Features

- Two builds from one configuration struct (`lny_pkg::CFG`): large (7-bit
  coordinates, 256-bit flits, 7 VCs, 64-flit input buffers, 32 exception
  rectangles, 128 slot entries) and small (5-bit coordinates, 128-bit
  flits, 5 VCs, 32-flit buffers, 8 rectangles, 32 slot entries). The small
  build is selected by `rtl/lny_small.f`, which adds the define
  `LNY_BUILD_SMALL` to the large file list.
- Links with a 16-bit CRC and sequence number per word, go-back-N replay
  from a 32-flit buffer, positional acknowledgments, link-down after a
  programmed retry count, an optional retrain after a programmed number of
  CRC errors, spare-wire remap at training, a training time-out that
  takes a stalled link down, and a latency pad that makes link latency
  exactly L (4 to 16 cycles).
- Three-stage switch (input, allocate, traverse) with shared input
  buffers, lookahead routing through two table banks, XY on a table miss,
  a dead-neighbour mask, escape VCs with a per-class turn mask, and a guard
  that drops, answers and logs violating packets.
- Scheduled class: per-output slot tables in two banks, slot counters
  started by a bit-serial remainder unit, a two-cycle bypass for flits on
  their slot, demotion of the others, and a scheduled stream port between
  the tile core and the network interface.
- Time base: a 64-bit time set by a sync flood from a root router, pads
  adjusted so that every link's time of flight is exactly L, and a
  two-bank table commit at a programmed time T with drain and release.
- AXI4 network interface with 64 read and 64 write tags, a 1,024-beat
  reorder buffer, per-ID ordering, 64-bit fetch-add and compare-swap on
  AWUSER, an end-to-end timeout and 8-bit tag generations.
- Configuration by JTAG (IEEE 1149.1 TAP with IDCODE, BYPASS and a
  48-bit CFGACC register with posted reads) and APB4 on one register
  bus, per-router counters and an error log of the last 16 events.

The specification is in `doc/`, starting with `doc/interface.rst`. The C
register header is `sw/lny_regs.h`.

## Usage

```
make lint test elab ci-mutants # what CI runs, both builds
make lint test elab BUILD=large
make test TEST=link BUILD=small
make test TEST=mesh RUNS=long  # 4x4 and 8x8 mesh runs, outside CI
make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11
make sim MESH=8x8 TRAFFIC=uniform LOAD=0.9 SCHED=tests/sched/ring64.slt
make saturation                # 8x8 sweep, fault-free against dead3.map
make tap                       # 4x4 mesh serving remote_bitbang to OpenOCD
make model                     # protocol models, outside CI
make synth SYNTH_TOP=lny_router
make latency                   # zero-load router latency
```

With `make tap` running, the bring-up command of the requirements works as
typed:

```
openocd -f tests/openocd/chain4.cfg -c "lny_idcode; lny_load_table 2 tests/maps/dead3.tbl; lny_commit 0x9C40; shutdown"
```

`make test` prints one line per run and closes with `N passed, N failed`.
Test inputs written by the project are in `dv/tests/cases/`, which
`tests` points to. The team's synthesis, layout, simulation and
equivalence tools are named only in `tools/`, whose README says which
tool runs each step.

## Status

All units are built and joined in `lny_router` and `lny_mesh`. `make test`
runs the unit testbenches of the library, the configuration unit and its
counters, the TAP (a four-TAP chain against a reference TAP model), the
switch with the scheduled bypass, the slot unit's remainder unit, the link
pair, the time base, the network interface and its scheduled path, on both
builds. At the mesh level it runs:

- a 2x2 large mesh built flat from `lny_mesh`: AXI traffic, bit flips,
  stuck wires, a killed link, a tile reset with traffic through the tile
  once its neighbours' link masks are cleared, reads answered after their
  source's reset (dropped at the masked neighbours, never completing the
  new reads that reuse their tags), time sync, commits at T with
  packets straddling it, a released bank (dropped, answered and logged), a
  tile reset in mid-flood, scheduled traffic at L = 4 and 16 (also with a
  schedule that leaves the scheduled reservation no slack) with the
  delivery order of every flow checked, demoted scheduled flits (a withheld
  slot and late handovers) against the counters, scheduled flits
  across a commit, a core reset in mid-schedule, a wire stuck in mid-traffic
  that the CRC-error limit retrains, answers arriving after the NI's
  timeout, and the flit counters against the testbench's own counts;
- a 4x4 large mesh built with a testbench tile as a hierarchical block:
  AXI traffic, ordering, bit flips, stuck wires, a killed link, and phase
  drift past half a cycle with a keep retrain on both ends;
- an 8x8 small mesh with three dead tiles and two dead links
  (`dead3_link2`), AXI traffic;
- the OpenOCD bring-up command against a 4x4 small mesh.

CI (`.ci/run`) runs `make lint test elab ci-mutants`. `make model`,
`make saturation`, `make sim` and the runs of `dv/tb/mesh/runs.long` are
outside CI. `make pnr`, `make coverage` and `make formal` are not built.

## Measured results

Only figures measured by a make target are listed. Synthesis figures are
from the synthesis tool's own timing at the ASAP7 slow corner with ideal
clocks, before placement (see `doc/timing.rst`). In the scheduled runs the
testbench also checks that every flow's flits reach each router and the
destination in launch order, and counts the best-effort requests that the
cores present and the NIs take while the scheduled flits run.

| figure | target | measured | make target |
|---|---|---|---|
| zero-load router latency, input to output boundary | 3 cycles | 3 cycles on every port pair and VC, both builds | `make latency` |
| link latency | exactly L, 4 to 16 | exact at L = 4, 8 and 16 over phase steps, both builds | `make test TEST=link` |
| single-VC link throughput | full rate with the shared pool | 100 % at L = 4 and 16 with the shared pool; 18.2 % (L = 4) and 8.7 % (L = 16) with the two reserved credits alone, both builds | `make test TEST=link` (test `throughput`) |
| NI read round trip covered at full rate by 1,024 beats | about 1,080 cycles | 1,083 cycles (99 % at 1,093) | `make test TEST=ni` (test `throughput`) |
| NI manager throughput with one request in five an atomic | | 96.9 % (large) and 92.2 % (small) of the same stream without atomics | `make test TEST=ni` (test `mixed`) |
| scheduled hop latency, 2x2 mesh at L = 4 under full best-effort load | exactly 2 + L | 6 cycles on all 636 hops of 424 flits, no variation; a best-effort request presented in every core cycle, 0.0731 taken a cycle per tile (lowest 0.0511) | `make test TEST=mesh` (test `sched_exact`) |
| scheduled hop latency, 4x4 large mesh at L = 16 under full best-effort load | exactly 2 + L | 18 cycles on all 4,422 hops of 2,144 flits; a request presented in every core cycle, 0.0589 taken a cycle per tile (lowest 0.0368) | `make test TEST=mesh RUNS=long` (`sched_exact`, seed 45) |
| scheduled hop latency, 8x8 small mesh, L = 8, uniform best effort at load 0.9, four tile phases | exactly 2 + L | 10 cycles on all 11,808 hops of 4,608 flits, none demoted; a request presented in 99.96 % of core cycles, 0.0248 taken a cycle per tile | `make sim MESH=8x8 TRAFFIC=uniform LOAD=0.9 SCHED=tests/sched/ring64.slt` (as typed, 9 minutes with the build) |
| scheduled hop latency, 8x8 small mesh at L = 4, a random clock phase per tile, wire flights of 60 to 300 ps, best effort at the full injection rate | exactly 2 + L over at least 10,000 flits | 6 cycles on all 26,896 hops of 10,496 flits, 0 deviations, none demoted, none late, order kept; a request presented in 100 % of core cycles at every tile, 0.0227 taken a cycle per tile (lowest 0.0097), 796 s | `make test TEST=mesh RUNS=long` (`sched_exact`, seed 41) |
| the same at L = 16 | exactly 2 + L over at least 10,000 flits | 18 cycles on all 27,224 hops of 10,624 flits, 0 deviations, order kept; a request presented in 100 % of core cycles, 0.0143 taken a cycle per tile (lowest 0.0054), 842 s | `make test TEST=mesh RUNS=long` (`sched_exact`, seed 42) |
| scheduled flits across a commit, 8x8 small mesh, a phase per tile | every hop 2 + L, each flit on its own epoch's bank | 15,220 flits with 0 deviations and order kept, 100 of them crossing the commit, first new-epoch launch at T + 3, 64 routers flipping at T (1,303 s) | `make test TEST=mesh RUNS=long` (`sched_commit`, seed 43) |
| core reset of one tile in mid-schedule, 8x8 small mesh, a phase per tile | passes: flows that avoid the tile exact, scoreboard clean, an access in the first cycle after reset | passes with 4,000 and 12,000 flits (28 and 30 minutes); 98 and 321 flits crossed the tile after its neighbours' masks were cleared; on the RTL before the link's link-down-cycle fix | `make test TEST=mesh RUNS=long` (`sched_reset`, seed 44) |
| the requirements' 8x8 command, three dead tiles and two dead links | passes | 3,050 transactions on 61 tiles with the scoreboard and memory check clean, 7,907 cycles, 18 minutes on a loaded machine | `make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11` (run as its binary with the same options) |
| largest counter difference, 2x2 mesh, after sync and after a retrain | at most one cycle | one cycle | `make test TEST=mesh` (test `time_sync`) |
| largest counter difference, 8x8 small mesh with a random clock phase per tile, after sync and after a forced retrain of inner link 9 E | at most one cycle | one cycle over 64,000 samples in 1,000 cycles, both times, on seeds 31 and 32, and over 61,000 samples on seed 33 with `dead3.map`; seed 31 repeated with the same figures after the time count was split into halves | `make test TEST=mesh RUNS=long` (`time_sync`, seeds 31 to 33) |
| largest counter difference, 8x8 small mesh, after one tile's reset in mid-flood | at most one cycle | one cycle on seeds 34, 64 and 65 | `make test TEST=mesh RUNS=long` (`time_reset`, seed 34; seeds 64 and 65 run as the binary with `+seed`) |
| commit at T, 2x2 mesh | same time value at every router | every router flips its epoch in the cycle whose time is T | `make test TEST=mesh` (test `commit_time`) |
| commit under best-effort traffic, 4x4 large mesh | no loss, duplicate or misdelivery | scoreboard clean, 16 routers flip at T, 2 packets straddle T, 4 same-ID write pairs in order, a timed-out write answered | `make test TEST=mesh RUNS=long` (`commit_straddle`, seed 36) |
| commit under best-effort traffic, 8x8 small mesh, a phase per tile | no loss, duplicate or misdelivery | scoreboard and memory check clean on seeds 37, 46 and 47: 64 routers flip at T, 15 to 32 packets straddle T, 4 same-ID write pairs in order (about 24,000 cycles and 31 to 40 minutes each) | `make test TEST=mesh RUNS=long` (`commit_straddle`, seeds 37, 46, 47) |
| commit at T, 8x8 small mesh, a phase per tile | same time value at every router | all 64 routers flip at T, largest counter difference 1 across the commit | `make test TEST=mesh RUNS=long` (`commit_time`, seed 35) |
| phase drift past half a cycle, 4x4 large mesh | retrain, scoreboard clean | one keep retrain on each end at 33 steps, nothing lost | `make test TEST=mesh` (test `drift`) |
| saturation throughput with `dead3.map` against the fault-free mesh, 8x8 small | 70 % or more | 52.0 % (seed 21: 1.100 against 2.115 transactions per cycle), 53.3 % (seed 22) | `make saturation` |
| OpenOCD bring-up command on a four-router chain | works as typed | four IDCODEs read, router 2's shadow bank holds the file's table, all four routers commit at 0x9C40 | `make test TEST=tap_mesh` |
| link retry model | no error | no error, 901,705 states, 68 s on four threads (166 s loaded) | `make model` |
| table-commit model | no error | no error, 1,356,786 states, 20 s on four threads (loaded) | `make model` |
| worst slack, `lny_link` large | 0 or better at 384 MHz | +211 ps | `make synth SYNTH_TOP=lny_link BUILD=large` |
| worst slack, `lny_switch` large, with the slot unit | 0 or better at 384 MHz | -36.8 ps (231,981 cells), in the allocate stage into the request select `u_in.request_moved_q` | `make synth SYNTH_TOP=lny_switch BUILD=large` |
| worst slack, `lny_ni` large | 0 or better at 384 MHz | +24.1 ps alone; -174 ps on the same RTL before the scheduled credit priority (one constant), so the margin is within the spread of runs | `make synth SYNTH_TOP=lny_ni BUILD=large` |
| worst slack, `lny_time` large | 0 or better at 384 MHz | -3.8 ps (one endpoint, the sync's 64-bit distance) | `make synth SYNTH_TOP=lny_time BUILD=large` |
| worst slack, `lny_tdm` large | 0 or better at 384 MHz | +426 ps | `make synth SYNTH_TOP=lny_tdm BUILD=large` |
| worst slack, `lny_cfg` large | 0 or better at 384 MHz | +702 ps | `make synth SYNTH_TOP=lny_cfg BUILD=large` |
| worst slack, `lny_router` large, whole tile | 0 or better at 384 MHz | -22.7 ps (530,611 cells, 4 failing endpoints, all in the switch's allocate stage) | `make synth SYNTH_TOP=lny_router BUILD=large` |
| worst slack, `lny_router` small, whole tile | 0 or better at 384 MHz | -26.3 ps (317,164 cells, 18 failing endpoints, all in the switch), on the RTL before the link's link-down-cycle fix | `make synth SYNTH_TOP=lny_router BUILD=small` |

## Known issues

| item | reason |
|---|---|
| protection against packets from before a tile reset rests on software and on a packet lifetime bound | after a core reset the NI restarts its tags at generation zero, so a response to a request from before the reset could complete a new request with old data (seen in the 8x8 `sched_reset` run, seed 44, before the fix). The neighbours' link mask bits now make their ports toward the tile dead until software clears them (`doc/ni.rst`, Reset), and the 2x2 `stale_response` run fails without that and passes with it. Software must wait the drain interval before clearing the masks. The mesh tests wait TIMEOUT after the tile's bring-up and never program the drain interval, and nothing in the RTL makes a packet leave the mesh within that time: an SRAM that held a read longer, or a write from before the reset delivered late, would defeat the fence. A design review of the fix (from the documents, after it was built) rated this high and proposed a reset-proof tag check (an incarnation value in every head, or generations seeded at bring-up); not done |
| a packet that chose a port before its mask bit rose can still leave on it | the dead mask is applied when a head arrives, so a head that chose the port earlier and waits for an output VC held by another packet can be granted after the link has retrained, while the mask is still set. Found by the design review, not reproduced; the switch test `masked` changes the mask only while no packet names the port |
| a link-down without a tile reset leaves the port dead until software clears its mask | every link-down sets the mask, so a link that goes down on its retry limit and retrains carries no traffic until software waits the drain interval and clears the mask (`doc/link.rst`). No mesh test brings a link down and back, and no test resets a tile during a keep retrain of its links |
| under the scheduled order rule one demotion holds back the later scheduled flits of its input until it leaves | on an output whose reservation has no slack, a single missed bypass credit can then demote a run of flits. The no-slack schedule (`alternate4.slt`) failed this way until the NI returned the scheduled VC's ejection credit first, and now passes. Under full best-effort load a late flit waited about 30 cycles for its grant in a development run of `sched_demote` and demoted 18 on-time flits of other flows behind it, as `doc/slots.rst` allows. Why such flits wait that long was not traced |
| the scheduled target's best-effort rate is printed, not checked | `sched_exact` counts the requests that the cores present and the NIs take, but no run fails on a low rate, because the requirements give no best-effort figure for it |
| the 8x8 reconfiguration runs use a 6,000-cycle NI timeout | their own load saturates the 8x8 small mesh, and with the 1,500-cycle timeout of the smaller meshes an atomic was answered, two hops short of its source, after the timeout had ended it (traced hop by hop). After a timeout across a commit a core's writes and atomics are held until the old bank is released, so one write waited about 7,000 cycles from its creation |
| the 8x8 mesh targets are measured outside `make test` | they take 18 to 30 minutes each on this machine. CI runs one 8x8 small AXI run |
| 8x8 time-base target may be missed on other seeds | seeds 31 to 33 give a largest difference of one cycle. The error bound of `doc/time.rst` needs a gap of about 1/8 cycle around the root's cut, and random tile phases leave widest gaps of 0.06 to 0.09 cycle in seeds 31 to 35, so a largest difference of 2 is possible. The mesh tests also keep the two directions of a link within 20 ps of flight (`+flight_skew=20`), because the bound grows with half their difference at every hop |
| saturation throughput with three dead tiles is 52 % of the fault-free figure, against 70 % | after two attempts (root of the escape tree chosen by table size, 29.6 %; by the load of the busiest escape link, 52.0 %). Ordered requests (writes and atomics, about half the mix) take only the up*/down* escape route, whose busiest link carries 310 routes against 128 for XY on the fault-free mesh. The test runs in `make saturation`, not in `make test`, because it takes about 14 minutes after the build |
| `make saturation` and `make sim` use four tile phases and one wire flight | with a phase per tile the 8x8 mesh ran too slowly to finish. A phase per tile needs the `sim` test's `+tile_phases` plusarg, which the make target does not pass |
| the switch misses 384 MHz by 36.8 ps before placement, the tile top by 22.7 ps (large) and 26.3 ps (small) | every failing endpoint is in the switch's allocate stage, a loop from the registered send through the credit view, the requests and both arbiters to the request select (`u_in.request_moved_q`) and the allocator's level count. The re-pipelined switch took the switch from -365 ps to -44 ps, the scheduled-order fix to -102.5 ps, and registering the allocator masks and the waiting test back to -1.6 ps; the link mask input, which the stage does not read, then gave -36.8 ps, and the same RTL with that input unused -68 ps. Runs of nearly the same RTL spread by up to 200 ps (`doc/timing.rst`). Not attempted again |
| the switch's scheduled tests are not independent of the RTL | the slot model in the switch testbench, with its order rule, was written by the slot unit's designers, and the switch test `masked` uses it too. The mesh checks of scheduled order and demotion were written from `doc/` alone, but were not tried against a planted fault |
| a dead link direction under a CRC-error limit goes down about 1,000 cycles late | every window of CRC errors now counts toward the limit (so that a wire stuck at 1 on a quiet link retrains), so a direction that has really died first starts a keep retrain, which stalls until the 1,024-cycle step time-out (`doc/link.rst`) |
| `lny_ni` alone meets the clock by a margin smaller than the spread of runs | +24.1 ps now, -174 ps one constant earlier (the scheduled credit priority), from the scheduled queue's read pointer through the 64-bit launch-time compare and the injection arbiter into the shared credit count (`u_inject.shared_used_q`). Inside the tile it met in the last runs of both builds, and missed by 0.7 ps (large) in the run before |
| `lny_time` alone misses 384 MHz by 3.8 ps | one path, the 64-bit distance between our time and a sync's time behind the sync pick. The count is now two halves with a registered carry, and the sync's phase is worked out on arrival, so every time-unit endpoint meets inside both tiles (worst +186 ps small, +268 ps large). Splitting the subtract by hand made it worse (-48 ps alone, -120 ps in the tile). A registered pick would add a cycle to the sync path. The commit-time check in `lny_time_regs` also does a 64-bit subtract (+73 ps alone) |
| the flat 2x2 build does not delay the data wires and does not move the phase codes | the drift test therefore runs on the 4x4 build only |
| mesh test `dr1` (4x4) is outside CI | it takes about 7 minutes. Each run sees only 3 to 7 fall-backs at a masked turn, so other seeds may see none |
| flows that share a source NI with a flow through a reset tile may arrive late | `doc/slots.rst` allows it (marked late, never lost). The `sched_reset` test pauses such senders, so the late path through a source NI is not exercised |
| the NI's release of the old bank is local to its router | a timed-out old-epoch write can still land after a newer write if a router on its path has not released yet (`doc/time.rst`) |
| the fix of table-commit counterexample M-6 rests on an assumption | the 64-cycle commit lead must cover a link flight and the wait before a guard check. The model assumes this rather than counting cycles |
| mutants: two rows are waived, and four are marked equivalent | m24 (NI) and m42 (input buffer read address default) are waived, argued by reading the RTL and not proved. m31 (slot unit) and m33 (TAP) are proved equal by a bounded equivalence check of depth 5, m15 and m23 (link, meso) by a bounded check of depth 5 from reset (`dv/scripts/prove_mutant`), with an argument in the table. Depth 5 proves little for m15, whose counter matters only after 64 cycles. m32 (TAP) survives the TAP testbench, so the TAP's rows are not in CI |
| the 2x2 mesh runs are the only simulation of `lny_mesh` itself | the 4x4 and 8x8 builds wire parameter-free tile wrappers around the router in the testbench, because a hierarchical block cannot take `lny_router`'s type parameters. The TAP mesh bench keeps a wrapper of its own |
| `tap_mesh` in CI runs TCK at half the core clock and stops the clocks of the three other rows | the bring-up command must arm the commit before time 0x9C40, and at a TCK near 50 MHz the session outlasts it. The run at the real TCK is in `runs.long` and was not run |
| an Update-DR that arrives while the TAP side of the handshake is still in core reset is dropped | the next capture answers OK with zero data, so a debugger cannot tell that the access was lost |
| counters are compared with the mesh testbench's own counts only for flits, drops, time-outs and demotions, on a 2x2 mesh | CRC errors, rewinds and retrains have no independent count in the testbench. `doc/regs_count.rst` counts a mesh flit on `tx_valid` and `tx_ready`, while the link accepts flits for two cycles after `tx_ready` falls, and the test counts every presented flit, so the two could differ under back-pressure |
| scheduled densities of the small build at L = 16 | the bypass credit loop is L + 9, so the small build holds a full-rate schedule only up to L = 13 and 88 % at L = 16. Derived in `doc/slots.rst`, not measured |
| demotion events go to the error log | a stream of demoted flits can fill the 16-entry log |
| the error log stamps entries with a local 32-bit cycle count | not with the 64-bit time base |
| the hierarchical mesh build can race on a block's precompiled header or archive | `dv/scripts/run_tests` builds once more on exactly those failures |
| register-file macro behaviour is assumed | `lny_ram` relies on the macro holding its read data between reads, an active-high write mask and old data on a read-write collision, which the Liberty files do not state |
| CI takes about 32 minutes, against the aim of ten | a fresh-clone `.ci/run` took 32 min 8 s on an otherwise idle machine (249 runs and 30 mutant rows, both builds). The mesh builds and the mutant runs take most of it |
| `make pnr`, `make coverage` and `make formal` fail with "not built yet" | not written |
