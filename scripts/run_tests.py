#!/usr/bin/env python3
"""Run the test list, or the whole CI set, and print `N passed, N failed`.

  run_tests.py tests [--test NAME --seed N]   tests of dv/tests/tests.list
  run_tests.py ci                             lint, elab, tests and mutants
"""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.list")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "tests", "known_issues.list")
MUTANT_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.list")
TEST_TIMEOUT = 900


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
    try:
        result = subprocess.run(
            ["make", "-s", *targets],
            cwd=ROOT,
            capture_output=True,
            text=True,
            timeout=timeout,
        )
        output, code = result.stdout + result.stderr, result.returncode
    except subprocess.TimeoutExpired as expired:
        output, code = f"timed out after {expired.timeout} s", -1
    return code, output, time.time() - started


def run_test(row):
    bench, test, seed = row[:3]
    code, output, seconds = make(
        "run-one", f"BENCH={bench}", f"TEST={test}", f"SEED={seed}", timeout=TEST_TIMEOUT
    )
    passed = code == 0 and f"TEST {test} PASSED" in output
    return row, passed, output, seconds


def run_tests(rows, known):
    results = []
    for bench in sorted({row[0] for row in rows}):
        code, output, seconds = make(f"build-{bench}")
        if code != 0:
            print(output[-4000:])
            print(f"FAIL build-{bench} ({seconds:.0f} s)")
            for row in rows:
                if row[0] == bench:
                    results.append((row, False))
            rows = [row for row in rows if row[0] != bench]
        else:
            print(f"built {bench} ({seconds:.0f} s)")
    jobs = max(1, os.cpu_count() or 1)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, passed, output, seconds in pool.map(run_test, rows):
            name = " ".join(row[:3])
            if passed:
                print(f"PASS {name} ({seconds:.0f} s)")
            else:
                tail = "\n".join(output.strip().splitlines()[-15:])
                label = "KNOWN" if tuple(row[:3]) in known else "FAIL"
                print(f"{label} {name} ({seconds:.0f} s)\n{tail}")
            results.append((row, passed))
    return results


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
    parser.add_argument("mode", choices=["tests", "ci"])
    parser.add_argument("--test")
    parser.add_argument("--seed")
    parser.add_argument("--bench")
    args = parser.parse_args()

    known = {tuple(row[:3]) for row in read_rows(KNOWN_ISSUES)}
    rows = read_rows(TEST_LIST)
    if args.test:
        rows = [row for row in rows if row[1] == args.test]
        if args.bench:
            rows = [row for row in rows if row[0] == args.bench]
        if not rows:
            sys.exit(f"run_tests: {args.test} is not in dv/tests/tests.list")
        if args.seed:
            rows = [[row[0], args.test, args.seed] for row in rows]
    if not rows:
        sys.exit("run_tests: no tests")

    checks_passed = checks_failed = 0
    if args.mode == "ci":
        for target in ["lint", "elab", "formal"]:
            code, output, seconds = make(target)
            print(output[-4000:] if code else "", end="")
            print(f"{'PASS' if code == 0 else 'FAIL'} make {target} ({seconds:.0f} s)")
            checks_passed += code == 0
            checks_failed += code != 0

    results = run_tests(rows, known)

    if args.mode == "ci":
        units = [row[0] for row in read_rows(MUTANT_UNITS)]
        if units:
            result = subprocess.run(
                [sys.executable, os.path.join(ROOT, "scripts", "mutants.py"), "run", *units],
                cwd=ROOT,
                capture_output=True,
                text=True,
            )
            print(result.stdout + result.stderr)
            for line in result.stdout.splitlines():
                fields = line.split()
                if len(fields) >= 3 and fields[0].startswith("M"):
                    if fields[2] in ("killed", "waived"):
                        checks_passed += 1
                    else:
                        checks_failed += 1
            if result.returncode != 0 and "killed" not in result.stdout:
                checks_failed += 1

    return summary(results, known, checks_passed, checks_failed)


if __name__ == "__main__":
    sys.exit(main())
