#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : Apply each listed RTL fault to a copy and run its test
# =============================================================================
"""Every row of mutants.tsv names one line of the RTL, its text, the faulty
text and the test expected to catch it. The fault is applied to a copy of rtl/
and dv/ in the build folder, never to the tree itself. The test is first run on
an unmutated copy, which must pass. A mutant is killed only when its test
builds and then fails (a TEST FAILED line, an assertion, a non-zero exit or the
testbench's own cycle watchdog). A build error or a wall-clock time-out is
reported as such and counts as no kill."""

import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402  (shared Verilator options)


def read_table(path):
    with open(path) as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t",
            quoting=csv.QUOTE_NONE)]
    return rows


def read_tests(scope):
    """Tests and plusargs of a unit, without those its known_issues.txt lists."""
    if scope == "top":
        folder = os.path.join(ROOT, "dv", "tests")
    else:
        folder = os.path.join(ROOT, "dv", "unit", scope)
    known = set()
    known_path = os.path.join(folder, "known_issues.txt")
    if os.path.exists(known_path):
        known = {line.split()[0] for line in open(known_path) if line.split()}
    tests = []
    for line in open(os.path.join(folder, "tests.txt")):
        words = line.split()
        if words and not words[0].startswith("#") and words[0] not in known:
            tests.append((words[0], words[1:]))
    return tests


def plusargs_of(scope, test):
    for name, args in read_tests(scope):
        if name == test:
            return args
    raise SystemExit("run_mutants.py: no test %s for %s" % (test, scope))


def make_copy(tree, mutant=None):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(tree, part),
                        ignore=shutil.ignore_patterns("__pycache__"))
    if mutant is None:
        return None
    path = os.path.join(tree, mutant["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(mutant["line"]) - 1
    if mutant["old"] not in lines[index]:
        return "line %s of %s does not hold the old text" % (mutant["line"], mutant["file"])
    lines[index] = lines[index].replace(mutant["old"], mutant["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def build_and_run(tree, scope, test, timeout, jobs):
    if scope == "top":
        top, file_list = run_tests.TOP, "dv/tb/tb.f"
        extra = ()
    else:
        top, file_list = "tb_%s" % scope, "dv/unit/%s/tb.f" % scope
        extra = ("-O2",)
    mdir = os.path.join(tree, "obj")
    log = os.path.join(tree, "build.log")
    os.makedirs(mdir, exist_ok=True)
    command = ["verilator", *run_tests.VERILATOR_FLAGS, *extra, "--top-module", top, "-f",
               file_list, "-Mdir", mdir, "--output-groups", str(jobs)]
    make = ["make", "-j", str(jobs), "-C", mdir, "-f", "V%s.mk" % top,
            *run_tests.MAKE_OPTIONS, "V%s" % top]
    with open(log, "w") as handle:
        for step in (command, make):
            if subprocess.run(step, cwd=tree, stdout=handle, stderr=subprocess.STDOUT).returncode:
                return "build error"
    tests = read_tests(scope) if test == "*" else [(test, plusargs_of(scope, test))]
    for name, args in tests:
        if scope == "top" and not any(arg.startswith("+test=") for arg in args):
            args = args + ["+test=%s" % name]
        run_log = os.path.join(tree, "run_%s.log" % name)
        with open(run_log, "w") as handle:
            try:
                code = subprocess.run([os.path.join(mdir, "V%s" % top),
                                       "+verilator+rand+reset+2", *args], cwd=tree,
                                      stdout=handle, stderr=subprocess.STDOUT,
                                      timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                return "wall-clock time-out in %s" % name
        with open(run_log, errors="replace") as handle:
            text = handle.read()
        passed = code == 0 and any(line.startswith("TEST PASSED") for line in text.splitlines())
        failed = any(line.startswith("TEST FAILED") for line in text.splitlines())
        if failed or not passed:
            return "failed " + name
    return "passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", nargs="*", default=[])
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    rows = [row for row in read_table(args.table) if not args.only or row["id"] in args.only]

    # Each test must pass on the unmutated tree before its mutants count
    tests = sorted({(row["scope"], row["test"]) for row in rows})

    def baseline(item):
        scope, test = item
        tree = os.path.join(build, "base_%s_%s" % (scope, test))
        make_copy(tree)
        return item, build_and_run(tree, scope, test, args.timeout, 2)

    def mutate(row):
        tree = os.path.join(build, "m%s" % row["id"])
        problem = make_copy(tree, row)
        if problem:
            return row, "not applied: " + problem
        return row, build_and_run(tree, row["scope"], row["test"], args.timeout, 2)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = dict(pool.map(baseline, tests))
        results = list(pool.map(mutate, rows))

    killed = survived = broken = 0
    print("%-4s %-28s %-36s %s" % ("id", "result", "location", "unit"))
    for row, outcome in results:
        base = bases[(row["scope"], row["test"])]
        if base != "passed":
            verdict = "no base"
            broken += 1
        elif outcome.startswith("failed"):
            verdict = "killed by " + outcome.split()[1]
            killed += 1
        elif outcome == "passed":
            verdict = "waived" if row.get("waiver") else "SURVIVED"
            survived += 0 if row.get("waiver") else 1
        else:
            verdict = outcome
            broken += 1
        print("%-4s %-28s %-36s %s" % (row["id"], verdict, "%s:%s" % (row["file"], row["line"]),
                                         row["scope"]))
    print("mutants: %d killed, %d survived, %d not decided, of %d" %
          (killed, survived, broken, len(results)))
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
