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
  CRC errors, spare-wire remap at training, and a latency pad that makes link
  latency exactly L (4 to 16 cycles).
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
builds. At the mesh level it runs a 2x2 large mesh built flat from
`lny_mesh` (AXI traffic, bit flips, stuck wires, a killed link, a tile
reset, time sync, commits at T with packets straddling it, a released
bank, a tile reset in mid-flood, scheduled traffic at L = 4, a stuck wire
retrained by the CRC-error limit, and the flit counters against the
testbench's own counts), a 4x4
large mesh built with the router as a hierarchical block (AXI traffic,
ordering, bit flips, stuck wires, a killed link), and the OpenOCD
bring-up command against a 4x4 small mesh. CI (`.ci/run`) runs `make lint
test elab ci-mutants`.

The 8x8 mesh runs, and with them the scheduled-traffic, time-base,
reconfiguration and saturation targets, have not been run. `make pnr`,
`make coverage` and `make formal` are not built.

## Measured results

Only figures measured by a make target are listed. Synthesis figures are
from the synthesis tool's own timing at the ASAP7 slow corner with ideal
clocks, before placement (see `doc/timing.rst`).

| figure | target | measured | make target |
|---|---|---|---|
| zero-load router latency, input to output boundary | 3 cycles | 3 cycles on every port pair and VC | `make latency` |
| link latency | exactly L, 4 to 16 | exact at L = 4, 8 and 16 over phase steps, both builds | `make test TEST=link` |
| single-VC link throughput, shared pool | full rate | 100 % at L = 4 and 16, both builds | `make test TEST=link` (test `throughput`) |
| NI read round trip covered at full rate by 1,024 beats | about 1,080 cycles | 1,083 cycles (99 % at 1,093) | `make test TEST=ni` (test `throughput`) |
| NI manager throughput with one request in five an atomic | | 96.9 % (large) and 92.2 % (small) of the same stream without atomics | `make test TEST=ni` (test `mixed`) |
| scheduled hop latency, 2x2 mesh at L = 4 under full best-effort load | exactly 2 + L | 6 cycles on all 636 hops of 424 flits, no variation | `make test TEST=mesh` (test `sched_exact`) |
| largest counter difference, 2x2 mesh, after sync and after a retrain | at most one cycle | one cycle | `make test TEST=mesh` (test `time_sync`) |
| commit at T, 2x2 mesh | same time value at every router | every router flips its epoch in the cycle whose time is T | `make test TEST=mesh` (test `commit_time`) |
| OpenOCD bring-up command on a four-router chain | works as typed | four IDCODEs read, router 2's shadow bank holds the file's table, all four routers commit at 0x9C40 | `make test TEST=tap_mesh` |
| link retry model | no error | no error, 901,705 states, 68 s on four threads (166 s loaded) | `make model` |
| table-commit model | no error | no error, 1,356,786 states, 20 s on four threads (loaded) | `make model` |
| worst slack, `lny_link` large | 0 or better at 384 MHz | +25 ps | `make synth SYNTH_TOP=lny_link BUILD=large` |
| worst slack, `lny_switch` large, with the slot unit | 0 or better at 384 MHz | -365 ps | `make synth SYNTH_TOP=lny_switch BUILD=large` |
| worst slack, `lny_ni` large | 0 or better at 384 MHz | +53 ps | `make synth SYNTH_TOP=lny_ni BUILD=large` |
| worst slack, `lny_time` large | 0 or better at 384 MHz | +30 ps | `make synth SYNTH_TOP=lny_time BUILD=large` |
| worst slack, `lny_tdm` large | 0 or better at 384 MHz | +426 ps | `make synth SYNTH_TOP=lny_tdm BUILD=large` |
| worst slack, `lny_cfg` large | 0 or better at 384 MHz | +46 ps | `make synth SYNTH_TOP=lny_cfg BUILD=large` |
| worst slack, `lny_router` large, whole tile | 0 or better at 384 MHz | -386 ps (546,425 cells) | `make synth SYNTH_TOP=lny_router BUILD=large` |

The targets themselves are stated for larger meshes: scheduled traffic
over 10,000 flits on an 8x8 mesh at L = 4 and 16, all 64 counters of an
8x8 mesh within one cycle, loss-free commits on 4x4 and 8x8 meshes, and
saturation throughput with three dead tiles at 70 % or more of the
fault-free figure. None of these has been measured yet (see below).

## Known issues

| item | reason |
|---|---|
| 8x8 mesh runs are not in CI, and the targets measured on them are not measured | the hierarchical 8x8 small build took about 18 minutes on a loaded machine and one flat 8x8 compile crashed in the C++ compiler. The 8x8 runs (time base after sync and after a retrain, commits under traffic, scheduled traffic over 10,000 flits at L = 4 and 16, `sched_commit`, saturation) are in `dv/tb/mesh/runs.long` and have not been run to the end. `make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11`, `make sim` and `make saturation` have not been seen to finish |
| 8x8 time-base target may be missed | the error bound of `doc/time.rst` needs a gap of about 1/8 cycle around the root's cut, and 64 random tile phases leave a widest gap of about 0.07 cycle. The mesh tests also keep the two directions of a link within 20 ps of flight (`+flight_skew=20`), because the bound grows with half their difference at every hop |
| mesh test `drift` (4x4) fails, kept as a known run | past about 1,300 ps of drift at 1 ps per cycle, requests over the drifting link end with SLVERR. Both ends retrained after the codes moved about 30 steps, below the 32 that the specification gives. Not yet investigated |
| mesh test `sched_reset` fails, kept as a known run in `runs.long` | the reset tile's sender in the testbench reports flits held during the reset as handed over late |
| switch misses 384 MHz by 365 ps before placement | the worst path is still the allocate stage, from `out_ready_i` through switch allocation into the popped VC's `second_q`. A re-pipelined switch (grants registered, front flits and their routing fields held in flops, one-hot output requests) met the clock on its own (+16 ps, -68 ps with the slot unit) and passed the switch testbench, but in the 2x2 mesh test `link_kill` a write was never answered, so it was not kept. Two restructuring attempts (`make synth SYNTH_TOP=lny_switch BUILD=large`, `doc/timing.rst`) |
| tile top misses 384 MHz by 386 ps before placement | the worst paths are the switch's allocate stage (from the reservation registers through switch allocation into `second_q`, see the switch row). With the re-pipelined switch the tile top's worst path was in the error log (`u_cfg.u_global.u_log`, -264 ps), from its registered event flags through the per-cycle slot choice for up to 14 event sources, so the log needs splitting too. The small build was synthesized whole only before the last merges (-109 ps, also in the log) (`make synth SYNTH_TOP=lny_router BUILD=large`) |
| a packet on a released bank is dropped and logged, but not answered | the requester sees its timeout (SLVERR), not an error response |
| the NI's release of the old bank is local to its router | a timed-out old-epoch write can still land after a newer write if a router on its path has not released yet (`doc/time.rst`) |
| the fix of table-commit counterexample M-6 rests on an assumption | the 64-cycle commit lead must cover a link flight and the wait before a guard check. The model assumes this rather than counting cycles |
| mutants: two rows are waived and one survives | m24 (NI) and m36 (switch) are waived, argued by reading the RTL and not proved. m31 (slot unit) and m33 (TAP) are proved equal to the design by a bounded equivalence check of depth 5 (`dv/scripts/prove_mutant`). m32 (TAP) survives the TAP testbench, so the TAP's rows are not in CI. The link and meso rows are drawn, but their kill run was not repeated after the link changes, so they are not in CI |
| the 2x2 mesh runs are the only simulation of `lny_mesh` itself | the 4x4 and 8x8 builds wire parameter-free tile wrappers around the router in the testbench, because a hierarchical block cannot take `lny_router`'s type parameters |
| `tap_mesh` in CI runs TCK at half the core clock and stops the clocks of the three other rows | the bring-up command must arm the commit before time 0x9C40, and at a TCK near 50 MHz the session outlasts it. The run at the real TCK is in `runs.long` and was not run |
| an Update-DR that arrives while the TAP side of the handshake is still in core reset is dropped | the next capture answers OK with zero data, so a debugger cannot tell that the access was lost |
| counters are compared with the mesh testbench's own counts only for flits, drops, time-outs and demotions, on a 2x2 mesh | CRC errors, rewinds and retrains have no independent count in the testbench. `doc/regs_count.rst` counts a mesh flit on `tx_valid` and `tx_ready`, while the link accepts flits for two cycles after `tx_ready` falls, and the test counts every presented flit, so the two could differ under back-pressure |
| scheduled densities of the small build at L = 16 | the bypass credit loop is L + 9, so the small build holds a full-rate schedule only up to L = 13 and 88 % at L = 16. Derived in `doc/slots.rst`, not measured |
| demotion events go to the error log | a stream of demoted flits can fill the 16-entry log |
| a keep retrain over a fully dead direction has no time-out | the link waits for training words that never come |
| `lny_in` holds about 600 lines of logic | at the split threshold. Moving the candidate choice into a module of its own is the next step |
| register-file macro behaviour is assumed | `lny_ram` relies on the macro holding its read data between reads, an active-high write mask and old data on a read-write collision, which the Liberty files do not state |
| `make pnr`, `make coverage` and `make formal` fail with "not built yet" | not written |
