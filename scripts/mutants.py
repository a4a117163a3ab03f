#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv.

The mutants are deliberate test bugs. Each is applied to a copy of the
repository under build/mutants/, never to rtl/ itself.

  mutants.py draw UNIT COUNT TEST     draw COUNT lines of UNIT once with shuf
  mutants.py add UNIT COUNT TEST      draw COUNT more, for rows whose line is gone
  mutants.py run [UNIT ...]           apply each row to a copy and run its test
  mutants.py prove ID                 eqy proof of a waived row, dv/mutants/ID.eqy

A waiver holds only while its row survives and its eqy proof passes.
"""

import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

# The sorter module is the calibration unit's re-sort, so it is drawn with
# that share.
UNIT_FILES = {
    "ingress": ["rtl/bcp_ingress*.v"],
    "merge": ["rtl/bcp_merge*.v"],
    "calib": ["rtl/bcp_calib.v", "rtl/bcp_sorter.v"],
    "coinc": ["rtl/bcp_coinc*.v"],
    "lor": ["rtl/bcp_lor*.v"],
    "hist": ["rtl/bcp_hist*.v"],
    "list": ["rtl/bcp_list.v"],
    "regs_axi": ["rtl/bcp_regs*.v", "rtl/bcp_axi.v"],
}

# fixed operator list, the first that applies to a drawn line is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(
    r"\b(if|case)\b|valid|ready|state|closed|full|empty|count|pop|grant|last|done|idle|enable|_en\b"
)
SKIP = re.compile(
    r"^\s*(//|input|output|inout|reg|wire|integer|localparam|parameter|module|endmodule|`|\.|assert|cover)"
)


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def unit_files(unit):
    import glob

    files = []
    for pattern in UNIT_FILES[unit]:
        files.extend(sorted(glob.glob(os.path.join(ROOT, pattern))))
    return [os.path.relpath(name, ROOT) for name in files]


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def candidates(unit):
    pools = {"control": [], "data": []}
    for name in unit_files(unit):
        with open(os.path.join(ROOT, name)) as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP.match(code) or mutate(code) is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                pools[kind].append(f"{name}:{number}")
    return pools


def line_text(place):
    name, number = place.rsplit(":", 1)
    with open(os.path.join(ROOT, name)) as source:
        return source.read().splitlines()[int(number) - 1].strip()


def shuf(items, count):
    if count <= 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def draw(unit, count, test, more=False):
    rows = read_table()
    drawn = [row for row in rows if row["unit"] == unit]
    if drawn and not more:
        sys.exit(f"mutants: {unit} was drawn already")
    if more and not drawn:
        sys.exit(f"mutants: {unit} was never drawn")
    pools = candidates(unit)
    taken = {row["old"] for row in drawn}
    for kind in pools:
        pools[kind] = [
            place for place in pools[kind] if line_text(place) not in taken
        ]
    # new rows restore the unit's split, half control rounded up
    control_drawn = sum(1 for row in drawn if row["class"] == "control")
    control = (len(drawn) + count + 1) // 2 - control_drawn
    control = max(0, min(count, control))
    picks = [("control", place) for place in shuf(pools["control"], control)]
    picks += [("data", place) for place in shuf(pools["data"], count - len(picks))]
    if len(picks) < count:
        sys.exit(f"mutants: {unit} has only {len(picks)} candidate lines")
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_file = not os.path.exists(TABLE)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(
                "# deliberate test bugs: each row is applied to a copy of rtl/ only\n"
            )
            handle.write("\t".join(COLUMNS) + "\n")
        for kind, place in picks:
            name, number = place.rsplit(":", 1)
            with open(os.path.join(ROOT, name)) as source:
                old = source.read().splitlines()[int(number) - 1].strip()
            new = mutate(old.split("//")[0].rstrip())
            fields = [f"M{next_id:02d}", unit, kind, name, number, old, new, test]
            handle.write("\t".join(fields) + "\n")
            next_id += 1


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # the drawn line is found by its text, nearest to where it was drawn, so
    # edits elsewhere in the file do not lose it
    places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return False
    index = min(places, key=lambda number: abs(number - (int(row["line"]) - 1)))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


# mutant builds differ in one module, so the compiler cache saves most of the work
ENVIRONMENT = dict(
    os.environ,
    OBJCACHE="ccache" if shutil.which("ccache") else "",
    CCACHE_DIR=os.path.join(WORK, "ccache"),
    CCACHE_BASEDIR=WORK,
    CCACHE_NOHASHDIR="1",
)


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for part in ["rtl", "dv", "mk", "Makefile"]:
        source = os.path.join(ROOT, part)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, part))
        else:
            shutil.copy(source, tree)


def build(tree, bench, test):
    # The synthesis front end must read the design as well, because the
    # simulation build only warns on faults such as an index out of range.
    command = ["yosys", "-q", "-p", "read_slang -f rtl/bcp.f --top bcp_top"]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    if result.returncode != 0:
        return False, result.stdout[-2000:] + result.stderr[-2000:]

    # unoptimized C++ builds in about half the time, and one test run does not
    # repay the optimizer
    command = ["make", "-s", f"build-{bench}", "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
    if bench == "common":
        # the common bench has one binary per configuration, and only the one
        # under test is built
        build_dir = os.path.join(tree, "build", "common")
        binary = os.path.join(build_dir, test, "Vtb")
        command = ["make", "-s", "-C", "dv/unit/common", f"BUILD_DIR={build_dir}", binary]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True, env=ENVIRONMENT)
    return result.returncode == 0, result.stdout[-2000:] + result.stderr[-2000:]


def execute(tree, bench, test, seed):
    # The test runs in its own process group, so that a time-out stops the
    # simulator as well as make.
    process = subprocess.Popen(
        ["make", "-s", "run-one", f"BENCH={bench}", f"TEST={test}", f"SEED={seed}"],
        cwd=tree,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=900)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "time-out", ""
    if process.returncode == 0 and f"TEST {test} PASSED" in output:
        return "passed", output[-400:]
    if "%Fatal" in output or "%Error" in output:
        return "failed", output[-400:]
    return "no verdict", output[-400:]


def run_one(row):
    tree = os.path.join(WORK, row["id"])
    copy_tree(tree)
    if not apply(row, tree):
        return row, "line gone", ""
    bench, test, seed = row["test"].split(":")
    built, log = build(tree, bench, test)
    if not built:
        return row, "build error", log
    verdict, output = execute(tree, bench, test, seed)
    verdict = {"passed": "survived", "failed": "killed"}.get(verdict, verdict)
    return row, verdict, output


# A kill counts only where the same test passes on the unmutated RTL.
BASELINE = os.path.join(WORK, "baseline")


def baseline_key(name):
    bench, test, _ = name.split(":")
    return bench, test if bench == "common" else ""


def baseline_build(key):
    return build(BASELINE, *key)


def baseline_check(name, built):
    ok, log = built
    if not ok:
        return "build error", log
    return execute(BASELINE, *name.split(":"))


def baseline(rows, jobs):
    copy_tree(BASELINE)
    tests = sorted({row["test"] for row in rows})
    builds = sorted({baseline_key(name) for name in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        built = dict(zip(builds, pool.map(baseline_build, builds)))
        return dict(zip(tests, pool.map(lambda name: baseline_check(name, built[baseline_key(name)]), tests)))


def prove(row):
    script = os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")
    if not os.path.exists(script):
        return False, f"no proof script dv/mutants/{row['id']}.eqy"
    tree = os.path.join(WORK, f"{row['id']}-eqy")
    shutil.rmtree(tree, ignore_errors=True)
    for side in ["gold", "gate"]:
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, side, "rtl"))
    if not apply(row, os.path.join(tree, "gate")):
        return False, "line gone"
    try:
        result = subprocess.run(
            ["eqy", "-f", "-j", "2", "-d", "proof", script],
            cwd=tree,
            capture_output=True,
            text=True,
            timeout=1800,
        )
    except (OSError, subprocess.TimeoutExpired) as error:
        return False, f"eqy did not finish: {error}"
    output = result.stdout + result.stderr
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in output
    return proved, output[-600:]


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 2 and not line.startswith("#") and fields[0] != "id":
                    waived[fields[0]] = fields[1]
    return waived


def selected_rows(units):
    rows = [row for row in read_table() if not units or row["unit"] in units]
    waived = read_waivers()
    if len(waived) > 2:
        sys.exit("mutants: more than two waivers")
    if not rows:
        sys.exit("mutants: no rows to run")
    return rows, waived


def judge(row, waived, reference):
    """Run one row against its baseline verdict and return its line of the report."""
    if reference[0] != "passed":
        verdict, detail = "no baseline", ""
    else:
        row, verdict, detail = run_one(row)
    if verdict == "survived" and row["id"] in waived:
        proved, log = prove(row)
        verdict = "waived" if proved else "unproved"
        detail = waived[row["id"]] if proved else log
    report = f"{row['id']} {row['unit']:8} {verdict:11} {row['file']}:{row['line']}"
    if verdict in ("build error", "line gone", "waived", "unproved"):
        report += "\n" + detail
    return verdict, report


def run(units):
    rows, waived = selected_rows(units)
    # every job builds a whole testbench, and the machine is shared
    jobs = int(os.environ.get("MUTANT_JOBS", "2"))
    reference = baseline(rows, jobs)
    for name, (verdict, detail) in reference.items():
        if verdict != "passed":
            print(f"baseline {name} {verdict}")
            print(detail)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcome = list(pool.map(lambda row: judge(row, waived, reference[row["test"]]), rows))
    for _, report in outcome:
        print(report)
    killed = sum(1 for verdict, _ in outcome if verdict in ("killed", "waived"))
    waivers = sum(1 for verdict, _ in outcome if verdict == "waived")
    failed = len(outcome) - killed
    print(f"mutants: {killed - waivers} killed, {waivers} waived, {failed} not killed")
    return 0 if failed == 0 else 1


def main():
    if len(sys.argv) >= 5 and sys.argv[1] in ("draw", "add"):
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[1] == "add")
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    if len(sys.argv) == 3 and sys.argv[1] == "prove":
        rows = [row for row in read_table() if row["id"] == sys.argv[2]]
        if not rows:
            sys.exit(f"mutants: no row {sys.argv[2]}")
        proved, log = prove(rows[0])
        print(log)
        print(f"{sys.argv[2]} {'proved equivalent' if proved else 'not proved'}")
        return 0 if proved else 1
    sys.exit(__doc__)


if __name__ == "__main__":
    sys.exit(main())
