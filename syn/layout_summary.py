#!/usr/bin/env python3
"""Print the layout figures of each routed top from the flow's reports."""

import argparse
import pathlib
import re
import sys

SLACK = re.compile(r"slack (\w+) (\S+) (setup|hold) (none|-?\d+\.\d)$")
COUNT = re.compile(r"(cells|macros|cell_area|macro_area|die_area|utilization) (\d+(?:\.\d+)?)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
POWER_TOTAL = re.compile(r"^Total +[-+.e0-9]+ +[-+.e0-9]+ +[-+.e0-9]+ +([-+.e0-9]+) ", re.MULTILINE)
SETUP_CORNER = "WC"
HOLD_CORNER = "BC"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def read_summary(path):
    slacks = {}
    figures = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        slack = SLACK.match(line)
        count = COUNT.match(line)
        if slack:
            corner, clock, check, value = slack.groups()
            slacks[(corner, clock, check)] = None if value == "none" else float(value)
        elif count:
            figures[count.group(1)] = float(count.group(2))
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    missing = {"cells", "macros", "cell_area", "macro_area", "utilization"} - figures.keys()
    if missing or not slacks:
        raise ReportError(f"{path}: no {', '.join(sorted(missing)) or 'slacks'}")
    return slacks, figures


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
    section = text.partition("finish report_checks -path_delay max\n")[2]
    start = re.search(r"Startpoint: (\S+)", section)
    end = re.search(r"Endpoint: (\S+)", section)
    if not start or not end:
        raise ReportError(f"{path}: no worst setup path")
    return start.group(1), end.group(1)


def summarize(top_dir):
    build, top = top_dir.parent.name, top_dir.name
    nickname = f"{top}_{build}"
    reports = top_dir / "reports/asap7" / nickname / "base"
    logs = top_dir / "logs/asap7" / nickname / "base"
    slacks, figures = read_summary(reports / "6_summary.rpt")
    drc = read_drc(logs / "5_2_route.log")
    power = read_power(reports / "6_finish.rpt")
    start, end = worst_path(reports / "6_finish.rpt")

    print(f"{top} ({build})")
    clocks = sorted({clock for _, clock, _ in slacks})
    corners = sorted({corner for corner, _, _ in slacks}, reverse=True)
    for clock in clocks:
        cells = []
        for corner in corners:
            for check in ("setup", "hold"):
                value = slacks.get((corner, clock, check))
                cells.append(f"{corner} {check} " + ("-" if value is None else f"{value:+.1f}"))
        print(f"  {clock:10} " + "  ".join(cells) + " ps")
    print(f"  cells {int(figures['cells'])}, macros {int(figures['macros'])}, "
          f"cell area {figures['cell_area']:.0f} um2, macro area {figures['macro_area']:.0f} um2, "
          f"utilization {figures['utilization']:.1f} %")
    print(f"  DRC violations {drc}, power {power * 1e3:.2f} mW at {SETUP_CORNER} (default activity)")
    print(f"  worst setup path {start} -> {end}")

    setup = [v for (c, _, k), v in slacks.items() if c == SETUP_CORNER and k == "setup" and v is not None]
    hold = [v for (c, _, k), v in slacks.items() if c == HOLD_CORNER and k == "hold" and v is not None]
    if not setup or not hold:
        raise ReportError(f"{top_dir}: no setup slack at {SETUP_CORNER} or hold slack at {HOLD_CORNER}")
    misses = []
    if min(setup) < 0:
        misses.append(f"setup {min(setup):+.1f} ps at {SETUP_CORNER}")
    if min(hold) < 0:
        misses.append(f"hold {min(hold):+.1f} ps at {HOLD_CORNER}")
    if drc:
        misses.append(f"{drc} DRC violations")
    print(f"  {top} ({build}): " + ("FAIL, " + ", ".join(misses) if misses else "pass"))
    return not misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tops", nargs="+", type=pathlib.Path, help="layout folders, build/<top>")
    arguments = parser.parse_args()
    passed = True
    for top_dir in arguments.tops:
        try:
            passed = summarize(top_dir) and passed
        except ReportError as error:
            print(f"{top_dir}: FAIL, {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
