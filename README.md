# Linyi-NoC

Linyi-NoC is a fault-tolerant mesh router subsystem for wafer-scale
accelerators. Every compute tile holds one `lny_router`: a five-port
router with mesochronous links, table-driven routing around dead tiles and
links, an AXI4 network interface and an APB4 configuration port.
`lny_mesh` joins up to 128 by 128 tiles wire for wire.

```
                 N link                       lny_router (one per tile)
                   |                 +-------------------------------------+
          +--------+--------+        |  lny_link x4 (TX replay, CRC,       |
 W link --+   lny_switch    +-- E    |   training, remap)                  |
          |  in / route /   |        |  lny_meso x4 (crossing, pad)        |
          |  guard / alloc  |        |  lny_switch (lny_in, lny_route,     |
          |  / xbar         |        |   lny_guard, lny_alloc, lny_xbar)   |
          +--------+--------+        |  lny_ni (AXI4 sub and manager, ROB) |
                   |     |           |  lny_cfg (APB4, register bus, log)  |
                 S link  | local     +-------------------------------------+
                         |
               +---------+---------+
   core AXI4 --+      lny_ni       +-- AXI4 to tile SRAM
               +-------------------+
```

## Features

- Two builds from one configuration struct (`lny_pkg::CFG`): large (7-bit
  coordinates, 256-bit flits, 7 VCs, 64-flit input buffers, 32 exception
  rectangles) and small (5-bit coordinates, 128-bit flits, 5 VCs, 32-flit
  buffers, 8 rectangles). The small build is selected by `rtl/lny_small.f`,
  which adds the define `LNY_BUILD_SMALL` to the large file list.
- Links with a 16-bit CRC and sequence number per word, go-back-N replay
  from a 32-flit buffer, positional acknowledgments, link-down after a
  programmed retry count, spare-wire remap at training, and a latency pad
  that makes link latency exactly L (4 to 16 cycles).
- Three-stage switch (input, allocate, traverse) with shared input
  buffers, lookahead routing through two table banks, XY on a table miss,
  a dead-neighbour mask, escape VCs with a per-class turn mask, and a guard
  that drops, answers and logs violating packets.
- AXI4 network interface with 64 read and 64 write tags, a 1,024-beat
  reorder buffer, per-ID ordering, 64-bit fetch-add and compare-swap on
  AWUSER, and an end-to-end timeout.
- APB4 register access with an error log of the last 16 events.

The specification is in `doc/`, starting with `doc/interface.rst`.

## Usage

```
make lint test elab ci-mutants # what CI runs, both builds
make lint test elab BUILD=large
make test TEST=link BUILD=small
make model                     # protocol models, outside CI
make synth SYNTH_TOP=lny_router
make latency                   # zero-load router latency
make test TEST=mesh RUNS=long  # 4x4 and 8x8 mesh runs, outside CI
```

`make test` prints one line per run and closes with `N passed, N failed`.
The team's synthesis, layout, simulation and equivalence tools are named
only in `tools/`, whose README says which tool runs each step.

## Status

This version holds the links, the switch, the network interface and the
APB side of the configuration unit, joined in `lny_router` and
`lny_mesh`. `make test` runs the unit testbenches of the library, the
configuration unit, the switch, the link pair and the network interface
on both builds, and the end-to-end mesh testbench on a 2x2 large mesh
with AXI reads, writes and atomics at every tile, bit flips, stuck wires,
a killed link and a tile reset. CI (`.ci/run`) runs `make lint test elab
ci-mutants`.

The time base, the slot logic, the TAP and the counters are not built,
so the scheduled traffic class, table commits, `make sim`, `make tap` and
`make pnr` do not work yet. The known issues below list what else is
missing.

## Measured results

Only figures measured by a make target are listed. Synthesis figures are
from the synthesis tool's own timing at the ASAP7 slow corner with ideal
clocks, before placement (see `doc/timing.rst`).

