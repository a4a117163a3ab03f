#!/usr/bin/env python3
"""Markdown table of the unit layouts from the flow's reports.

usage: syn/pnr_report.py <pnr directory> <unit>...
"""

import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")


class ReportError(Exception):
    pass


def read_unit_report(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        try:
            if fields[0] in ("cells", "macros", "unrouted_nets") and len(fields) == 2:
                figures[fields[0]] = int(fields[1])
            elif fields[0] == "cell_area" and len(fields) == 2:
                figures["cell_area"] = float(fields[1])
            elif fields[0] in ("setup_slack", "hold_slack") and len(fields) == 3:
                figures[(fields[0], fields[1])] = float(fields[2])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
    wanted = ["cells", "cell_area", "unrouted_nets"]
    wanted += [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    for key in wanted:
        if key not in figures:
            name = key if isinstance(key, str) else " ".join(key)
            raise ReportError(f"{path}: no {name} line")
    return figures


def router_violations(path):
    """Violations after the router's last iteration."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    counts = re.findall(r"Number of violations = (\d+)", path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count from the detailed router")
    return int(counts[-1])


def run_minutes(base):
    """Wall-clock minutes of make pnr, from the times it writes."""
    stamps = []
    for name in ("start_time", "end_time"):
        path = base / name
        if not path.is_file():
            raise ReportError(f"{path} is missing")
        try:
            stamps.append(int(path.read_text().split()[0]))
        except (ValueError, IndexError):
            raise ReportError(f"{path}: cannot parse a time") from None
    if stamps[1] < stamps[0]:
        raise ReportError(f"{base}: end_time is before start_time")
    return (stamps[1] - stamps[0]) / 60


def unit_row(pnr_dir, unit):
    base = pnr_dir / unit
    figures = read_unit_report(base / "reports" / PLATFORM / unit / "base" / "6_unit.rpt")
    violations = router_violations(base / "logs" / PLATFORM / unit / "base" / "5_2_route.log")
    slacks = [figures[(kind, corner)] for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    minutes = run_minutes(base)
    passed = violations == 0 and figures["unrouted_nets"] == 0 and min(slacks) >= 0.0
    return (
        f"| {unit} | {figures['cells']:,} | {figures['cell_area']:,.0f} "
        f"| {figures[('setup_slack', 'slow')]:.3f} | {figures[('hold_slack', 'fast')]:.3f} "
        f"| {violations} | {figures['unrouted_nets']} | {'pass' if passed else 'fail'} "
        f"| {minutes:.0f} |",
        passed,
    )


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    pnr_dir = Path(argv[1])
    rows = []
    failed = []
    for unit in argv[2:]:
        try:
            row, passed = unit_row(pnr_dir, unit)
        except ReportError as error:
            print(f"pnr report: {unit}: {error}", file=sys.stderr)
            row, passed = f"| {unit} | | | | | | | no report | |", False
        rows.append(row)
        if not passed:
            failed.append(unit)
    print("| Unit | Cells | Cell area (um2) | Setup slack, slow (ns) | Hold slack, fast (ns) "
          "| Router DRC violations | Unrouted nets | Result | Run time (min) |")
    print("|---|---:|---:|---:|---:|---:|---:|---|---:|")
    print("\n".join(rows))
    if failed:
        print(f"pnr report: failing: {' '.join(failed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
