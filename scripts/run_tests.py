#!/usr/bin/env python3
"""Run the test list, the coverage set or the whole CI set, and print `N passed, N failed`.

  run_tests.py tests [--test NAME --seed N --bench B]   tests of dv/tests/tests.list
  run_tests.py coverage                                 the list on the coverage build, then the report
  run_tests.py ci                                       lint, elab, formal, tests with coverage, mutants

In ci mode every check, bench build, test and mutant is one job of a single
queue, and up to CI_JOBS jobs (default: the number of cores) run at once. A
job starts once the jobs it needs have ended, the longest first.

Every run keeps its full output in build/logs/<bench>-<test>-<seed>.log
(build/coverage/logs/ for coverage runs).
"""

import argparse
import json
import os
import signal
import subprocess
import sys
import threading
import time
import traceback

import mutants

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.list")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "tests", "known_issues.list")
MUTANT_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.list")
EXCLUSIONS = os.path.join("dv", "coverage", "exclusions.tsv")
BUILD = "build"
COVERAGE_BUILD = os.path.join("build", "coverage")
# mk/coverage.vlt keeps the line points to rtl/, which is all the report reads,
# because the points of the testbench cost build and run time.
COVERAGE_FLAGS = f"--coverage-line --coverage-user {os.path.join(ROOT, 'mk', 'coverage.vlt')}"
# A test may use 45 minutes of processor time, which leaves stress48 room on
# either build. A shared machine can stretch that to several times as much wall
# time, so the wall limit is three times longer and only catches a test that
# waits without running.
TEST_CPU_LIMIT = 2700
TEST_TIMEOUT = 3 * TEST_CPU_LIMIT
# Without the durations of an earlier run in build/, stress48 would start
# wherever it falls in the list, and it alone sets the length of a CI run.
LONG_RUNS = {"top-stress48-1": 1200.0, "top-stress48_open_window-1": 1200.0}
# a bench build runs Verilator and the compiler on every core, so it goes first
BUILD_PRIORITY = 1.0e6
# The mutant rows wait for the baseline builds, and their chain is the longest
# after stress48.
MUTANT_CHAIN = 600.0
# The common bench builds one small binary per configuration, so make runs
# several. Every other bench is one Verilator build, which starts the compiler
# on every core itself, and a -j given to make here would cap it.
COMMON_JOBS = 4
# Every bench build compiles on all cores and a large one takes gigabytes, and
# each mutant builds a whole bench of its own, so only a few run at once.
GROUP_LIMITS = {"build": 3, "mutant": 4}

START = time.time()
PRINT = threading.Lock()


def say(text):
    with PRINT:
        print(text, flush=True)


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


