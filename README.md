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
  a dead-neighbour mask, escape VCs with a per-class turn mask, a
  programmed escape wait before an adaptive head falls back to the escape
  VC, and a guard that drops, answers and logs violating packets.
- Scheduled class: per-output slot tables in two banks, slot counters
  started by a bit-serial remainder unit, a two-cycle bypass for flits on
  their slot, demotion of the others, and a scheduled stream port between
  the tile core and the network interface.
- Time base: a 64-bit time set by a sync flood from a root router, pads
  adjusted so that every link's time of flight is exactly L, and a
  two-bank table commit at a programmed time T with drain and release.
- AXI4 network interface with 64 read and 64 write tags, a 1,024-beat
  reorder buffer, per-ID ordering, 64-bit fetch-add and compare-swap on
  AWUSER, an end-to-end timeout and 8-bit tag generations. Writes and
  atomics go adaptive like reads unless they follow another of their AWID
  to the same tile, and a write that must wait for one of its AWID and
  tile is parked so that other writes pass it.
- Configuration by JTAG (IEEE 1149.1 TAP with IDCODE, BYPASS and a
  48-bit CFGACC register with posted reads) and APB4 on one register
  bus, per-router counters and an error log of the last 16 events.

The specification is in `doc/`, starting with `doc/interface.rst`.
`doc/integration.rst` says how a chip places the tile and brings a mesh
up. The C register header is `sw/lny_regs.h`.

## Usage