| figure | target | measured | make target |
|---|---|---|---|
| zero-load router latency, input to output boundary | 3 cycles | 3 cycles on every port pair and VC, 4 from injection | `make latency` |
| link latency | exactly L, 4 to 16 | exact at L = 4, 8 and 16 over phase steps, both builds | `make test TEST=link` |
| single-VC link throughput, shared pool | full rate | 100 % at L = 4 and 16, both builds | `make test TEST=link` (test `throughput`) |
| NI read round trip covered at full rate by 1,024 beats | about 1,080 cycles | 1,083 cycles (99 % at 1,093) | `make test TEST=ni` (test `throughput`) |
| link retry model | no error | no error, 916,200 states | `make model` |
| table-commit model | no error | no error, 83,838 states | `make model` |
| worst slack, `lny_link` large | 0 or better at 384 MHz | +176 ps | `make synth SYNTH_TOP=lny_link BUILD=large` |
| worst slack, `lny_switch` large | 0 or better at 384 MHz | -308 ps | `make synth SYNTH_TOP=lny_switch BUILD=large` |
| worst slack, `lny_ni` large | 0 or better at 384 MHz | -1,164 ps | `make synth SYNTH_TOP=lny_ni BUILD=large` |

The targets for scheduled traffic (2 + L per hop), the time base (all
counters within one cycle), saturation throughput with three dead tiles,
and loss-free table commits under traffic are not measured, because the
parts they need are not built.

## Known issues

| item | reason |
|---|---|
| time base (`lny_time`), slot logic (`lny_tdm`), TAP and counters are not built | `lny_router` ties the epoch to 0, both table banks to "not live, not released" (the state after reset, in which both banks can be written and packets use bank 0) and the NI's old-bank release to 1. TDO is held low. The time, slot and counter register blocks answer with an error. Scheduled flits are carried as best effort and dropped by the NI. Table commits, scheduled traffic and time sync cannot be used or tested. The TAP is specified in `doc/tap.rst`. |
| `make sim`, `make tap`, `make pnr`, `make coverage` and `make formal` fail with "not built yet" | the parts behind them are not built |
| switch misses 384 MHz by 308 ps before placement | two attempts at the input and allocate stages, see `doc/timing.rst` (`make synth SYNTH_TOP=lny_switch BUILD=large`) |
| NI misses 384 MHz by 1,164 ps before placement | two attempts. The response receiver's VC-state select (fan-out 52) feeds the 64-way tag lookup (`make synth SYNTH_TOP=lny_ni BUILD=large`) |
| tile top not re-synthesized since the fixes | its one run, before the link, switch and NI timing work, showed -1,706 ps (`make synth SYNTH_TOP=lny_router BUILD=large`) |
| mesh testbench: only 2x2 large runs are in CI | an 8x8 small build took over 50 minutes to compile on a loaded machine and did not finish, a 4x4 build about 13 minutes, and of the 4x4 runs only `smoke` was seen to pass. Those runs are in `dv/tb/mesh/runs.long` (`make test TEST=mesh RUNS=long`), not run. `make test BUILD=small MESH=8x8 FAULTS=tests/maps/dead3_link2.map SEED=11` builds the 8x8 mesh but has not been seen to finish. |
| a link with zero wire flight fails training | training computes a flight of -1/128 cycle from the two rounded-down phase codes and refuses it. The mesh run with `+flight=0` is kept as a known failure, and the mesh testbench otherwise draws flights of 60 to 300 ps |
| one-bit epoch can reuse a re-armed bank | table-commit model counterexample M-6 (`doc/model.rst`). The fix is to be chosen with the time base. |
| a table write lands one cycle after its request | it is checked against the live bank at the request, so once commits exist a commit in that cycle could let the write reach a live bank |
| link model not re-run against the RTL's reload timing | the RTL holds queued credits until the link is up and waits four cycles before launching the reload word; the model sends credits right after the reload |
| a wire that dies on a running link is not detected by the link | words whose bit matches the stuck level still pass. Software must watch CRC_ERRORS and request a retrain, which remaps without loss |
| mutants: the link, meso and NI shares are drawn but not yet in CI | their tests pass, but their kill runs had not finished when this version was cut. The tdm and time shares are not drawn because those units are not built. m12 is waived (see `dv/mutants/mutants.tsv`). |
| synthesis warns of array reads past the end in `lny_ram` (small build) | one SV-276 warning remains there |
| register-file macro behaviour is assumed | `lny_ram` relies on the macro holding its read data between reads, an active-high write mask and old data on a read-write collision, which the Liberty files do not state |
| NI performance limits | an atomic holds the manager side until it completes, `aw_ready` depends on AW and AR valid through logic, and a tag's 4-bit generation repeats after 16 timeouts of that tag |
| mesh testbench does not model phase drift, delays the forwarded clock but not the data wires, has no directed DR-1 fallback test, and does not measure saturation throughput | not written yet |
