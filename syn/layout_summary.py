#!/usr/bin/env python3
"""Print the layout figures of each routed top from the flow's reports."""

import argparse
import math
import pathlib
import re
import sys

SLACK = re.compile(r"slack (\w+) (\S+) (setup|hold) (none|-?\d+\.\d)$")
COUNT = re.compile(r"(cells|macros|cell_area|macro_area|die_area|utilization|tie_cells|hold_buffers|nets|unrouted) "
                   r"(\d+(?:\.\d+)?)$")
SKEW = re.compile(r"skew (\w+) (none|-?\d+\.\d)$")
CROSSING = re.compile(r"(crossing|crossing_port|crossing_in|pointer_sample) (\w+) (none|-?\d+\.\d)$")
UNCONSTRAINED = re.compile(r"unconstrained (clock_port|strap) (\S+)$")
GAP = re.compile(r"constraint_gap (\S+)$")
GAPS = re.compile(r"constraint_gaps (\d+)$")
SHARE = re.compile(r"port_share (\w+) (-?\d+\.\d)$")
PERIOD = re.compile(r"period (\w+) (\d+\.\d)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
POWER_TOTAL = re.compile(r"^Total +[-+.e0-9]+ +[-+.e0-9]+ +[-+.e0-9]+ +([-+.e0-9]+) ", re.MULTILINE)
SETUP_CORNER = "WC"
HOLD_CORNER = "BC"

# Clock periods in ps: the core and link clocks at 384 MHz, TCK at 50 MHz
TARGET_PERIODS = {"core_clk": 2604.0, "core_clk_io": 2604.0, "tck": 20000.0}
LINK_CLOCK = re.compile(r"(rx|tx)_clk_\d+$")

# Clocks of each top, and the tops whose crossing reads leave on ports
CORE_CLOCKS = {"core_clk", "core_clk_io"}
TOP_CLOCKS = {
    "lny_router": CORE_CLOCKS | {"tck"} | {f"{side}_clk_{port}" for side in ("rx", "tx") for port in range(4)},
    "lny_link": CORE_CLOCKS | {"rx_clk_0", "tx_clk_0"},
    "lny_meso": CORE_CLOCKS | {"rx_clk_0"},
    "lny_switch": CORE_CLOCKS,
    "lny_ni": CORE_CLOCKS,
    "lny_time": CORE_CLOCKS,
    "lny_cfg": CORE_CLOCKS | {"tck"},
}
PORT_READ_TOPS = {"lny_link", "lny_meso"}

# The early flit's crossing read leaves the link on a port and ends in the
# switch, which reports its part from its early flit inputs (crossing_in)
# against the share that the link's output delay leaves it, so the tile's
# margin is the sum of the two less the wire between the units, which
# neither layout holds. The crossing unit's port reads end inside the
# link, whose layout holds it.
EARLY_FLIT_READER = "lny_switch"
EARLY_FLIT_SOURCE = "lny_link"

# The crossing must keep at least 400 ps at its least read distance, or the
# routed small router's core-clock skew plus two phase-code steps if that
# is larger. A unit is also held to its own skew.
CROSSING_MARGIN = 400.0
CODE_STEP = TARGET_PERIODS["core_clk"] / 64
ROUTER = "small/lny_router"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


# The report rounds to 0.1 ps, so a slack just under zero reads -0.0
def negative(value):
    return math.copysign(1.0, value) < 0


def target_period(clock):
    if LINK_CLOCK.match(clock):
        return TARGET_PERIODS["core_clk"]
    return TARGET_PERIODS.get(clock)


def read_summary(path):
    slacks = {}
    figures = {}
    periods = {}
    skews = {}
    crossings = {}
    unconstrained = {"clock_port": [], "strap": []}
    gaps = []
    gap_count = None
    shares = {}
    lines = [line for line in read(path).splitlines() if line.strip()]
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path}: cut short, no end line")
    for line in lines[:-1]:
        slack = SLACK.match(line)
        count = COUNT.match(line)
        period = PERIOD.match(line)
        skew = SKEW.match(line)
        crossing = CROSSING.match(line)
        untimed = UNCONSTRAINED.match(line)
        gap = GAP.match(line)
        gap_total = GAPS.match(line)
        share = SHARE.match(line)
        if share:
            shares[share.group(1)] = float(share.group(2))
        elif untimed:
            unconstrained[untimed.group(1)].append(untimed.group(2))
        elif gap:
            gaps.append(gap.group(1))
        elif gap_total:
            gap_count = int(gap_total.group(1))
        elif skew:
            if skew.group(2) != "none":
                skews[skew.group(1)] = float(skew.group(2))
        elif crossing:
            kind, corner, value = crossing.groups()
            crossings[(kind, corner)] = None if value == "none" else float(value)
        elif slack:
            corner, clock, check, value = slack.groups()
            slacks[(corner, clock, check)] = None if value == "none" else float(value)
        elif count:
            figures[count.group(1)] = float(count.group(2))
        elif period:
            periods[period.group(1)] = float(period.group(2))
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    missing = {"cells", "macros", "cell_area", "macro_area", "utilization", "tie_cells", "hold_buffers",
               "nets", "unrouted"} - figures.keys()
    if missing or not slacks:
        raise ReportError(f"{path}: no {', '.join(sorted(missing)) or 'slacks'}")
    if gap_count is None or gap_count != len(gaps):
        raise ReportError(f"{path}: no count of constraint gaps, or a count that does not match the list")

    # Every clock must run at its target period and time both checks at
    # both corners
    for clock in sorted(periods.keys() | {clock for _, clock, _ in slacks}):
        for corner in (SETUP_CORNER, HOLD_CORNER):
            for check in ("setup", "hold"):
                if slacks.get((corner, clock, check)) is None:
                    raise ReportError(f"{path}: no {check} slack of clock {clock} at {corner}")
        if clock not in periods:
            raise ReportError(f"{path}: no period of clock {clock}")
        if target_period(clock) is None:
            raise ReportError(f"{path}: clock {clock} has no target period")
        if periods[clock] != target_period(clock):
            raise ReportError(f"{path}: clock {clock} at {periods[clock]} ps, target {target_period(clock)} ps")
    # A top with a link crossing reports its read, its reads at the ports
    # (none where no read leaves on a port), its pointer samples and its
    # core-clock skew
    has_crossing = any(LINK_CLOCK.match(clock) and clock.startswith("rx") for clock in periods)
    if not has_crossing and any(kind != "crossing_in" for kind, _ in crossings):
        raise ReportError(f"{path}: crossing figures without a forwarded clock")
    if has_crossing:
        for kind in ("crossing", "crossing_port", "pointer_sample"):
            for corner in (SETUP_CORNER, HOLD_CORNER):
                if (kind, corner) not in crossings:
                    raise ReportError(f"{path}: no {kind} line at {corner}")
                if kind != "crossing_port" and crossings[(kind, corner)] is None:
                    raise ReportError(f"{path}: no {kind} slack at {corner}")
        if "core_clk" not in skews:
            raise ReportError(f"{path}: no core_clk skew")
    for kind in ("crossing_port", "crossing_in"):
        values = [crossings.get((kind, corner)) for corner in (SETUP_CORNER, HOLD_CORNER)]
        if any(value is not None for value in values) and None in values:
            raise ReportError(f"{path}: {kind} at one corner only")
    # Each port read and each early flit part comes with the share it assumes
    for corner in (SETUP_CORNER, HOLD_CORNER):
        timed = any(crossings.get((kind, corner)) is not None for kind in ("crossing_port", "crossing_in"))
        if timed != (corner in shares):
            raise ReportError(f"{path}: a port share at {corner} " + ("missing" if timed else "without its read"))
    figures["shares"] = shares
    figures["skews"] = skews
    figures["crossings"] = crossings
    figures["unconstrained"] = unconstrained
    figures["gaps"] = gaps
    return slacks, figures, periods