def make(*targets, timeout=None, cpu_limit=None):
    started = time.time()
    command = ["make", "-s", *targets]
    if cpu_limit:
        command = ["sh", "-c", f'ulimit -t {cpu_limit} && exec "$@"', "sh", *command]
    # make runs in its own process group, because a time-out that stopped make
    # alone would leave the simulator running
    process = subprocess.Popen(
        command,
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


class Queue:
    """Jobs with a priority and the jobs they wait for. A job that raises
    prints its trace and has the result None, which every reader takes as a
    failure."""

    def __init__(self, slots, limits):
        self.slots = slots
        self.limits = limits
        self.jobs = {}
        self.results = {}
        self.times = {}
        self.groups = {}

    def add(self, name, action, after=(), priority=0.0, group=None):
        self.jobs[name] = (priority, tuple(after), action, group)

    def run(self):
        condition = threading.Condition()
        running = set()

        def work(name, action):
            try:
                result = action()
            except Exception:
                result = None
                say(f"FAIL {name}, the job crashed\n{traceback.format_exc()}")
            with condition:
                self.results[name] = result
                self.times[name] = (self.times[name][0], time.time())
                running.discard(name)
                condition.notify_all()

        with condition:
            while self.jobs or running:
                ready = [name for name, (_, after, _, _) in self.jobs.items()
                         if all(job in self.results for job in after)]
                ready.sort(key=lambda name: -self.jobs[name][0])
                busy = {}
                for name in running:
                    busy[self.groups[name]] = busy.get(self.groups[name], 0) + 1
                for name in ready:
                    if len(running) >= self.slots:
                        break
                    _, _, action, group = self.jobs[name]
                    if group in self.limits and busy.get(group, 0) >= self.limits[group]:
                        continue
                    del self.jobs[name]
                    busy[group] = busy.get(group, 0) + 1
                    self.groups[name] = group
                    running.add(name)
                    self.times[name] = (time.time(), None)
                    threading.Thread(target=work, args=(name, action), daemon=True).start()
                if self.jobs and not running:
                    raise RuntimeError(f"jobs wait for unknown jobs: {sorted(self.jobs)}")
                condition.wait()
        return self.results

    def span(self, prefix):
        """First start and last end of the jobs whose names begin with prefix."""
        times = [value for name, value in self.times.items() if name.startswith(prefix)]
        if not times:
            return None
        return min(start for start, _ in times), max(end for _, end in times)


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
    code, output, seconds = make("run-one", *settings, timeout=bench.timeout, cpu_limit=TEST_CPU_LIMIT)
    with open(bench.log_path(row), "w") as handle:
        handle.write(output)
    passed = code == 0 and f"TEST {test} PASSED" in output
    return passed, output, seconds


def target_lines(output):
    return [line for line in output.splitlines() if line.startswith("TARGET")]


def elapsed():
    return f"{(time.time() - START) / 60:5.1f} min"


def queue_tests(queue, bench, rows, known, full_output):
    """Add a build job per bench and a run job per row; return the name of each row's job."""
    os.makedirs(bench.logs, exist_ok=True)
    os.makedirs(bench.data, exist_ok=True)
    durations = bench.durations()
    for key, seconds in LONG_RUNS.items():
        durations.setdefault(key, seconds)

    def build(name):
        jobs = [f"-j{COMMON_JOBS}"] if name == "common" else []
        code, output, seconds = make(*jobs, f"build-{name}", *bench.variables())
        if code != 0:
            say(f"{output[-4000:]}\nFAIL build-{name} ({seconds:.0f} s) at {elapsed()}")
        else:
            say(f"built {name} ({seconds:.0f} s) at {elapsed()}")
        return code == 0

    def test(row):
        label = " ".join(row[:3])
        if queue.results[f"build {bench.build} {row[0]}"] is not True:
            say(f"FAIL {label}, its bench did not build")
            return False, 0.0
        passed, output, seconds = run_test(bench, row)
        lines = []
        if full_output:
            lines.append(output.rstrip("\n"))
        if passed:
            lines.append(f"PASS {label} ({seconds:.0f} s) at {elapsed()}")
        else:
            if not full_output:
                lines.append("\n".join(output.strip().splitlines()[-15:]))
            status = "KNOWN" if tuple(row[:3]) in known else "FAIL"
            lines.append(f"{status} {label} ({seconds:.0f} s) at {elapsed()}, "
                         f"log {os.path.relpath(bench.log_path(row), ROOT)}")
        if not full_output:
            lines.extend(f"  {line}" for line in target_lines(output))
        say("\n".join(lines))
        return passed, seconds

    names = {}
    for name in sorted({row[0] for row in rows}):
        longest = max(durations.get("-".join(row[:3]), 0.0) for row in rows if row[0] == name)
        queue.add(f"build {bench.build} {name}", lambda name=name: build(name),
                  priority=BUILD_PRIORITY + longest, group="build")
    for row in rows:
        key = "-".join(row[:3])
        names[key] = f"test {bench.build} {key}"
        queue.add(names[key], lambda row=row: test(row), after=[f"build {bench.build} {row[0]}"],
                  priority=durations.get(key, 0.0))
    return names


def test_results(queue, bench, rows, names):
    durations = bench.durations()
    results = []
    for row in rows:
        key = "-".join(row[:3])
        outcome = queue.results.get(names[key])
        passed = isinstance(outcome, tuple) and outcome[0] is True
        if passed or (isinstance(outcome, tuple) and outcome[1]):
            durations[key] = outcome[1]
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


def queue_checks(queue):
    def check(target):
        code, output, seconds = make(target)
        say(f"{output[-4000:] if code else ''}"
            f"{'PASS' if code == 0 else 'FAIL'} make {target} ({seconds:.0f} s) at {elapsed()}")
        return code == 0

    for target in ["lint", "elab", "formal"]:
        queue.add(f"check {target}", lambda target=target: check(target), priority=BUILD_PRIORITY / 2)


def queue_mutants(queue, durations):
    """Add the baseline builds and runs and one job per row. Return the row jobs,
    or None when the table or its waivers cannot be run at all."""
    units = [row[0] for row in read_rows(MUTANT_UNITS)]
    if not units:
        return []
    try:
        rows, waived = mutants.selected_rows(units)
    except SystemExit as error:
        say(f"FAIL mutants: {error}")
        return None
    mutants.copy_tree(mutants.BASELINE)
    tests = sorted({row["test"] for row in rows})

    def seconds_of(name):
        return durations.get(name.replace(":", "-"), 0.0)

    for key in sorted({mutants.baseline_key(name) for name in tests}):
        users = sum(1 for row in rows if mutants.baseline_key(row["test"]) == key)
        queue.add(f"mutants build {'-'.join(filter(None, key))}",
                  lambda key=key: mutants.baseline_build(key),
                  priority=BUILD_PRIORITY + MUTANT_CHAIN + users, group="build")

    def check(name):
        key = mutants.baseline_key(name)
        built = queue.results[f"mutants build {'-'.join(filter(None, key))}"]
        verdict, detail = mutants.baseline_check(name, built or (False, "the build job crashed"))
        if verdict != "passed":
            say(f"baseline {name} {verdict}\n{detail}")
        return verdict, detail

    for name in tests:
        key = mutants.baseline_key(name)
        queue.add(f"mutants baseline {name}", lambda name=name: check(name),
                  after=[f"mutants build {'-'.join(filter(None, key))}"], priority=seconds_of(name))

    def judge(row):
        reference = queue.results[f"mutants baseline {row['test']}"] or ("crash", "")
        verdict, report = mutants.judge(row, waived, reference)
        say(f"{report} at {elapsed()}")
        return verdict

    names = []
    for row in rows:
        names.append(f"mutants row {row['id']}")
        queue.add(names[-1], lambda row=row: judge(row), after=[f"mutants baseline {row['test']}"],
                  priority=seconds_of(row["test"]) + 60.0, group="mutant")
    return names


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
    queue = Queue(int(os.environ.get("CI_JOBS", os.cpu_count() or 1)), GROUP_LIMITS)

    # CI runs the tests once on the coverage build, which serves both checks
    bench = Bench(coverage=args.mode != "tests")
    names = queue_tests(queue, bench, rows, known,
                        full_output=args.mode == "tests" and args.test is not None)
    mutant_rows = []
    if args.mode == "ci":
        queue_checks(queue)
        mutant_rows = queue_mutants(queue, bench.durations())
        if mutant_rows is None:
            checks_failed += 1
            mutant_rows = []
    queue.run()
    results = test_results(queue, bench, rows, names)

    if args.mode == "ci":
        for target in ["lint", "elab", "formal"]:
            ok = queue.results[f"check {target}"] is True
            checks_passed += ok
            checks_failed += not ok
        verdicts = [queue.results[name] for name in mutant_rows]
        killed = sum(1 for verdict in verdicts if verdict in ("killed", "waived"))
        waivers = sum(1 for verdict in verdicts if verdict == "waived")
        checks_passed += killed
        checks_failed += len(verdicts) - killed
        if verdicts:
            print(f"mutants: {killed - waivers} killed, {waivers} waived, {len(verdicts) - killed} not killed")

    if args.mode != "tests":
        started = time.time()
        ok = coverage_report(bench, results)
        print(f"{'PASS' if ok else 'FAIL'} coverage ({time.time() - started:.0f} s)")
        checks_passed += ok
        checks_failed += not ok
        queue.times["coverage report"] = (started, time.time())

    # wall time of each phase, from the start of the run
    for label, prefix in [("lint", "check lint"), ("elab", "check elab"), ("formal", "check formal"),
                          ("bench builds", f"build {bench.build}"), ("tests", f"test {bench.build}"),
                          ("stress48", f"test {bench.build} top-stress48-"),
                          ("mutants", "mutants "), ("coverage report", "coverage report")]:
        span = queue.span(prefix)
        if span:
            first, last = span
            print(f"phase {label}: {(first - START) / 60:.1f} to {(last - START) / 60:.1f} min, "
                  f"{(last - first) / 60:.1f} min")
    print(f"phase all: {(time.time() - START) / 60:.1f} min on {queue.slots} job slots")

    return summary(results, known, checks_passed, checks_failed)


if __name__ == "__main__":
    sys.exit(main())
