#!/usr/bin/env python3
"""Unit layout summary"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
# The timer gives this slack, or more, where nothing is timed
UNTIMED = 1e29


def read_slack(text):
    """Read a slack, keeping the sign of one that rounds to zero."""
    value = float(text)
    if value == 0 and text.startswith("-"):
        return -1e-9
    return value


def read_summary(path):
    """Read the per-unit summary that the layout's final report writes."""
    figures = {}
    paths = []
    feedthroughs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "slack" and len(words) == 4:
                figures[(words[1], words[2])] = read_slack(words[3])
            elif words[0] == "path" and len(words) == 6:
                paths.append((words[1], words[2], float(words[3]), words[4], words[5]))
            elif words[0] == "feedthrough" and len(words) == 3:
                feedthroughs.append((words[1], words[2]))
            elif words[0] in ("cells", "macros", "unrouted", "wiring_faults", "feedthroughs",
                              "constraint_gaps") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] == "area" and len(words) == 2:
                figures["area"] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ValueError(f"{path}:{number}: unparsed line: {line}")
    if "feedthroughs" in figures and figures["feedthroughs"] != len(feedthroughs):
        raise ValueError(f"{path}: {figures['feedthroughs']} feed-throughs counted, "
                         f"{len(feedthroughs)} listed")
    return figures, paths, feedthroughs


def count_drc(path):
    """Count the violations in the router's DRC report."""
    text = path.read_text()
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    lines = [line for line in text.splitlines() if line.strip()]
    if lines and count == 0:
        raise ValueError(f"{path}: no violation found in a report that is not empty")
    return count


def unit_row(folder, unit):
    """Collect one unit's figures, or raise where a report is missing."""
    base = folder / unit
    flow_status = base / "flow_status"
    if not flow_status.exists():
        raise ValueError(f"{unit}: layout not run")
    status = flow_status.read_text().strip()
    if status == "synthesis":
        raise ValueError(f"{unit}: synthesis failed, see {base / 'synth.log'}")
    if status != "0":
        raise ValueError(f"{unit}: layout failed, see {base / 'flow.log'}")
    reports = base / "reports" / "asap7" / unit / "base"
    figures, paths, feedthroughs = read_summary(reports / "6_summary.rpt")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures:
                raise ValueError(f"{unit}: no {check} slack at {corner}")
    for key in ("cells", "macros", "area", "unrouted", "wiring_faults", "feedthroughs",
                "constraint_gaps"):
        if key not in figures:
            raise ValueError(f"{unit}: no {key} in the summary")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    eq_status = base / "eq" / "status"
    figures["eq"] = eq_status.read_text().strip() if eq_status.exists() else "not run"
    return figures, paths, feedthroughs


def main():
    folder = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("pnr: no unit named")
        return 1
    slack_names = [f"{corner} {check[:5]}" for corner in CORNERS for check in CHECKS]
    header = ("unit", *slack_names, "feed", "DRC", "unrouted", "cells", "macros", "area um2",
              "equivalence")
    row_format = "{:<10}" + "{:>10}" * 14 + "  {}"
    print(row_format.format(*header))
    failures = []
    all_paths = []
    all_feedthroughs = []
    for unit in units:
        try:
            figures, paths, feedthroughs = unit_row(folder, unit)
        except (OSError, ValueError) as error:
            print(f"{unit:<10} {error}")
            failures.append(unit)
            continue
        slacks = [figures[(corner, check)] for corner in CORNERS for check in CHECKS]
        if max(slacks) >= UNTIMED:
            print(f"{unit:<10} a check at one corner times no path")
            failures.append(unit)
            continue
        if figures["constraint_gaps"]:
            print(f"{unit:<10} a port lacks a delay or an endpoint is untimed, see the final report log")
            failures.append(unit)
            continue
        unrouted = figures["unrouted"] + figures["wiring_faults"]
        equivalent = figures["eq"] == "0"
        eq_text = "pass" if equivalent else f"fail ({figures['eq']})"
        print(row_format.format(
            unit, *(f"{slack:.1f}" for slack in slacks), figures["feedthroughs"], figures["drc"],
            unrouted, figures["cells"], figures["macros"], f"{figures['area']:.1f}", eq_text))
        if (min(slacks) < 0 or figures["feedthroughs"] or figures["drc"] or unrouted
                or not equivalent):
            failures.append(unit)
        all_paths += [(unit,) + path for path in paths]
        all_feedthroughs += [(unit,) + pair for pair in feedthroughs]

    # List the failing paths, worst first
    if all_paths:
        print("\nFailing paths (slack ps, start, end)")
        for unit, corner, check, slack, start, end in sorted(all_paths, key=lambda p: p[3]):
            print(f"{unit} {corner} {check} {slack:.1f} {start} -> {end}")

    # List the paths from an input port to an output port
    if all_feedthroughs:
        print("\nPaths from an input port to an output port")
        for unit, start, end in all_feedthroughs:
            print(f"{unit} {start} -> {end}")

    if failures:
        print(f"\npnr: {len(failures)} of {len(units)} units fail: {' '.join(failures)}")
        return 1
    print(f"\npnr: all {len(units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