def read_drc(path):
    counts = VIOLATIONS.findall(read(path))
    if not counts:
        raise ReportError(f"{path}: no violation count of the detailed router")
    return int(counts[-1])


def read_power(path):
    text = read(path)
    section = text.partition("finish report_power")[2]
    corner = section.partition(f"Corner: {SETUP_CORNER}")[2]
    if not corner:
        raise ReportError(f"{path}: no power report at corner {SETUP_CORNER}")
    total = POWER_TOTAL.search(corner)
    if not total:
        raise ReportError(f"{path}: cannot parse the power total")
    return float(total.group(1))


def worst_path(path):
    text = read(path)
    section = text.partition("finish report_checks -path_delay max\n")[2].partition("=" * 20)[0]
    paths = []
    for block in section.split("Startpoint: ")[1:]:
        end = re.search(r"Endpoint: (\S+)", block)
        corner = re.search(r"Corner: (\S+)", block)
        slack = re.search(r"(-?\d+\.\d+) +slack \((?:MET|VIOLATED)\)", block)
        if not end or not corner or not slack:
            raise ReportError(f"{path}: cannot parse the setup path from {block.split()[0]}")
        paths.append((float(slack.group(1)), block.split()[0], end.group(1), corner.group(1)))
    if not paths:
        raise ReportError(f"{path}: no worst setup path")
    slack, start, end, corner = min(paths)
    return start, end, corner, slack