```
make lint test elab ci-mutants formal # what CI runs, both builds
make lint test elab BUILD=large
make test TEST=link BUILD=small
make test TEST=mesh RUNS=long  # 4x4 and 8x8 mesh runs, outside CI
make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11
make sim MESH=8x8 TRAFFIC=uniform LOAD=0.9 SCHED=tests/sched/ring64.slt
make saturation MAP=tests/maps/dead3.map ESCAPE_WAIT=15  # 8x8, fault-free against MAP
make tables MAP=tests/maps/dead3.map      # one table file per router
make tap                       # 4x4 mesh serving remote_bitbang to OpenOCD
make model                     # protocol models, outside CI
make formal                    # proofs of dv/formal
make coverage                  # line and branch coverage, outside CI
make synth SYNTH_TOP=lny_router
make pnr                       # layout on ASAP7, then equivalence and the gate-level run, outside CI
make equivalence               # routed netlists against the RTL
make gls GLS_STAGE=synth       # gate-level run of the small router from X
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

This tree is release 1.0 with later changes. Every router now answers
IDCODE with version field 0x2 (`doc/tap.rst`), but the release 1.1 runs
(every command as typed and every entry of `runs.long` on this RTL) have
not been made. Since release 1.0, writes and atomics go adaptive unless
order is needed, the switch has an escape wait, the link crossing leaves
more room for the clock trees, the link transmitter's resume no longer
replays an acknowledged word, a scheduled flit toward a dead port is
dropped as `doc/slots.rst` now says, the reads past an array's end are
guarded, the link's early valid at a pad of 0 comes from registers, the
NI returns the request escape VC's credits as its flits arrive, the
NI takes no AW while its ordering decision is stopped on a full park
buffer, a training side advances only on the neighbour's last ready, a
router takes every changed sync of its generation from its parent after
a retrain, the NI counts the local input's reservations from RESERVE,
the TAP sees the core reset through one synchronized copy and answers
from its own copy of each result, and synthesis keeps its margin on every
clock and path bound. After that, RESERVE refuses 0 on every request and
response VC, a sync carries the sender's hops from the root so that a
router whose parent link went down takes a parent again, and the TAP
answers a capture at the first edge after the synchronized acknowledge
again, from a core-side answer that the core reset cannot change. Since
then a router that loses its parent queries its neighbours and, once all
have answered, takes any neighbour that offers hops, so it follows every
retrain while its old parent link stays down, and the TAP's live copy of
the core reset is an `lny_sync` again, which brings out its first stage. The misses against the requirements' figures are in the known
issues below.

The requirements' commands were run as typed on a fresh clone of the
release, on five cores of an 8-core machine that other jobs kept loaded.
Of these, `make synth` and `make pnr` were run again on a fresh clone of
the final RTL, and the 8x8 command on earlier RTL (last row):

| command | result | time |
|---|---|---|
| `make lint test elab BUILD=large` | 170 passed, 0 failed; lint and elaboration pass | 1,278 s |
| `make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11` | 1 passed | 1,986 s (782 s build, 1,203 s run) |
| `make sim MESH=8x8 TRAFFIC=uniform LOAD=0.9 SCHED=tests/sched/ring64.slt` | passes | 469 s, the 8x8 build taken from the compiler cache |
| `make tap`, then the OpenOCD command below | four IDCODEs, the table written, all four routers armed | 1,003 s for `make tap` (251 s build), 747 s for the OpenOCD session |
| `make synth`, then `make pnr` | both pass. `make pnr` lays out the small router whole and the large router unit by unit (`lny_link`, `lny_meso`, `lny_switch` with the slot unit, `lny_ni`, `lny_time`, `lny_cfg`), because the large router is past 40,000 cells; every top has every net routed, no DRC violation, setup and hold met at both corners and no gap in its constraints, and every crossing read keeps its margin, the large router's early flit read by the sum of its parts in `lny_link` and `lny_switch`, which leaves out the wire between them (`doc/timing.rst`, Layouts after release 1.0, and known issues). It then proves all seven routed netlists equal to their RTL and runs the gate-level test on the small router's synthesized netlist. `make -j2 pnr` on another fresh clone passed with the same figures. No ECO or metal change was made, so no such script is in the tree | 1.6 min for `make synth` and 44.3 min for `make pnr` (31 min of layouts, 9.7 min of equivalence, 3.4 min of gate-level run) on 8 cores with nothing else running. `make -j2 pnr` took 32.2 min on a clone of a commit with the same RTL and layout settings but for the report's share lines, beside another run |
| `make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11`, again | 1 passed: 3,050 transactions, memory and order checks clean, 26,700 cycles. Run with the adaptive writes and the escape wait, before the NI took its epoch at the handshake and before the link and slot-unit changes | 1,968 s (425 s build, 1,543 s run), with NPROC=2 |

All units are built and joined in `lny_router` and `lny_mesh`. `make test`
runs the unit testbenches of the library, the configuration unit and its
counters, the TAP (a four-TAP chain against a reference TAP model, with a
core reset at each phase of an access), the switch with the scheduled
bypass (every scheduled flit judged by two slot models, the second written
from `doc/slots.rst` alone), the slot unit's remainder unit, the link pair,
the time base, the network interface and its scheduled path, and the table
builder on every map in `tests/maps` and a drawn 16x16 map, on both
builds. At the mesh level it runs:

- a 2x2 large mesh built flat from `lny_mesh`: AXI traffic, bit flips,
  stuck wires, a killed link, a link taken down by its retry limit and
  used again once its mask is cleared, a tile reset during a keep retrain,
  a tile reset with traffic through the tile once its neighbours' link
  masks are cleared, requests held past their age at the target, answers
  held in the SRAM past the timeout and dropped by their stamp, an
  old-epoch write held past its timeout across a commit, time sync, commits at
  T with packets straddling it, a released bank (dropped, answered and
  logged), a tile reset in mid-flood, scheduled traffic at L = 4 and 16
  (also with a schedule that leaves the scheduled reservation no slack)
  with the delivery order of every flow checked, demoted scheduled flits
  (a withheld slot and late handovers) against the counters, scheduled
  flits across a commit, a core reset in mid-schedule, a wire stuck in
  mid-traffic that the CRC-error limit retrains, answers arriving after
  the NI's timeout, the flit, CRC-error, rewind and retrain counters
  against counts taken from the wires, wires into one link end repaired
  near the training step time-outs (`link_repair`), one tile's clock
  drifting 34 code steps in one or three episodes with every counter and
  PHASE checked after its retrains (`time_drift`), also after its parent
  link has gone down and come back (`time_drift +parent_down`) and
  after a root neighbour's link to the root has gone down for good
  (`time_drift +parent_stays_down`),
  reservations of one with INJECT_SHARED to match while the target SRAM
  stalls (`inject_share`), and reservations of 0 tried on the adaptive
  response VCs, which must be refused, under heavy traffic in both builds
  (`reserve_low`);
- a 4x4 large mesh built with a testbench tile as a hierarchical block:
  AXI traffic, ordering per source, AWID and tile, bit flips, stuck
  wires, a killed link, phase drift past half a cycle with a keep retrain
  on both ends (two seeds), and a source tile reset in mid-stream of
  same-ID writes with a rewrite of the same word after its bring-up;
- an 8x8 small mesh with three dead tiles and two dead links
  (`dead3_link2`), AXI traffic;
- the OpenOCD bring-up command against a 4x4 small mesh.

Every mesh bring-up programs the drain interval, and link masks are cleared
only after it. CI (`.ci/run`) runs `make lint test elab ci-mutants formal`.
`make model`, `make coverage`, `make saturation`, `make sim`, `make pnr`,
`make equivalence`, `make gls`, the runs of `dv/tb/mesh/runs.long`, the
planted faults against the scheduled checks (`make mutants
MUTANT_UNITS=sched`) and the recorded proofs of the equivalent mutants
(`make mutants MUTANT_PROOFS=1`) are outside CI.

## Measured results

Only figures measured by a make target are listed. Synthesis figures are
from the synthesis tool's own timing at the ASAP7 slow corner with ideal
clocks, before placement (see `doc/timing.rst`). Synthesis constrains every
clock of a unit with 260 ps of extra setup margin, and every path bound of
the crossings and the TAP handshake with 10 % of its length
(`syn/margin.sdc`), and reports slack against the constraints alone,
because the tool spends any spare slack on area. In the scheduled runs the
testbench also checks that every flow's flits reach each router and the
destination in launch order, and counts the best-effort requests that the
cores present and the NIs take while the scheduled flits run. Every figure
below was measured on the release RTL (that of e172d12, unchanged since but
for one comment) unless its row says otherwise. The long mesh runs are from
one `make test TEST=mesh RUNS=long` on a fresh clone, with the entries of
`runs.long` put in another order and five simulations at once on a loaded
machine, so their times are only a guide. The synthesis rows were
measured on the final RTL with the constraints of this tree, whose core
ports are timed from a clock with the tile's expected insertion delay.

| figure | target | measured | make target |
|---|---|---|---|
| zero-load router latency, input to output boundary | 3 cycles | 3 cycles on every port pair and VC, both builds | `make latency` |
| link latency | exactly L, 4 to 16 | exact at L = 4, 8 and 16 over phase steps, both builds | `make test TEST=link` |
| single-VC link throughput | full rate with the shared pool | 100 % at L = 4 and 16 with the shared pool; 18.2 % (L = 4) and 8.7 % (L = 16) with the two reserved credits alone, both builds | `make test TEST=link` (test `throughput`) |
| NI read round trip covered at full rate by 1,024 beats | about 1,080 cycles | 1,083 cycles (99 % at 1,093) | `make test TEST=ni` (test `throughput`) |
| NI manager throughput with one request in five an atomic | | 96.9 % (large) and 92.2 % (small) of the same stream without atomics | `make test TEST=ni` (test `mixed`) |
| scheduled hop latency, 2x2 mesh at L = 4 under full best-effort load | exactly 2 + L | 6 cycles on all 636 hops of 424 flits, no variation; a best-effort request presented in every core cycle, 0.0734 taken a cycle per tile (lowest 0.0663) | `make test TEST=mesh` (test `sched_exact`) |
| scheduled hop latency, 4x4 large mesh at L = 16 under full best-effort load | exactly 2 + L | 18 cycles on all 4,422 hops of 2,144 flits, 0 deviations; a request presented in every core cycle, 0.0610 taken a cycle per tile (lowest 0.0415) | `make test TEST=mesh RUNS=long` (`sched_exact`, seed 45) |
| scheduled hop latency, 8x8 small mesh, L = 8, uniform best effort at load 0.9, four tile phases | exactly 2 + L | 10 cycles on all 11,808 hops of 4,608 flits, 0 deviations, none demoted or late; a request presented in 99.97 % of core cycles, 0.0276 taken a cycle per tile (lowest 0.0115) | `make sim MESH=8x8 TRAFFIC=uniform LOAD=0.9 SCHED=tests/sched/ring64.slt` (as typed on a fresh clone, 469 s with the 8x8 build already in the compiler cache) |
| scheduled hop latency, 8x8 small mesh at L = 4, a random clock phase per tile, wire flights of 60 to 300 ps, best effort at the full injection rate | exactly 2 + L over at least 10,000 flits | 6 cycles on all 26,896 hops of 10,496 flits, 0 deviations, none demoted, none late, order kept; a request presented in 100 % of core cycles at every tile, 0.0237 taken a cycle per tile (lowest 0.0077), 913 s | `make test TEST=mesh RUNS=long` (`sched_exact`, seed 41) |
| the same at L = 16 | exactly 2 + L over at least 10,000 flits | 18 cycles on all 27,224 hops of 10,624 flits, 0 deviations, none demoted, order kept; a request presented in 100 % of core cycles, 0.0154 taken a cycle per tile (lowest 0.0076), 958 s | `make test TEST=mesh RUNS=long` (`sched_exact`, seed 42) |
| scheduled flits across a commit, 8x8 small mesh, a phase per tile | every hop 2 + L, each flit on its own epoch's bank | 15,220 flits with 0 deviations and order kept, 104 of them crossing the commit, first new-epoch launch at T + 3, 64 routers flipping at T (950 s) | `make test TEST=mesh RUNS=long` (`sched_commit`, seed 43) |
| core reset of one tile in mid-schedule, 8x8 small mesh, a phase per tile | passes: flows that avoid the tile exact, scoreboard clean, an access in the first cycle after reset | fails with 4,000 and with 12,000 flits (570 and 1,305 s): the testbench's scheduled input-order check fires behind a flit that the guard dropped at a dead primary port (see known issues). Both counts passed on the RTL before the link's link-down-cycle fix, before the order check was added | `make test TEST=mesh RUNS=long` (`sched_reset`, seed 44, `known` entries) |
| the requirements' 8x8 command, three dead tiles and two dead links | passes | 3,050 transactions on 61 tiles with the scoreboard and memory check clean (9,695 beats), 7,487 cycles; 1,986 s as typed on a fresh clone (782 s build, 1,203 s run) on five cores of a loaded machine | `make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11` |
| largest counter difference, 2x2 mesh, after sync and after a retrain | at most one cycle | one cycle | `make test TEST=mesh` (test `time_sync`) |
| counters and PHASE after one tile's clock drifts 34 code steps and its links make their drift retrains, 2x2 large mesh, a phase per tile | at most one cycle apart, PHASE within its bound | one cycle and PHASE within its bound after sync and after every episode, on seeds 2 and 4 (one episode) and 12 (three episodes, the third moving back), and on seeds 13 to 15 and 101 to 106 (two with AXI traffic) run once each. With the tile's parent link taken down and brought back first, then two drifts: one cycle and PHASE within its bound on seeds 6, 8, 18 and 33 (CI) and 40 to 51 (run once each), all of which failed before a router took a parent again after a link-down. With a root neighbour's link to the root down for good and no new flood, then two drifts of that neighbour: one cycle and PHASE within its bound on seeds 1, 5, 6 and 7 (CI) and 2 to 4 and 8 (run once each), all eight of which failed before a router that lost its parent queried its neighbours | `make test TEST=mesh` (test `time_drift`) |
| largest counter difference, 8x8 small mesh with a random clock phase per tile, after sync and after a forced retrain of inner link 9 E | at most one cycle | one cycle over 64,000 samples in 1,000 cycles, both times, on seeds 31 and 32, and over 61,000 samples on seed 33 with `dead3.map` | `make test TEST=mesh RUNS=long` (`time_sync`, seeds 31 to 33) |
| largest counter difference, 8x8 small mesh, a random clock phase per tile on seeds 71 to 75 and tile clocks 1/64 cycle apart on seed 76, after sync and after a forced retrain of inner link 9 E | at most one cycle | one cycle after sync and after the retrain on all six runs (513 to 630 s each) | `make test TEST=mesh RUNS=long` (`time_sync`, seeds 71 to 76) |
| largest counter difference, 8x8 small mesh, after one tile's reset in mid-flood | at most one cycle | one cycle on seed 34 (tile 20 reset); seeds 64 and 65 gave one cycle on earlier RTL and were not run again | `make test TEST=mesh RUNS=long` (`time_reset`, seed 34) |
| commit at T, 2x2 mesh | same time value at every router | every router flips its epoch in the cycle whose time is T | `make test TEST=mesh` (test `commit_time`) |
| commit under best-effort traffic, 4x4 large mesh | no loss, duplicate or misdelivery | scoreboard clean, 16 routers flip at T, 3 packets straddle T, 4 same-ID write pairs in order, a timed-out write answered | `make test TEST=mesh RUNS=long` (`commit_straddle`, seed 36) |
| commit under best-effort traffic, 8x8 small mesh, a phase per tile | no loss, duplicate or misdelivery | scoreboard and memory check clean on seeds 37, 46 and 47: 64 routers flip at T, 34 and 22 packets straddle T on seeds 37 and 46, 4 same-ID write pairs in order (about 24,000 cycles, 15 to 31 minutes each). Seed 47 passed after the test allowed SLVERR on the one request still open at the held target when its hold began, which `doc/ni.rst` gives for a request that times out | `make test TEST=mesh RUNS=long` (`commit_straddle`, seeds 37, 46, 47) |
| commit at T, 8x8 small mesh, a phase per tile | same time value at every router | all 64 routers flip at T, largest counter difference 1 across the commit (64,000 samples) | `make test TEST=mesh RUNS=long` (`commit_time`, seed 35) |
| phase drift past half a cycle, 4x4 large mesh | retrain at 33 steps, scoreboard clean | passes on seeds 10 and 11 (CI) and 12, 13, 16 and 17 (run once each): on every run the end whose code leads retrains at 33 steps and the other end, which follows its neighbour's training messages (`doc/link.rst`, Drift), at 32 or 33, one keep retrain per end, no link-down, nothing lost | `make test TEST=mesh` (test `drift`) |
| one AWID's writes to one tile, and rotating over two and four tiles, 4x4 large mesh | full injection rate (16/17 beat a cycle) after the first round trip | 0.956 beats a cycle to one tile, 0.941 over two and 0.933 over four; every request head checked against the decision rules of `doc/ni.rst`. Before the NI returned the request escape VC's credits as its flits arrive, one tile took 0.770 (the target's six-cycle credit loop on that VC gave four flits in six cycles). Run before the NI stopped taking AW on a full park buffer | `make test TEST=mesh RUNS=long` (`write_rate`, seed 82) |
| saturation throughput with three dead tiles against the fault-free mesh from the same run, 8x8 small, uniform random | 70 % or more | met on `edge3` only. Best figure each on the current RTL (seed 21): `edge3` 74.7 % (1.378 against 1.845 transactions per cycle, ESCAPE_WAIT 15), `dead3` 69.0 % (1.274 against 1.845, ESCAPE_WAIT 15), `pair3` 54.9 % (1.025 against 1.869, ESCAPE_WAIT 15, RESERVE=2,2,8,6,2; 48.6 % at the reset reservations) and `random3_seed1` 67.6 % (1.287 against 1.905, ESCAPE_WAIT 0). With RESERVE=2,2,8,6,2 the others gave 56.9, 67.1 and 66.4 %. Narrowest-cut bounds 79.8, 79.8, 75.0 and 81.3 %. On the RTL before the NI's escape credits and AW stop the same settings gave between 48.7 and 71.1 %, so each figure moves by several points with timing. Release 1.0 reached 50.7, 59.2, 40.9 and 58.5 %. Past the knee delivery falls (see known issues) | `make saturation MAP=tests/maps/<map>.map ESCAPE_WAIT=<n> RESERVE=<r>`; here the eight runs of a temporary runs file with the same plusargs through `make test TEST=mesh BUILD=small`, three at a time |
| busiest escape link of the builder's tables, 8x8 small | | dead3 284, dead3_link2 284, random3_seed1 288, edge3 286, pair3 386 routes, against 128 for XY on the fault-free mesh | `make test TEST=tables` |
| OpenOCD bring-up command on a four-router chain | works as typed | `tap_mesh` (TCK at half the core clock): four IDCODEs read, router 2's shadow bank holds the file's table, all four routers commit at 0x9C40, the session taking 8,903 TCK cycles (12,935 before redundant scans left the Tcl procedures). At a 50 MHz TCK against 384 MHz tiles (small build, row 0 clocked) the fixed 0x9C40 commit is taken again: 5,151 TCK cycles with no WAIT answer, router 3 armed at time 0x9B81 and all four routers committing at 0x9C40 (123 s). The timed long entry follows `doc/tap.rst` (flood, read TIME, commit at a later T): its session took 5,483 TCK cycles and all four routers flipped at T in the same cycle (516 s). The two 48 MHz long entries, the large timed entry and `make tap` as typed were not run on the current code | `make test TEST=tap_mesh`, `make test TEST=tap_mesh RUNS=long BUILD=small` |
| link retry model | no error | no error, 901,705 states, 266 s on four threads of a loaded machine | `make model` |
| table-commit model | no error | no error, 1,356,786 states, 30 s on four threads (loaded) | `make model` |
| worst slack, `lny_link` large | 0 or better at 384 MHz | +48.2 ps (36,043 cells), from a crossing FIFO entry to the `rx_early_flit_o` port, whose output budget leaves 318.8 ps of the 1,100 ps crossing bound | `make synth SYNTH_TOP=lny_link BUILD=large` |
| worst slack, `lny_meso` large | 0 or better at 384 MHz | +161.4 ps (14,713 cells), from the FIFO's entries to the `read_wires_o` port under the 1,100 ps crossing bound | `make synth SYNTH_TOP=lny_meso BUILD=large` |
| worst slack, `lny_switch` large, with the slot unit | 0 or better at 384 MHz | +224.9 ps (236,902 cells), between two inputs' `request_moved_q` in the allocate stage. The RTL before the reservation floor gave +0.3 ps, and a first form of the floor that is logically the same gave -41.1 ps, so this figure moves by about 250 ps with small changes (see known issues) | `make synth SYNTH_TOP=lny_switch BUILD=large` |
| worst slack, `lny_ni` large | 0 or better at 384 MHz | +492.9 ps (168,897 cells), from the INJECT_SHARED register into the write tags | `make synth SYNTH_TOP=lny_ni BUILD=large` |
| worst slack, `lny_time` large | 0 or better at 384 MHz | +312.3 ps (7,333 cells), from the `sync_rx_msg_i` port into a sync holding register | `make synth SYNTH_TOP=lny_time BUILD=large` |
| worst slack, `lny_tdm` large | 0 or better at 384 MHz | +596.4 ps (30,706 cells), from the `sched_delivered_i` port into a counter register | `make synth SYNTH_TOP=lny_tdm BUILD=large` |
| worst slack, `lny_cfg` large | 0 or better at 384 MHz | +342.1 ps (34,253 cells), in the error log's sequence | `make synth SYNTH_TOP=lny_cfg BUILD=large` |
| worst slack, `lny_router` large, whole tile | 0 or better at 384 MHz | +71.6 ps (582,307 cells), from a crossing FIFO entry into the slot unit's claim | `make synth SYNTH_TOP=lny_router BUILD=large` |
| worst slack, `lny_router` small, whole tile | 0 or better at 384 MHz | +95.5 ps (345,092 cells), from a crossing FIFO entry into the slot unit's claim | `make synth SYNTH_TOP=lny_router BUILD=small` |
| layout of the small router whole and of `lny_link`, `lny_meso`, `lny_switch` (with the slot unit), `lny_ni`, `lny_time` and `lny_cfg` (large) on ASAP7 | setup 0 or better at 384 MHz at the slow corner, hold clean at the fast corner, TCK at 50 MHz, DRC clean | all seven pass on the final RTL. Setup +165.7, +7.5, +121.2, +338.6, +728.9, +450.0 and +916.9 ps at WC; hold +18.4, +19.3, +21.6, +26.8, +14.7, +29.1 and +21.7 ps at BC; TCK +1,976.4 ps (small router) and +1,823.4 ps (`lny_cfg`) of setup at WC; 0 DRC violations and 0 unrouted nets each. The small router has 391,093 cells, 45 register files in rows, 37.2 % utilization, 5,249 hold buffers and 8,088 tie cells, and 177.5 ps of routed core-clock skew at WC. The crossing read, timed with propagated clocks against 37/64 cycle, keeps +858.0 ps at WC in the small router (at least 400 ps needed) and +737.3 ps in `lny_link`, and the write-pointer samples +640.3 and +512.7 ps against 14.5 code steps. The large router's early flit read, summed over `lny_link` and `lny_switch`, keeps +434.7 ps before the wire between them (see known issues). The constraint check finds no port without a minimum and a maximum delay, and no untimed endpoint but the forwarded clock ports and the registers fed by the straps alone (`doc/timing.rst`, Layouts after release 1.0) | `make pnr` |
| routed netlists against the RTL | equivalent | all seven routed netlists of the final layouts equivalent (the small router with 45 register files, the switch with 60 and the NI with 42 compared at their pins), as the equivalence step of `make pnr` on a fresh clone, 9.7 min for all seven | `make pnr`, `make equivalence` |
| gate-level run of the routed small router, every flop starting at X | no X on an output after reset | passes on the final RTL with the slow corner's delays from the final layout: IDCODE (0x20002001) and TILE_XY read, all four links trained by cycle 223, requests taken from cycle 65,924 once the NI's start wait ends, traffic through all five ports up to cycle 66,586, no X on an output; idle data fields carry X, which the bench allows (7.7 min on a fresh clone after `make pnr`). `make gls GLS_STAGE=synth`, the last step of `make pnr`, passed on the final synthesized netlist with the same events (3.4 min). | `make gls`, `make pnr` (`make gls GLS_STAGE=synth`) |
| proofs | undecided fails | `lny_fifo`, `lny_rr_arb`, the TAP controller against the 16-state table, the switch allocator's grants, the NI receiver's generation check and the two banks with the commit at T, by induction (seconds each); the link's replay window bounded at 12 cycles, the NI's tags at 11, the input buffer's free list and the allocator's credits, pool and VC ownership at 5; 15 runs with 5 cover runs, 188 s with two jobs, and 33 s in the release CI run on six cores | `make formal` |
| second slot model in the switch runs | no disagreement | 1,536 scheduled flits judged against `doc/slots.rst` over the 50 switch runs of the bench before `spec_order` and `dead_busy` were added, none failed, 9 cases left open where the specification allows either outcome | `make test TEST=switch` |
| mutants | every drawn row killed or proved equivalent, at most two waived | on the final RTL in CI: 37 killed, 0 survived, 10 equivalent by their recorded proofs, 0 waived; of the proofs, m32 and m33 (TAP) and m23 (crossing) were run again on the final RTL and hold, m58 (switch registers and route) on the RTL of its units, which has not changed since, m15 (link training) on the RTL of its unit, which has not changed since, and the others were not run again; m27 left the table because its line (the NI's ordered completion count) is gone. Release 1.0: 38 killed, 0 survived, 10 proved equivalent with every recorded proof run again, 0 waived; 54 min 41 s on two loaded cores (07a6a22, the release RTL) | `make mutants MUTANT_PROOFS=1 MUTANT_UNITS="lib route guard cfg time ni tdm link meso tap alloc in"` |
| line and branch coverage per unit, both builds merged | 90 % of lines and 90 % of branches in every unit | every unit meets both on the final RTL, 928 of 928 lines (100 %) and 1,329 of 1,341 branches (99.1 %) in all, the lowest being the crossing (meso) at 96.4 % of branches, with 25 elaboration-only points of the library and three points that cannot run excluded (lib 40.0 % of lines without). From 363 runs of the unit benches and the flat 2x2 mesh of both builds, about 88 min on three shared cores; the hierarchical 4x4, 8x8 and TAP mesh builds are left out (see known issues) | `make coverage NPROC=3` |
| CI time | under 90 minutes on two cores, under 30 on eight | on c5dc7bd, a fresh clone with an empty HOME on eight cores with nothing else running: 1,582 s (26.4 min), 379 passed, 0 failed, no known failures, mutants 37 killed, 0 survived, 10 equivalent (proofs not run again), 0 waived, and 15 proofs. The same again on 3295126, whose tests and RTL are those of c5dc7bd (only the layout scripts and documents follow), took 1,995 s (33.3 min) with a two-core layout of `lny_meso` running beside it for about nine minutes, and on the final code (3c052de) with nothing else running 1,777 s (29.6 min), with the same counts. A run on b58c5e6 with nothing else running was still in the mutants after 32 min, so the time moves around the eight-core target. Not measured pinned to two cores on this code; on f326e59, before the tests added since, two cores took 3,709 s (61.8 min) | `.ci/run` on a fresh clone with an empty HOME |

## Known issues

| item | reason |
|---|---|
| the mesh test `stale_response` issues its new reads late in the hold | a new read queued at the target behind the held old reads waits toward its own timeout (`doc/ni.rst`, Packet lifetime), and one issued at once after the reset ended with SLVERR, which the specification gives. The test now issues the new reads 400 cycles before the SRAM lets go and holds its random traffic until then, so every new read must end OKAY with its own data. The read presented as the reset ends waited 1,541 of its 2,000 cycles on seed 61, so a longer bring-up could end it by timeout. `commit_aged_write` shows a missing age check by the stale count and the SRAM's write count, because the source NI's hold on new-epoch ordered requests already keeps the later write back |
| the target NI checks a request's age when it takes the request from its ejection buffer | a request already queued behind a stalled SRAM can still be performed after its source's timeout, though before any later request of that source. Every NI must have the same TIMEOUT, above 64, and a software load of the time shifts every age. Only one stale event of each kind waits to be logged, the others are counted |
| a head granted in the cycle its output's mask rises still leaves, and a packet holding the output VC finishes on it | a head not yet granted no longer requests an output marked dead (review row T-2) and is dropped, answered and logged. The switch test `dead_busy` keeps the input busy in every cycle, fails on the RTL before the fix (889dd51) and passes now; `dead_wait` passes on both |
| VC and switch allocation are no longer separate stages | to keep the allocate stage on registered flags, a head's output VC is granted by the output arbiter together with the port, and a head that loses keeps no VC (`lny_vc_alloc` is gone). The requirements name separable VC and speculative switch allocation. The free and credit flags are conservative where a grant of the same cycle could take the last credit or VC, and no saturation run has measured what that costs |
| under the scheduled order rule one demotion holds back the later scheduled flits of its input until it leaves | on an output whose reservation has no slack, a single missed bypass credit can then demote a run of flits. The no-slack schedule (`alternate4.slt`) failed this way until the NI returned the scheduled VC's ejection credit first, and now passes. Under full best-effort load a late flit waited about 30 cycles for its grant in a development run of `sched_demote` and demoted 18 on-time flits of other flows behind it, as `doc/slots.rst` allows. In `sched_demote` seed 49 a late handover waited 38 cycles at its local input, the flit due on the next slot was demoted behind it, and with both reserved credits held and the shared pool full the flit after that was injected 3 cycles late with the late mark, which `doc/slots.rst` (Scheduled injection) now describes. The test excuses such a flit only when two earlier flits of its tile were still at the local input within two cycles, a condition taken from the credit rule rather than from the NI's pool, which the bench cannot see, so a fault that left a free shared slot unused in that case would pass. Why such flits wait that long was not traced |
| the scheduled target's best-effort rate is printed, not checked | `sched_exact` counts the requests that the cores present and the NIs take, and fails below 99 % presented, but no run fails on a low rate taken, because the requirements give no best-effort figure for it |
| the 8x8 reconfiguration runs use a 6,000-cycle NI timeout | their own load saturates the 8x8 small mesh, and with the 1,500-cycle timeout of the smaller meshes an atomic was answered, two hops short of its source, after the timeout had ended it (traced hop by hop). After a timeout across a commit a core's writes and atomics are held until the old bank is released, so one write waited about 7,000 cycles from its creation |
| the long mesh runs are outside CI | `make test TEST=mesh RUNS=long` ran every entry in 82 minutes on five cores of a loaded machine; the 8x8 runs take 9 to 31 minutes each. CI runs one 8x8 small AXI run |
| the `sched_reset` order model confirms drops from the neighbours' error logs | both seed 44 entries of `runs.long` pass on the current RTL (4,000 flits in 787 s, 12,000 in 879 s). A scheduled flit toward a dead primary is dropped when it reaches the front of its VC (`doc/slots.rst`, Drops), and the model learns of the drop only from EVENT_DEAD_OUTPUT entries read over APB. The APB reader (about 8 cycles a read) cannot keep up during tile 11's retrain, so the logs lose entries, and where they do the test falls back to the DROPS counts, which confirm a count but not which flit. While the test waits out the 6,000-cycle fence it feeds no scheduled flits |
| 8x8 time-base target: the error bound leaves no margin for some tile phases | `doc/time.rst` bounds the error at 20.3 ps a hop from code rounding plus 10 ps from the 20 ps flight asymmetry the tests allow, 243 ps over 8 hops, so the root's cut needs a gap of 486 ps (0.187 cycle) between tile phases. Random phases left widest gaps of 0.06 to 0.09 cycle in seeds 31 to 35, and tile clocks 1/64 cycle apart leave 41 ps, so a largest difference of 2 is possible there. The `time_sync` runs with seeds 71 to 75 and with evenly spaced phases (76) all gave one cycle on 7c9f8cd, so the bound is not reached in the runs, and no run has shown a difference of 2 |
| saturation throughput with three dead tiles misses 70 % on three of the four named maps | after two attempts (first, writes adaptive unless order is needed and the escape wait; second, larger response reservations through RESERVE, and a finer load grid) the best figures on the current RTL are `dead3` 69.0 %, `pair3` 54.9 % and `random3_seed1` 67.6 %, while `edge3` reaches 74.7 % (release 1.0: 50.7, 40.9, 58.5 and 59.2 %). Escape VCs carry 9 to 35 % of the request flits, and the busiest links at the figures are adaptive links beside the dead tiles. Larger response reservations raised the ratio on the earlier RTL mostly by lowering the fault-free figure, and on the current RTL they helped `pair3` alone, so `doc/router.rst` keeps the reset values. The builder's busiest escape link (284 to 386 routes against 128 for XY) was not changed, because the escape VCs no longer set the figure. Each figure rests on one load step at the knee and moves by several points with small timing shifts |
| past the knee, delivery falls by about 40 % | found by tracing `make saturation SATURATION_ARGS="+saturation_trace=1"` on the fault-free mesh: the request class fills the shared pool of nearly every input buffer (22 shared and 2 reserved flits per input), responses are left with their two reserved flits a hop, targets answer and so take requests at that rate, and the jam holds itself even from a fresh start. The RTL does what the specification says. The fault is in the flow-control rule, which lets one class take the whole shared pool, including the NI's local input. Larger reservations for the responses (RESERVE=2,2,8,6,2) did not remove the jam and made it deeper on the fault-free mesh (1.417 against 1.686 transactions per cycle one step past the knee). A per-class limit on the shared pool, a change to the specification and the RTL, was not made. The measured saturation figure is therefore the last load step before the jam |
| the table builder falls back to up*/down* where its search does not settle | on the seed-1 16x16 maps with 1 % and 3 % of tiles and links dead the builder says so and falls back (self-check passes, largest table 13 and 18 rectangles, 59 and 168 routers over 8). The 128x128 maps were not run. A 16x16 seed-2 map at 1 % settled |
| the faulty-table mesh runs show little of a commit to new tables | `commit_turns` passes as a quiet commit with no packet straddling it, so it does not show old-epoch packets crossing it. `dr1` saw 131 fall-backs, 3 of them at a masked turn. No mesh run holds the adaptive VCs full at a router where review row DR-18 applies. The 128x128 maps were not run. `tests/maps/dead3.tbl` is generated by `make tables` from `tests/maps/dead3_4x4.map`, and the TAP mesh bench checks its turn masks in the shadow bank, a check not shown failing on a wrong mask |
| `make saturation` and `make sim` use four tile phases and one wire flight | with a phase per tile the 8x8 mesh ran too slowly to finish. A phase per tile needs the `sim` test's `+tile_phases` plusarg, which the make target does not pass |
| the switch's slack before placement moves with small changes | `make synth SYNTH_TOP=lny_switch BUILD=large` gives +224.9 ps on the final RTL. The same command gave +0.3 ps on the RTL before the reservation floor, where synthesis left one net of the input buffer's free list with 41 loads unbuffered, and -41.1 ps on a first form of the floor that differs only in how the register block writes the same check, on a path through the free list that the change does not touch. So the switch's figure before placement swings by about 250 ps, and its spare slack against the margin cannot be counted on. The routed switch's figure is in the layout row. No second attempt was made at the synthesis figure |
| `lny_link`'s layout meets setup by 7.5 ps | its tightest path runs from the crossing FIFO's entries through the read, the un-remap and the pad's tap select to `rx_early_flit_o`, and the unit's output budget leaves it 318.8 ps of the 1,100 ps crossing bound. Synthesis now aims at 90 % of that bound. At the fast corner the library lacks the A-to-Y arcs of XOR2 and XNOR2, so hold through those pins is not timed. The equivalence runs match registers freely and, with several clocks, leave the crossings unchecked |
| a dead link direction under a CRC-error limit goes down about 1,000 cycles late | every window of CRC errors now counts toward the limit (so that a wire stuck at 1 on a quiet link retrains), so a direction that has really died first starts a keep retrain, which stalls until the 1,024-cycle step time-out (`doc/link.rst`) |
| the flat 2x2 build does not delay the data wires, and moves phase codes only when a test moves a tile's clock | the 2x2 `time_drift` test moves one tile's clock and with it that tile's codes. Drift of one link's wires alone, and wire delays, run on the 4x4 build only (`drift`) |
| mesh test `dr1` (4x4) is outside CI | it takes 5 to 7 minutes. The release run saw 131 fall-backs, 3 at a masked turn, so other seeds may see none at a masked turn |
| flows that share a source NI with a flow through a reset tile may arrive late | `doc/slots.rst` allows it (marked late, never lost). The `sched_reset` test pauses such senders, so the late path through a source NI is not exercised |
| the NI's release of the old bank is local to its router | a timed-out old-epoch write can still land after a newer write if a router on its path has not released yet (`doc/time.rst`), unless the target's age check has already discarded it |
| the fix of table-commit counterexample M-6 rests on an assumption | the 64-cycle commit lead must cover a link flight and the wait before a guard check. The model assumes this rather than counting cycles |
| the mutants' equivalence proofs are not run in CI | no row is waived. m31, m32 and m33 are proved by eqy's partition proof, which passes a partition only on a closed induction step, so it holds from any state. m15, m23, m24, m42, m43, m50 and m58 are proved from reset by a SymbiYosys miter of the two copies (`dv/scripts/prove_mutant`), which compares every output and register and starts the flops without a reset at zero in both copies, so it covers that one power-up state of the data flops. m15's proof rests on a written condition (`pattern_count_q` may differ while the training is off), and m24's on another (`ordered_q` may differ where `waiting_q` is clear). m24 and m58 close by k-induction at length 1. m58 is proved on a wrapper of the switch register block and the route (`dv/mutants/route_regs_top.sv`) with the route's lookup ports tied off, so the lookups are not part of that proof, and only for the large build. m42 and m50 cut the buffer's register files and assume a pick comes with `pick_valid_i`, which the arbiter gives by a proof that is not committed. The ten recorded proofs took 1,995 s in one run on two loaded cores, so CI prints the equivalent rows without running them and `make mutants MUTANT_PROOFS=1` runs them |
| the planted faults against the scheduled checks run outside CI | `make mutants MUTANT_UNITS=sched` killed s01 to s04 (88 minutes on a loaded machine, 48 minutes of processor time, each row a fresh 2x2 mesh build). The runner keeps no log of a killed row, so which check fired is not recorded. The lines for them were found by searching the RTL, and more of it was read than the table's comment first said |
| the two slot models meet only through the switch | each compares the switch with its own prediction, so they agree only in that neither fails a run. The second model does not check the bypass credit timing, the occupancy output or SLOT_CHECK and SLOT_PEAK |
| several proofs are bounded | the input buffer's free list and the allocator's credits, pool and VC ownership are proved to 5 cycles, which never wraps the free ring or runs out of credits, because k-induction did not close (35 minutes on the buffer, 15 on the allocator). The link replay window (12 cycles) and the NI tags (11 cycles) stay bounded. The allocator proof leaves out link failures, credit reloads and reservation writes, and the bank proof stops at the switch registers' write port. Every proof reads the small build. The proof frontend ignores `anyconst`, which the proofs avoid. The new checkers' concurrent assertions are linted but not compiled into a testbench |
| `make coverage` leaves out the hierarchical mesh builds | the 4x4 large and 8x8 small mesh builds and the TAP mesh bench (11 runs of `make test`) were not timed at `-O0` and are taken in only with `COVERAGE_ALL=1`, so the figures hold no mesh run of the small build but the two flat 2x2 `reserve_low` runs, no mesh-level drift of a link's wires alone and no TAP chain. One uninterrupted `make coverage NPROC=3` on the final RTL took about 88 min on three shared cores. 12 points in units above target are listed in `doc/testplan.rst` as not reached by any test. One of them, in the counters' `flit_class`, does run: Verilator 5.052 counts no case or if arm that ends in `return`, and `lny_cfg_count`, `lny_pkg` and `lny_ram` still have such functions. The mesh covergroup's kind point has six explicit bins |
| the 2x2 mesh runs are the only simulation of `lny_mesh` itself | the 4x4 and 8x8 builds wire parameter-free tile wrappers around the router in the testbench, because a hierarchical block cannot take `lny_router`'s type parameters. The TAP mesh bench keeps a wrapper of its own |
| the fixed 0x9C40 commit of the requirements' OpenOCD command cannot be met for the large build | the large build's table needs 358 scans (22,343 TCK cycles), so 0x9C40 cannot be met at any TCK the bench runs. `doc/tap.rst` therefore brings up by a flood, a TIME read and a commit at a later T, which the timed `tap_mesh` long entry judges at 50 MHz (small build passed on the final RTL; the large entry, about 2,600 s, was not run). The small build commits at 0x9C40 with TCK at 50 MHz and at half the core clock |
| TRST_N forgets an answer owed, and LOST is not readable over APB | a core reset after TRST_N and before the next capture loses an access without FAULT (`doc/tap.rst`) |
| the error log merges a repeat only with the entry just before it | a flood that alternates between two ports still fills the 16 entries; the lost count says how many events were lost |
| the counters test's wire counts assume no remapped wire | CRC_ERRORS is checked only as a bound, because a link reports one event per cycle |
| scheduled densities of the small build at L = 16 | the bypass credit loop is L + 9, so the small build holds a full-rate schedule only up to L = 13 and 88 % at L = 16. Derived in `doc/slots.rst`, not measured |
| the hierarchical mesh build can race on a block's precompiled header or archive | `dv/scripts/run_tests` builds once more on exactly those failures |
| register-file macro behaviour is assumed | `lny_ram` relies on the macro holding its read data between reads, an active-high write mask and old data on a read-write collision, which the Liberty files do not state |
| the crossing keeps 405 ps for the clock trees, and its pointer samples about 40 ps | the read point moved one step later and the CRC and sequence results are applied after the read edge, so every read stays more than 37/64 cycle (1,505 ps) after its write up to the drift retrain, and `syn/constraints.sdc` bounds the crossing at 1,100 ps (`doc/link.rst`). The write pointer's samples keep their 550 ps bound, which leaves about 40 ps for the same clock-tree difference, left as it is because a tighter bound pushes on layout. With both clock trees propagated the routed small router keeps +858.0 ps at WC on the read against 37/64 cycle and +640.3 ps on the samples against 14.5 code steps, because its core clock's tree is about 290 ps longer than a forwarded clock's. `make pnr` fails a read below 400 ps and a negative sample. In a layout whose forwarded clock's tree came later than its core clock's, the samples' 40 ps would go first, and that summary would fail it. In the large router, laid out unit by unit, the early flit's read runs from `lny_link` into the slot unit's claim in `lny_switch`. `make pnr` adds the link's part (+260.4 ps at WC) to the switch's part with the switch's own core tree (+174.3 ps) and fails the sum below 400 ps, so the tile keeps +434.7 ps by that sum. The switch's part runs 260.5 ps past its 781.2 ps share with clock latency ignored, so the 1,100 ps bound does not hold across the split, and the margin rests on the switch's core tree (459.8 ps) being longer than the link's forwarded one (152.6 ps). The sum leaves out the wire between the two units and any offset between their clock pins, which neither layout holds, so a wire of more than 34.7 ps there would take the read below 400 ps unseen. The large tile's own trees are not laid out. Bounding the switch's early inputs to that share in the constraints was tried once, and the switch's layout then failed global routing. The port reads of `lny_meso` end inside `lny_link`, whose layout times them whole, and `lny_meso` alone keeps +392.6 ps on them, held only to zero slack. A link that is settling or waiting for its reload acts on the drift flag only when it is up |
| a rejoining root's CUT write is reasoned, not run | `doc/time.rst` (Reset) has a reset root write CUT with the mesh's value before ROOT, from the RTL (CUT resets to 128 and the root sends its own CUT in its floods). No mesh test resets the root |
| port timing assumes one insertion delay for the far end | the core ports are timed against `core_clk_io`, a virtual clock with a 300 ps source latency at both corners, which cut the switch's hold buffers from 72,932 to 7,484 and the NI's from 31,326 to 2,015. The trees themselves differ (the routed small router has 177.5 ps of core-clock skew at WC, the units 12 to 188 ps), so a tile whose tree is much faster or slower than 300 ps at the far end of a port shifts that port's hold or setup margin by the difference |
| reads past an array's end | of the ten places the equivalence reference reported in release 1.0, eight are now guarded in the RTL (`lny_tdm_regs` two, `lny_tdm` two, `lny_in`, `lny_switch`, `lny_ni_inject`, `lny_cfg_count`), `lny_ram`'s row read is guarded for a one-row RAM and held by an assertion otherwise, and `lny_fifo`'s pointers are held below the depth by an assertion that runs in every simulation (the reference still reports it for a depth-3 FIFO in `lny_ni_sched`). The reference was run on each unit as it was changed, not on the merged tile |
| an NI takes no AR or AW for one TIMEOUT after its time becomes valid | this is what keeps a restarted tile's new writes behind its old ones (`doc/ni.rst`, Packet lifetime), and with TIMEOUT at its reset value of 65,536 it holds the first request about 171 us. The mesh testbench writes TIMEOUT 65 until HOLD bit 5 clears after the first bring-up of the whole mesh (`doc/integration.rst`), and keeps the whole wait for a tile that rejoins. `reset_rewrite` rewrites only after the neighbours' fence, by which time the old writes are stale anyway, so it does not show what the wait adds |
| weaknesses of the write ordering found by reasoning | with both park entries taken, a third write that must park stops the decision stage, so unrelated writes wait again (the DR-22 stall returns in that case). The mesh run `link_retry` (2x2, seed 71) showed it once the NI's escape credits had changed the timing: three writes and an atomic of one AWID toward a tile behind the dead link, the first lost, stopped the stage for about 1,200 cycles, and an atomic to the tile itself, taken during the stop, ended with SLVERR. The NI now takes no AW while the stage is stopped, so a request offered then starts its deadline only when taken, and that run passes, but a request taken just before the stop can still time out (`doc/ni.rst`, Park buffer). The NI bench's `park_full` test fills the park buffer behind a lost write and checks that AW stays low until the timeout and that a request offered meanwhile ends OKAY (both builds, one timing phase only, since its seeds do not move the timing); no test takes a request just before the stop. A request whose head is still in the NI when the old bank is released (waiting for W beats, or parked) leaves with the old epoch and is dropped and logged by a router, after its source has timed it out. During a quiet commit the core can issue no AR or AW for the whole drain. With TIMEOUT at 0 a request taken before an epoch change whose head leaves after the release is dropped and never answered. `lny_ni_order` has no formal proof and no mutant rows, and the NI bench's network model delivers packets of a released bank instead of dropping them |
| the mesh drift test only lengthens the flight | the wire model takes no negative delay, so the mesh never drives the drift monitor's negative direction. The link bench's `drift` test moves the two ends' codes in opposite directions |
| only the request escape VC returns its ejection credits early | the NI's other best-effort VCs keep the six-cycle credit loop with four flits each, so one VC carries at most four flits in six cycles into the NI. The small build has one adaptive VC per class, so unordered requests of many AWIDs to one tile may be held below the full rate that `doc/ni.rst` (Write rate) gives. Reasoned, not measured |
| at a pad of 0 the link announces more early flits than arrive | the early valid now comes from RX state, so idle and control words (VC 7, which the slot unit ignores) and flit words that then fail their sequence check are announced too. An announced flit that does not arrive costs best effort at most one cycle on one output, as a CRC failure already did. |
| CI time sits near 30 minutes on eight cores | `.ci/run` took 26.4 and 29.6 min with nothing else running, 33.3 min on the same tests with a small layout beside it for nine minutes, and an earlier run of the same tests and mutants was still in the mutants at 32 min (see Measured results). No attempt was made to cut the time |
| a lost query or answer delays a router's new parent until the link trains | a router that has lost its parent takes a new one only after every neighbour has answered its query (`doc/time.rst`, Parents and hops). A sync whose CRC fails is lost, and nothing sends a lost query or answer again until that link next trains, so until then the router and the routers below it follow no retrain. Reasoned from the RTL, not run. The 4-bit query number wraps after eight losses of a parent, so a stale answer could pass for a fresh one only if one link lost every sync of eight losses in a row |
| a router may take a parent whose own branch is losing its parent | a router whose answers are in takes the first offer, which can come from a neighbour that is about to lose its parent in turn; it then loses that parent too and queries again. No chain of parents can close, but the number of rounds after several links go down at once is not bounded by the argument in `doc/time.rst`. Reasoned, not run |
| a former root keeps 0 hops until the next flood | a router whose ROOT is written with 0 keeps 0 hops and no parent, so neighbours may take it as parent until a flood from the new root reaches it (`doc/time.rst`). Software floods from the new root when it moves the root. No test clears ROOT |
| answer syncs between two pads at their limits | a router answers a sync of its generation that is one or two cycles off, so that the other direction of the link is measured. Two pads both at their ends with counters one or two cycles apart could trade syncs for ever. Reasoned from the RTL, not run, and it needs an already inconsistent state |
| a retrain started just after a repair can fail again | a CONTROL retrain written within about four cycles of wires being repaired can count a word that crossed the stuck wires and fail with reason 1, as `doc/link.rst` allows. The link bench waits 16 cycles before its write |
| the TAP's reset structure is not proved | a zero-delay simulation cannot show the race between the core reset and TCK. The structure (every TCK flop but the request flop sees the core reset through one synchronized copy, the core side holds each answer in flops without reset, and a capture also waits while the first stage of the reset's synchronizer, which `lny_sync` brings out, shows a reset) is held by concurrent assertions and a reading of the RTL (`doc/testplan_tap.rst`); the TAP proof covers the controller only. The capture logic reads that first stage, which has had a full TCK cycle to settle, and a clock-crossing checker would flag it. A reset that starts at the core edge that loads an answer can leave those flops mixed, but it clears the acknowledge at the same edge, so that access is never answered OK. Reasoned, not run |
| the scheduled mesh tests break the bring-up rule on INJECT_SHARED | `sched_base` writes RESERVE of the scheduled VC (4 to 15) and leaves INJECT_SHARED at its reset value, so the NI, which now counts every VC's RESERVE, may hold up to 12 + RESERVE + 50 flits in a 64-flit local input. The input buffer's and the NI's assertions would stop such a run, and none has. Writing INJECT_SHARED to match changed the traffic's timing so that `sched_commit` (seed 43) had no scheduled flit in flight at the commit, and that change was taken back. The tests still have to follow the rule |
| the reservation floor rests on reasoning | RESERVE refuses 0 on every request and response VC because a VC that moves only on the shared pools can wait for slots that packets waiting on it hold (`doc/router.rst`, Buffer and credits). That at least one reserved flit per VC is enough, and that the scheduled VC may be 0, is argued there, not proved, and the mesh runs try only the settings of `reserve_low` and the saturation knob |
| the NI bench still drives reservations of 0 | its `inject_share` test gives the NI 0 on the request VCs, a setting the switch now refuses. The test checks the NI's own accounting and was left as it is |
