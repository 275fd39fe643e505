#!/usr/bin/env python3
"""usage: pnr_table.py BUILD_DIR UNIT..

Tables the layout figures of each unit from the flow's reports in BUILD_DIR/UNIT. A unit passes
with every net routed, no router DRC violation and no negative setup or hold slack at either
corner. A block of a parent is timed from register to register, and its setup slack under the
budgets of its ports is listed below the table. Exits 1 when a report is missing, a line cannot be
read or a unit does not pass.
"""

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
REPORT_LINE = re.compile(r"^(\w+)((?: [A-Z]+)?) (-?[0-9.]+|none)$")


class ReportError(Exception):
    pass


def read_unit_report(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        found = REPORT_LINE.match(line.strip())
        if not found:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        name, corner, value = found.groups()
        if value == "none":
            raise ReportError(f"{path}:{number}: no timed path for {name}{corner}")
        figures[name + corner.replace(" ", "_")] = float(value)
    needed = [f"{side}_slack_{corner}" for side in ("setup", "hold") for corner in CORNERS]
    needed += ["cells", "macros", "die_area", "utilization", "nets", "unrouted_nets"]
    missing = [name for name in needed if name not in figures]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return figures


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    try:
        metrics = json.loads(path.read_text())
        return int(metrics["detailedroute__route__drc_errors"])
    except (ValueError, KeyError) as error:
        raise ReportError(f"{path}: no DRC count ({error})") from error


def read_times(path):
    if not path.is_file():
        raise ReportError(f"no layout status {path}, the layout has not finished")
    times = {}
    for line in path.read_text().splitlines():
        found = re.match(r"^(synthesis|layout)_s (\d+)$", line.strip())
        if not found:
            raise ReportError(f"{path}: cannot read '{line}'")
        times[found.group(1)] = int(found.group(2))
    if set(times) != {"synthesis", "layout"}:
        raise ReportError(f"{path}: synthesis or layout time missing")
    return times


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__.strip().splitlines()[0])
    build = pathlib.Path(sys.argv[1])
    header = ("unit", "cells", "macros", "die um2", "util %", "setup WC", "hold WC", "setup BC",
              "hold BC", "DRC", "unrouted", "minutes", "result")
    rows = []
    problems = []
    budgets = []
    for unit in sys.argv[2:]:
        folder = build / unit
        flow = f"asap7/{unit}/base"
        try:
            figures = read_unit_report(folder / "reports" / flow / "6_unit.rpt")
            drc = read_drc(folder / "logs" / flow / "5_2_route.json")
            times = read_times(folder / "layout.status")
        except ReportError as error:
            problems.append(f"{unit}: {error}")
            rows.append((unit,) + ("-",) * 11 + ("no figures",))
            continue
        if any(f"budget_setup_slack_{corner}" in figures for corner in CORNERS):
            budgets.append(f"{unit}: setup slack under its budgets " + ", ".join(
                f"{figures[f'budget_setup_slack_{corner}']:+.1f} ps at {corner}" for corner in CORNERS))
        slacks = [figures[f"{side}_slack_{corner}"] for corner in CORNERS for side in ("setup", "hold")]
        misses = []
        if figures["unrouted_nets"] > 0:
            misses.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
        if drc > 0:
            misses.append(f"{drc} DRC violations")
        if min(slacks) < 0:
            misses.append("negative slack")
        if misses:
            problems.append(f"{unit}: {', '.join(misses)}")
        rows.append((unit, f"{figures['cells']:,.0f}", f"{figures['macros']:.0f}",
                     f"{figures['die_area']:,.0f}", f"{figures['utilization']:.1f}",
                     f"{slacks[0]:+.1f}", f"{slacks[1]:+.1f}", f"{slacks[2]:+.1f}", f"{slacks[3]:+.1f}",
                     str(drc), f"{figures['unrouted_nets']:.0f}",
                     f"{(times['synthesis'] + times['layout']) / 60:.0f}",
                     "FAIL" if misses else "pass"))

    widths = [max(len(str(row[column])) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) if column else str(cell).ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    print("slacks in ps at 1,739 ps; minutes of synthesis and layout")
    for budget in budgets:
        print(f"pnr: {budget}")
    for problem in problems:
        print(f"pnr: {problem}")
    print(f"pnr: {len(rows) - len(problems)} of {len(rows)} units pass")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
