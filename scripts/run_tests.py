#!/usr/bin/env python3
"""Run the test list, the coverage set or the whole CI set, and print `N passed, N failed`.

  run_tests.py tests [--test NAME --seed N --bench B]   tests of dv/tests/tests.list
  run_tests.py coverage                                 the list on the coverage build, then the report
  run_tests.py ci                                       lint, elab, formal, tests with coverage, mutants

Every run keeps its full output in build/logs/<bench>-<test>-<seed>.log
(build/coverage/logs/ for coverage runs).
"""

import argparse
import concurrent.futures
import json
import os
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.list")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "tests", "known_issues.list")
MUTANT_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.list")
EXCLUSIONS = os.path.join("dv", "coverage", "exclusions.tsv")
BUILD = "build"
COVERAGE_BUILD = os.path.join("build", "coverage")
COVERAGE_FLAGS = "--coverage-line --coverage-user"
# stress48 needs up to 17 minutes on the coverage build and about 15 on the
# plain one, so both get the same limit with room for a loaded machine
TEST_TIMEOUT = 1500


def read_rows(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                rows.append(line.split())
    return rows


def make(*targets, timeout=None):
    started = time.time()
    # make runs in its own process group, because a time-out that stopped make
    # alone would leave the simulator running
    process = subprocess.Popen(
        ["make", "-s", *targets],
        cwd=ROOT,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        output = f"{output}\ntimed out after {timeout} s"
        code = -1
    return code, output, time.time() - started


class Bench:
    """Where a set of runs builds, logs and keeps its coverage data."""

    def __init__(self, coverage):
        self.coverage = coverage
        self.build = COVERAGE_BUILD if coverage else BUILD
        self.logs = os.path.join(ROOT, self.build, "logs")
        self.data = os.path.join(ROOT, self.build, "data")
        self.timeout = TEST_TIMEOUT

    def variables(self):
        settings = [f"BUILD_DIR={self.build}"]
        if self.coverage:
            settings.append(f"COVERAGE_FLAGS={COVERAGE_FLAGS}")
        return settings

    def durations(self):
        path = os.path.join(self.logs, "durations.json")
        if not os.path.exists(path):
            return {}
        with open(path) as handle:
            return json.load(handle)

    def keep_durations(self, durations):
        with open(os.path.join(self.logs, "durations.json"), "w") as handle:
            json.dump(durations, handle, indent=1, sort_keys=True)

    def log_path(self, row):
        return os.path.join(self.logs, "-".join(row[:3]) + ".log")

    def data_path(self, row):
        return os.path.join(self.data, "-".join(row[:3]) + ".dat")


def run_test(bench, row):
    name, test, seed = row[:3]
    settings = bench.variables() + [f"BENCH={name}", f"TEST={test}", f"SEED={seed}"]
    if bench.coverage:
        if os.path.exists(bench.data_path(row)):
            os.remove(bench.data_path(row))
        settings.append(f"COVERAGE_FILE={bench.data_path(row)}")
    code, output, seconds = make("run-one", *settings, timeout=bench.timeout)
    with open(bench.log_path(row), "w") as handle:
        handle.write(output)
    passed = code == 0 and f"TEST {test} PASSED" in output
    return row, passed, output, seconds


def target_lines(output):
    return [line for line in output.splitlines() if line.startswith("TARGET")]


def run_tests(bench, rows, known, full_output):
    os.makedirs(bench.logs, exist_ok=True)
    os.makedirs(bench.data, exist_ok=True)
    results = []
    for name in sorted({row[0] for row in rows}):
        code, output, seconds = make(f"build-{name}", *bench.variables())
        if code != 0:
            print(output[-4000:])
            print(f"FAIL build-{name} ({seconds:.0f} s)")
            for row in rows:
                if row[0] == name:
                    results.append((row, False))
            rows = [row for row in rows if row[0] != name]
        else:
            print(f"built {name} ({seconds:.0f} s)")
    # the longest runs of the last time start first, so that stress48 does not
    # run alone at the end
    durations = bench.durations()
    rows = sorted(rows, key=lambda row: -durations.get("-".join(row[:3]), 0.0))
    jobs = max(1, os.cpu_count() or 1)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = pool.map(lambda row: run_test(bench, row), rows)
        for row, passed, output, seconds in runs:
            durations["-".join(row[:3])] = seconds
            label = " ".join(row[:3])
            if full_output:
                print(output, end="" if output.endswith("\n") else "\n")
            if passed:
                print(f"PASS {label} ({seconds:.0f} s)")
            else:
                if not full_output:
                    print("\n".join(output.strip().splitlines()[-15:]))
                status = "KNOWN" if tuple(row[:3]) in known else "FAIL"
                print(f"{status} {label} ({seconds:.0f} s), log {os.path.relpath(bench.log_path(row), ROOT)}")
            if not full_output:
                for line in target_lines(output):
                    print(f"  {line}")
            results.append((row, passed))
    bench.keep_durations(durations)
    return results


def coverage_report(bench, results):
    """Merge the data files of the runs and check the figures; True when it passes.
    A failed run stops before it writes its data, and its failure is counted
    with the tests, so only a passed run without data fails the coverage."""
    rows = [row for row, _ in results]
    files = [bench.data_path(row) for row in rows if os.path.exists(bench.data_path(row))]
    missing = [" ".join(row[:3]) for row, passed in results
               if passed and not os.path.exists(bench.data_path(row))]
    for row, passed in results:
        if not os.path.exists(bench.data_path(row)):
            print(f"coverage: no data from {' '.join(row[:3])}{'' if passed else ', which failed'}")
    if not files:
        print("coverage: no data files")
        return False
    merged = os.path.join(ROOT, bench.build, "merged.dat")
    merge = subprocess.run(
        ["verilator_coverage", "--write", merged, *files],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    if merge.returncode != 0:
        print(merge.stdout + merge.stderr)
        print("coverage: verilator_coverage could not merge the data")
        return False
    report = subprocess.run(
        [
            sys.executable,
            os.path.join(ROOT, "scripts", "coverage_report.py"),
            "--data",
            merged,
            "--exclusions",
            EXCLUSIONS,
            "--annotate",
            os.path.join(bench.build, "annotate"),
        ],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    print(report.stdout + report.stderr, end="")
    return report.returncode == 0 and not missing


def summary(results, known, extra_passed=0, extra_failed=0):
    passed = extra_passed + sum(1 for _, ok in results if ok)
    known_failed = [row for row, ok in results if not ok and tuple(row[:3]) in known]
    failed = extra_failed + sum(1 for _, ok in results if not ok) - len(known_failed)
    for row in known_failed:
        print(f"known issue, not counted: {' '.join(row[:3])}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["tests", "coverage", "ci"])
    parser.add_argument("--test")
    parser.add_argument("--seed")
    parser.add_argument("--bench")
    args = parser.parse_args()

    known = {tuple(row[:3]) for row in read_rows(KNOWN_ISSUES)}
    rows = read_rows(TEST_LIST)
    if args.bench:
        rows = [row for row in rows if row[0] == args.bench]
        if not rows:
            sys.exit(f"run_tests: no test of bench {args.bench} in dv/tests/tests.list")
    if args.test:
        rows = [row for row in rows if row[1] == args.test]
        if not rows:
            sys.exit(f"run_tests: {args.test} is not in dv/tests/tests.list")
        if args.seed:
            rows = [[row[0], args.test, args.seed] for row in rows]
    if not rows:
        sys.exit("run_tests: no tests")

    checks_passed = checks_failed = 0
    stages = []

    def record(stage, ok, seconds):
        nonlocal checks_passed, checks_failed
        checks_passed += ok
        checks_failed += not ok
        stages.append((stage, seconds))

    if args.mode == "ci":
        for target in ["lint", "elab", "formal"]:
            code, output, seconds = make(target)
            print(output[-4000:] if code else "", end="")
            print(f"{'PASS' if code == 0 else 'FAIL'} make {target} ({seconds:.0f} s)")
            record(f"make {target}", code == 0, seconds)

    # CI runs the tests once on the coverage build, which serves both checks
    bench = Bench(coverage=args.mode != "tests")
    started = time.time()
    results = run_tests(bench, rows, known, full_output=args.mode == "tests" and args.test is not None)
    stages.append(("tests", time.time() - started))

    if args.mode != "tests":
        started = time.time()
        ok = coverage_report(bench, results)
        print(f"{'PASS' if ok else 'FAIL'} coverage ({time.time() - started:.0f} s)")
        record("coverage report", ok, time.time() - started)

    if args.mode == "ci":
        started = time.time()
        units = [row[0] for row in read_rows(MUTANT_UNITS)]
        if units:
            result = subprocess.run(
                [sys.executable, os.path.join(ROOT, "scripts", "mutants.py"), "run", *units],
                cwd=ROOT,
                capture_output=True,
                text=True,
            )
            print(result.stdout + result.stderr)
            row_failures = 0
            for line in result.stdout.splitlines():
                fields = line.split()
                if len(fields) >= 3 and fields[0].startswith("M"):
                    if fields[2] in ("killed", "waived"):
                        checks_passed += 1
                    else:
                        row_failures += 1
            checks_failed += row_failures
            # a run that fails without naming a row failed as a whole
            if result.returncode != 0 and row_failures == 0:
                checks_failed += 1
        stages.append(("mutants", time.time() - started))
        for stage, seconds in stages:
            print(f"stage {stage}: {seconds / 60:.1f} min")

    return summary(results, known, checks_passed, checks_failed)


if __name__ == "__main__":
    sys.exit(main())
