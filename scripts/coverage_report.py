#!/usr/bin/env python3
"""Line, branch and covergroup figures of rtl/ from a merged Verilator coverage file.

Lines are the source lines that Verilator's line points (type line) span; a
line is hit when one of them is. Branches are Verilator's branch points (type
branch), one per arm. Points of one source position are merged across
instances and benches. Exit status 1 below the limits, on a missed bin or
when the data has no rtl/ points.
"""

import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0


def read_points(path):
    points = []
    with open(path) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rstrip().rsplit("' ", 1)
            fields = {}
            for item in body.split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def repository_path(name):
    path = os.path.normpath(name if os.path.isabs(name) else os.path.join(ROOT, name))
    return os.path.relpath(path, ROOT)


def span_lines(point):
    lines = set()
    for part in point.get("S", point.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


class Exclusions:
    """Rows of file, match and reason. The match is a line range (12 or
    12-20), a regular expression between slashes that the source line must
    match, or * for the whole file."""

    def __init__(self, path):
        self.rows = []
        self.used = collections.Counter()
        self.sources = {}
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "file":
                    continue
                if len(fields) != 3 or not fields[2].strip():
                    sys.exit(f"{path}:{number}: expected file, match and reason")
                self.rows.append((number, fields[0], fields[1]))

    def source_line(self, name, number):
        if name not in self.sources:
            with open(os.path.join(ROOT, name), errors="replace") as handle:
                self.sources[name] = handle.read().splitlines()
        lines = self.sources[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def excluded(self, name, number):
        for row, path, match in self.rows:
            if path != name:
                continue
            if match == "*":
                hit = True
            elif match.startswith("/") and match.endswith("/"):
                hit = re.search(match[1:-1], self.source_line(name, number)) is not None
            else:
                first, _, last = match.partition("-")
                hit = int(first) <= number <= int(last or first)
            if hit:
                self.used[row] += 1
                return True
        return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--annotate")
    args = parser.parse_args()

    if not os.path.exists(args.data):
        print(f"coverage: {args.data} does not exist")
        return 1
    points = read_points(args.data)
    exclusions = Exclusions(os.path.join(ROOT, args.exclusions))

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    bins = collections.Counter()
    excluded_lines = excluded_branches = 0
    for point in points:
        kind = point.get("t")
        if kind == "covergroup":
            bins[point["h"]] += point["count"]
            continue
        name = repository_path(point.get("f", ""))
        if not name.startswith("rtl/"):
            continue
        if kind == "line":
            for number in span_lines(point):
                if exclusions.excluded(name, number):
                    excluded_lines += 1
                    continue
                lines[name][number] = lines[name].get(number, 0) + point["count"]
        elif kind == "branch":
            number = int(point["l"])
            if exclusions.excluded(name, number):
                excluded_branches += 1
                continue
            key = (number, point.get("n", ""), point.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + point["count"]

    if not lines:
        print("coverage: the data holds no rtl/ line points")
        return 1

    print("| File | Lines hit | Lines | Branches hit | Branches |")
    print("|---|---|---|---|---|")
    total = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[name].values() if count)
        branch_hit = sum(1 for count in branches[name].values() if count)
        figures = [line_hit, len(lines[name]), branch_hit, len(branches[name])]
        total = [a + b for a, b in zip(total, figures)]
        print(f"| {name} | {figures[0]} / {figures[1]} | {percent(figures[0], figures[1]):.1f} % "
              f"| {figures[2]} / {figures[3]} | {percent(figures[2], figures[3]):.1f} % |")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"| total | {total[0]} / {total[1]} | {line_percent:.1f} % "
          f"| {total[2]} / {total[3]} | {branch_percent:.1f} % |")
    print(f"excluded: {excluded_lines} line and {excluded_branches} branch points "
          f"by {len(exclusions.rows)} rows of {args.exclusions}")
    for row, path, match in exclusions.rows:
        if not exclusions.used[row]:
            print(f"exclusion matches nothing: {args.exclusions}:{row} {path} {match}")

    missed_report = os.path.join(os.path.dirname(args.data), "missed.txt")
    with open(missed_report, "w") as handle:
        for name in sorted(lines):
            for number in sorted(n for n, count in lines[name].items() if not count):
                handle.write(f"{name}:{number}: line\n")
            for (number, column, arm), count in sorted(branches[name].items()):
                if not count:
                    handle.write(f"{name}:{number}: branch {arm} at column {column}\n")
    print(f"lines and branches not hit: {os.path.relpath(missed_report, ROOT)}")

    print("| Cover point bin | Hits |")
    print("|---|---|")
    for name in sorted(bins):
        print(f"| {name} | {bins[name]} |")
    missed = sorted(name for name, count in bins.items() if count == 0)
    for name in missed:
        print(f"bin missed: {name}")

    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, args.data],
                       cwd=ROOT, capture_output=True, text=True)

    failures = []
    if line_percent < LINE_LIMIT:
        failures.append(f"lines {line_percent:.1f} % below {LINE_LIMIT:.0f} %")
    if branch_percent < BRANCH_LIMIT:
        failures.append(f"branches {branch_percent:.1f} % below {BRANCH_LIMIT:.0f} %")
    if not bins:
        failures.append("no covergroup bins in the data")
    if missed:
        failures.append(f"{len(missed)} of {len(bins)} bins missed")
    for failure in failures:
        print(f"coverage: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