def layout_folders(top_dir):
    build, top = top_dir.parent.name, top_dir.name
    nickname = f"{top}_{build}"
    return top_dir / "reports/asap7" / nickname / "base", top_dir / "logs/asap7" / nickname / "base"


# Figures of another top of the same run that a crossing check needs
def other_top(tops, name, purpose):
    if name not in tops:
        raise ReportError(f"{purpose} needs {name} among the tops")
    reports, _ = layout_folders(tops[name])
    try:
        return read_summary(reports / "6_summary.rpt")[1]
    except ReportError as error:
        raise ReportError(f"no routed {name} for {purpose}: {error}") from error


# The routed small router's core-clock skew sets the crossing margin for
# every top
def router_skew(tops):
    figures = other_top(tops, ROUTER, "the crossing margin")
    if "core_clk" not in figures["skews"]:
        raise ReportError(f"{ROUTER}: no core_clk skew")
    return figures["skews"]["core_clk"]


def summarize(top_dir, tops):
    build, top = top_dir.parent.name, top_dir.name
    reports, logs = layout_folders(top_dir)

    # A layout with shorts stops before its final report, so the fault
    # count of detailed routing goes with the missing report
    try:
        slacks, figures, periods = read_summary(reports / "6_summary.rpt")
    except ReportError as error:
        try:
            note = f" (detailed routing left {read_drc(logs / '5_2_route.log')} violations)"
        except ReportError:
            note = ""
        raise ReportError(f"{error}{note}") from error
    if top not in TOP_CLOCKS:
        raise ReportError(f"{top_dir}: no clock list for top {top}")
    if set(periods) != TOP_CLOCKS[top]:
        raise ReportError(f"{top_dir}: clocks {', '.join(sorted(periods))}, expected "
                          f"{', '.join(sorted(TOP_CLOCKS[top]))}")
    if (top in PORT_READ_TOPS) != (figures["crossings"].get(("crossing_port", SETUP_CORNER)) is not None):
        raise ReportError(f"{top_dir}: crossing reads at the ports " + ("missing" if top in PORT_READ_TOPS
                                                                         else "not expected"))
    if (top == EARLY_FLIT_READER) != (figures["crossings"].get(("crossing_in", SETUP_CORNER)) is not None):
        raise ReportError(f"{top_dir}: the part of the early flit's crossing read "
                          + ("missing" if top == EARLY_FLIT_READER else "not expected"))
    drc = read_drc(logs / "5_2_route.log")
    power = read_power(reports / "6_finish.rpt")
    start, end, path_corner, path_slack = worst_path(reports / "6_finish.rpt")

    print(f"{top} ({build})")
    clocks = sorted({clock for _, clock, _ in slacks})
    corners = sorted({corner for corner, _, _ in slacks}, reverse=True)
    for clock in clocks:
        cells = []
        for corner in corners:
            for check in ("setup", "hold"):
                value = slacks.get((corner, clock, check))
                cells.append(f"{corner} {check} " + ("-" if value is None else f"{value:+.1f}"))
        print(f"  {clock:10} {periods[clock]:.0f} ps: " + "  ".join(cells) + " ps")
    print(f"  cells {int(figures['cells'])}, macros {int(figures['macros'])}, "
          f"cell area {figures['cell_area']:.0f} um2, macro area {figures['macro_area']:.0f} um2, "
          f"utilization {figures['utilization']:.1f} %")
    print(f"  DRC violations {drc}, unrouted nets {int(figures['unrouted'])} of {int(figures['nets'])}, "
          f"power {power * 1e3:.2f} mW at {SETUP_CORNER} (default activity)")
    print(f"  tie cells {int(figures['tie_cells'])}, hold buffers {int(figures['hold_buffers'])}")
    print(f"  worst setup path {start} -> {end}, {path_slack:+.1f} ps at {path_corner}")
    if figures["skews"]:
        print("  routed skew at " + SETUP_CORNER + ": "
              + ", ".join(f"{clock} {value:.1f} ps" for clock, value in sorted(figures["skews"].items())))
    untimed = figures["unconstrained"]
    print(f"  constraints: {len(figures['gaps'])} gaps; untimed by design {len(set(untimed['clock_port']))} "
          f"forwarded clock ports and {len(set(untimed['strap']))} register inputs fed by the straps alone")
    crossings = figures["crossings"]
    corners = (SETUP_CORNER, HOLD_CORNER)
    crossing_needed = None
    tile_needed = None
    tile_reads = {}
    if ("crossing", SETUP_CORNER) in crossings:
        skew = max(figures["skews"]["core_clk"], router_skew(tops))
        crossing_needed = max(CROSSING_MARGIN, skew + 2 * CODE_STEP)
        print("  crossing reads against 37/64 cycle, propagated clocks: "
              + ", ".join(f"{corner} {crossings[('crossing', corner)]:+.1f} ps" for corner in corners)
              + f" (at least {crossing_needed:.1f} ps)")
        if top in PORT_READ_TOPS:
            print("  crossing reads leaving on ports, forwarded tree counted, capturing tree outside this layout: "
                  + ", ".join(f"{corner} {crossings[('crossing_port', corner)]:+.1f} ps" for corner in corners)
                  + ("" if top == EARLY_FLIT_SOURCE
                     else f" (they end inside {EARLY_FLIT_SOURCE}, which holds this unit)"))
        if top == EARLY_FLIT_SOURCE:
            reader_name = f"{build}/{EARLY_FLIT_READER}"
            reader_figures = other_top(tops, reader_name, "the early flit's crossing read")
            reader = reader_figures["crossings"]
            if any(reader.get(("crossing_in", corner)) is None for corner in corners):
                raise ReportError(f"{reader_name}: no part of the early flit's crossing read")
            if "core_clk" not in reader_figures["skews"]:
                raise ReportError(f"{reader_name}: no core_clk skew")
            for corner in corners:
                if abs(reader_figures["shares"][corner] - figures["shares"][corner]) > 0.05:
                    raise ReportError(f"{reader_name}: its share of the early flit's read, "
                                      f"{reader_figures['shares'][corner]:.1f} ps, is not this unit's output delay "
                                      f"of {figures['shares'][corner]:.1f} ps at {corner}")
            tile_needed = max(crossing_needed, reader_figures["skews"]["core_clk"] + 2 * CODE_STEP)
            tile_reads = {corner: crossings[("crossing_port", corner)] + reader[("crossing_in", corner)]
                          for corner in corners}
            print(f"  with {EARLY_FLIT_READER}'s part of "
                  + ", ".join(f"{corner} {reader[('crossing_in', corner)]:+.1f} ps" for corner in corners)
                  + ", the tile's early flit read keeps "
                  + ", ".join(f"{corner} {tile_reads[corner]:+.1f} ps" for corner in corners)
                  + f" less the wire between the units (at least {tile_needed:.1f} ps)")
        print("  write-pointer samples against 14.5 code steps, propagated clocks: "
              + ", ".join(f"{corner} {crossings[('pointer_sample', corner)]:+.1f} ps" for corner in corners))
    if top == EARLY_FLIT_READER:
        print("  early flit inputs, this unit's part of the crossing read, capturing tree counted: "
              + ", ".join(f"{corner} {crossings[('crossing_in', corner)]:+.1f} ps" for corner in corners))

    # Setup is signed off at the slow corner and hold at the fast one, but a
    # negative slack at the other corner fails as well
    misses = []
    for corner in (SETUP_CORNER, HOLD_CORNER):
        for check in ("setup", "hold"):
            values = [v for (c, _, k), v in slacks.items() if c == corner and k == check and v is not None]
            if not values and (corner, check) in ((SETUP_CORNER, "setup"), (HOLD_CORNER, "hold")):
                raise ReportError(f"{top_dir}: no {check} slack at {corner}")
            below = [value for value in values if negative(value)]
            if below:
                misses.append(f"{check} {min(below):+.1f} ps at {corner}")
    if figures["gaps"]:
        misses.append(f"{len(figures['gaps'])} constraint gaps ({', '.join(figures['gaps'][:5])})")
    if crossing_needed is not None:
        for (kind, corner), value in sorted(figures["crossings"].items()):
            if kind == "crossing" and value < crossing_needed:
                misses.append(f"crossing read {value:+.1f} ps at {corner}, at least {crossing_needed:.1f} ps")
            if kind == "crossing_port" and value is not None and negative(value):
                misses.append(f"crossing read at a port {value:+.1f} ps at {corner}")
            if kind == "pointer_sample" and negative(value):
                misses.append(f"write-pointer sample {value:+.1f} ps at {corner}")
        for corner, value in tile_reads.items():
            if value < tile_needed:
                misses.append(f"early flit read {value:+.1f} ps at {corner} in the tile, "
                              f"at least {tile_needed:.1f} ps")
    if drc:
        misses.append(f"{drc} DRC violations")
    if figures["unrouted"]:
        misses.append(f"{int(figures['unrouted'])} unrouted nets")
    print(f"  {top} ({build}): " + ("FAIL, " + ", ".join(misses) if misses else "pass"))
    return not misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tops", nargs="+", type=pathlib.Path, help="layout folders, build/<top>")
    arguments = parser.parse_args()
    tops = {f"{top_dir.parent.name}/{top_dir.name}": top_dir for top_dir in arguments.tops}
    passed = True
    for top_dir in arguments.tops:
        try:
            passed = summarize(top_dir, tops) and passed
        except ReportError as error:
            print(f"{top_dir}: FAIL, {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
