#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : Apply each listed RTL fault to a copy and run its test
# =============================================================================
"""Every row of mutants.tsv names one line of the RTL, its text, the faulty
text and the unit or top-level test that catches it. The faults of one
testbench are applied together to one copy of rtl/ and dv/ in the build folder,
never to the tree itself, each behind a select that the +mutant=<id> plusarg
sets, so one build serves every mutant of that testbench and each run has
exactly one fault active. Tests named top/<test> run in the top-level
testbench, whose build runs under --top-wrapper when one is given. Each named test is first run with no fault selected, where it must pass.
A mutant is killed only when its test then fails (a TEST FAILED line, an
assertion, a non-zero exit or the testbench's own cycle watchdog). A build
error, a fault that cannot be applied or a wall-clock time-out counts as no
kill and fails the run. A mutant that survives is accepted only with an
equivalence proof that passes in eqy or with a written waiver, and at most two
rows may be waived."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, HERE)
import candidates  # noqa: E402  (unit of each RTL file)
import run_tests  # noqa: E402  (shared Verilator options)

MAX_WAIVERS = 2
RUNS_PER_BENCH = 4
SELECT = "mutant_select"
TOP = "top"

# Each mutant runs one short test, so the generated code is compiled for build time
MAKE_OPTIONS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

BINARY_OPERATOR = re.compile(r"^\s*(&&|\|\||[-+*/%&|^<>=!?:,])|(&&|\|\||[-+*/%&|^<>=?:,])\s*$")


# =============================================================================
# Table and test lists
# =============================================================================

def read_table(path):
    with open(path) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t", quoting=csv.QUOTE_NONE))


def read_tests(unit):
    """Tests and plusargs of a unit, without those its known_issues.txt lists. The bench
    top is the top-level testbench, whose tests take +test and +seed as its runner gives
    them."""
    if unit == TOP:
        tests = []
        known = run_tests.read_known(os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
        for name, args in run_tests.read_list(os.path.join(ROOT, "dv", "tests", "tests.txt")):
            if name in known:
                continue
            if not any(arg.startswith("+test=") for arg in args):
                args = ["+test=" + name] + args
            seed = next((arg[6:] for arg in args if arg.startswith("+seed=")), "1")
            tests.append((name, ["+verilator+seed+" + seed] + args))
        return tests
    folder = os.path.join(ROOT, "dv", "unit", unit)
    known = set()
    known_path = os.path.join(folder, "known_issues.txt")
    if os.path.exists(known_path):
        known = {line.split()[0] for line in open(known_path)
                 if line.split() and not line.startswith("#")}
    tests = []
    for line in open(os.path.join(folder, "tests.txt")):
        words = line.split()
        if words and not words[0].startswith("#") and words[0] not in known:
            tests.append((words[0], words[1:]))
    return tests


def bench_of(row):
    """Unit testbench and test of a row. A test named bench/test runs in another testbench."""
    if "/" in row["test"]:
        return tuple(row["test"].split("/", 1))
    return row["unit"], row["test"]


def plusargs_of(unit, test):
    for name, args in read_tests(unit):
        if name == test:
            return args
    return None


# =============================================================================
# Faults
# =============================================================================

def balanced(text):
    depth = 0
    for char in text:
        depth += char in "([{"
        depth -= char in ")]}"
        if depth < 0:
            return False
    return depth == 0


def split_assignment(body):
    """Splits a whole statement 'lhs = rhs;' or 'lhs <= rhs;' at its top-level operator."""
    if not body.rstrip().endswith(";"):
        return None
    depth = 0
    for index, char in enumerate(body):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth:
            continue
        if body.startswith("<=", index):
            return body[:index], "<=", body[index + 2:].rstrip()[:-1].strip()
        if char == "=" and body[index + 1] != "=" and body[index - 1] not in "=!<>":
            return body[:index], "=", body[index + 1:].rstrip()[:-1].strip()
    return None


def select_line(line, old, new, ident):
    """The line with the fault behind a select, or None when its form is not one handled.
    The select chooses between the whole old and new right-hand side or condition, so
    each choice parses exactly as the unselected line does."""
    choice = "(%s == %s)" % (SELECT, ident)
    new_line = line.replace(old, new, 1)
    condition = re.compile(r"^(\s*(?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin\s*)$")
    old_match, new_match = condition.match(line), condition.match(new_line)
    if old_match and new_match and balanced(old_match.group(2)) and \
            old_match.group(1) == new_match.group(1):
        return "%s(%s ? (%s) : (%s))%s" % (old_match.group(1), choice, new_match.group(2),
                                           old_match.group(2), old_match.group(3))
    old_parts, new_parts = split_assignment(line), split_assignment(new_line)
    if old_parts and new_parts and old_parts[:2] == new_parts[:2]:
        return "%s%s %s ? (%s) : (%s);" % (old_parts[0], old_parts[1], choice, new_parts[2],
                                          old_parts[2])
    # A term of a statement that continues on the next line
    if balanced(old) and balanced(new) and not BINARY_OPERATOR.search(old) and \
            not BINARY_OPERATOR.search(new):
        return line.replace(old, "(%s ? (%s) : (%s))" % (choice, new, old), 1)
    return None


def make_copy(tree):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(tree, part),
                        ignore=shutil.ignore_patterns("__pycache__"))


def locate(lines, row):
    """Index of the line holding the old text nearest the line of the draw, or None when
    the text is absent or two lines at the same distance hold it."""
    drawn = int(row["line"]) - 1
    hits = [index for index, text in enumerate(lines) if row["old"] in text]
    if not hits:
        return None
    nearest = min(abs(index - drawn) for index in hits)
    closest = [index for index in hits if abs(index - drawn) == nearest]
    return closest[0] if len(closest) == 1 else None


def apply_selected(tree, rows):
    """Puts every fault of rows behind its select in the copy. Returns the problems by id."""
    problems = {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for path, file_rows in by_file.items():
        with open(os.path.join(tree, path)) as handle:
            lines = handle.read().split("\n")
        for row in file_rows:
            index = locate(lines, row)
            if index is None:
                problems[row["id"]] = "the old text is not on one line nearest line %s of %s" % (
                    row["line"], path)
                continue
            if index != int(row["line"]) - 1:
                print("mutant %s: old text of line %s found on line %d" % (
                    row["id"], row["line"], index + 1))
            selected = select_line(lines[index], row["old"], row["new"], row["id"])
            if selected is None:
                problems[row["id"]] = "line %s of %s has no form the select handles" % (
                    row["line"], path)
                continue
            lines[index] = selected
        ports_end = next(index for index, text in enumerate(lines) if text.startswith(");"))
        lines[ports_end + 1:ports_end + 1] = [
            "  int unsigned %s;" % SELECT,
            "  initial if (!$value$plusargs(\"mutant=%%d\", %s)) %s = 0;" % (SELECT, SELECT)]
        with open(os.path.join(tree, path), "w") as handle:
            handle.write("\n".join(lines))
    return problems


def apply_plain(tree, row):
    """Applies one fault as plain text, for an equivalence proof."""
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        raise RuntimeError("mutant %s: old text not found near line %s" % (row["id"], row["line"]))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# =============================================================================
# Builds, runs and proofs
# =============================================================================

def build_top(tree, wrapper):
    """Builds the top-level testbench in a copy with the copy's own runner, through the
    wrapper command when one is given, and returns its binary, or None."""
    mdir = os.path.join(tree, "obj")
    script = ("import sys; sys.path.insert(0, 'dv'); import run_tests; "
              "sys.exit(0 if run_tests.build('dv/tb/tb.f', %r, 2) else 1)" % mdir)
    env = dict(os.environ)
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    with open(os.path.join(tree, "build.log"), "w") as handle:
        if subprocess.run([*wrapper, sys.executable, "-c", script], cwd=tree, stdout=handle,
                          stderr=subprocess.STDOUT, env=env).returncode:
            return None
    return os.path.join(mdir, "V%s" % run_tests.TOP)


def build(tree, unit, wrapper=()):
    """Builds the unit testbench in a copy and returns its binary, or None."""
    if unit == TOP:
        return build_top(tree, wrapper)
    top = "tb_%s" % unit
    mdir = os.path.join(tree, "obj")
    os.makedirs(mdir, exist_ok=True)
    command = ["verilator", *run_tests.VERILATOR_FLAGS, "--top-module", top, "-f",
               "dv/unit/%s/tb.f" % unit, *run_tests.model_sources(os.path.abspath(tree)),
               "-Mdir", mdir, "--output-groups", "2"]
    make = ["make", "-j", "2", "-C", mdir, "-f", "V%s.mk" % top, *MAKE_OPTIONS, "V%s" % top]
    env = dict(os.environ)
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    with open(os.path.join(tree, "build.log"), "w") as handle:
        for step in (command, make):
            if subprocess.run(step, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                              env=env).returncode:
                return None
    return os.path.join(mdir, "V%s" % top)


def run(tree, binary, unit, test, mutant, timeout):
    """Runs one test with one fault selected (0 for none) and returns passed, failed or
    a reason that is neither."""
    args = plusargs_of(unit, test)
    if args is None:
        return "no test %s in the unit's list" % test
    log = os.path.join(tree, "run_%s_m%s.log" % (test, mutant))
    with open(log, "w") as handle:
        try:
            code = subprocess.run([binary, "+verilator+rand+reset+2", *args,
                                   "+mutant=%s" % mutant], cwd=tree, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "wall-clock time-out"
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = code == 0 and any(line.startswith("TEST PASSED") for line in lines)
    failed = any(line.startswith("TEST FAILED") for line in lines)
    return "passed" if passed and not failed else "failed"


def prove(build_root, row, timeout):
    """Runs the row's eqy proof between an unmutated copy (gold) and the plain mutant (gate)."""
    source = os.path.join(HERE, "eqy", row["proof"])
    if not os.path.exists(source):
        return "no proof file %s" % row["proof"]
    work = os.path.join(build_root, "eqy_m%s" % row["id"])
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for name in ("gold", "gate"):
        os.makedirs(os.path.join(work, name))
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, name, "rtl"))
    apply_plain(os.path.join(work, "gate"), row)
    shutil.copy(source, work)
    log = os.path.join(work, "eqy.log")
    with open(log, "w") as handle:
        try:
            code = subprocess.run(["eqy", "-f", row["proof"], "-d", "out"], cwd=work,
                                  stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "wall-clock time-out"
    with open(log, errors="replace") as handle:
        text = handle.read()
    return "proved" if code == 0 and re.search(r"DONE \(PASS", text) else "proof failed"


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--top-wrapper", default=os.environ.get("CRW_TOP_WRAPPER", ""),
                        help="command that the top-level build runs under, such as a lock")
    parser.add_argument("--find", action="store_true",
                        help="run every test of the unit in list order and report the first "
                             "to fail, to fill the test column")
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    start = time.time()
    table = read_table(args.table)
    rows = [row for row in table if not args.only or row["id"] in args.only]
    benches = sorted({bench_of(row)[0] for row in rows})

    # A row with no test named yet runs every test of its testbench in list order
    def names_of(bench, test):
        return [name for name, _ in read_tests(bench)] if args.find or test == "*" else [test]

    # One copy and build per testbench, holding every fault of its rows. Its unmutated runs
    # and then its mutants follow as soon as its build is done.
    def bench_task(bench):
        bench_rows = [row for row in rows if bench_of(row)[0] == bench]
        tree = os.path.join(build_root, bench)
        make_copy(tree)
        problems = apply_selected(tree, bench_rows)
        binary = build(tree, bench, args.top_wrapper.split())
        tests = sorted({name for row in bench_rows for name in names_of(bench, bench_of(row)[1])})

        def baseline(name):
            return name, "build error" if binary is None else \
                run(tree, binary, bench, name, 0, args.timeout)

        def mutate(row):
            test = bench_of(row)[1]
            if row["id"] in problems:
                outcome = "not applied: " + problems[row["id"]]
            elif binary is None:
                outcome = "build error"
            elif any(bases[name] != "passed" for name in names_of(bench, test)):
                outcome = "base failed"
            else:
                outcome = "passed"
                for name in names_of(bench, test):
                    outcome = run(tree, binary, bench, name, row["id"], args.timeout)
                    if outcome != "passed":
                        outcome = "%s %s" % (outcome, name)
                        break
                if outcome == "passed" and row.get("proof"):
                    outcome = prove(build_root, row, args.timeout)
            print("mutant %s (%s) %s" % (row["id"], bench, outcome), flush=True)
            return row, outcome

        with ThreadPoolExecutor(max_workers=RUNS_PER_BENCH) as runs:
            bases = dict(runs.map(baseline, tests))
            results = list(runs.map(mutate, bench_rows))
        return bases, results

    bases = {}
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for bench, (bench_bases, bench_results) in zip(benches, pool.map(bench_task, benches)):
            bases.update({(bench, name): state for name, state in bench_bases.items()})
            results += bench_results
    order = {row["id"]: index for index, row in enumerate(rows)}
    results.sort(key=lambda item: order[item[0]["id"]])

    # Per mutant
    counts = {}
    totals = dict.fromkeys(("killed", "proved", "waived", "survived", "not run"), 0)
    print("%-4s %-10s %-7s %-36s %s" % ("id", "unit", "kind", "location", "result"))
    for row, outcome in results:
        bench, test = bench_of(row)
        base = [bases.get((bench, name), "not run") for name in names_of(bench, test)]
        base = next((state for state in base if state != "passed"), "passed")
        waiver = (row.get("waiver") or "").strip()
        if base != "passed":
            verdict, bucket = "not run, unmutated test: %s" % base, "not run"
        elif outcome.startswith("failed "):
            verdict, bucket = "killed by " + outcome.split()[1], "killed"
            if bench != row["unit"]:
                verdict = "killed by %s/%s" % (bench, outcome.split()[1])
        elif outcome == "proved":
            verdict, bucket = "proved equivalent (%s)" % row["proof"], "proved"
        elif outcome in ("passed", "proof failed") and waiver:
            verdict, bucket = "waived", "waived"
        elif outcome in ("passed", "proof failed"):
            verdict = "SURVIVED" + (", proof failed" if outcome != "passed" else "")
            bucket = "survived"
        else:
            verdict, bucket = "not run: " + outcome, "not run"
        totals[bucket] += 1
        counts.setdefault(row["unit"], dict.fromkeys(totals, 0))[bucket] += 1
        print("%-4s %-10s %-7s %-36s %s" % (row["id"], row["unit"], row["kind"],
                                           "%s:%s" % (row["file"][4:], row["line"]), verdict))

    # Per unit and in all
    print()
    print("%-10s %7s %7s %7s %9s %8s" % ("unit", "killed", "proved", "waived", "survived",
                                         "not run"))
    for unit in sorted(counts):
        print("%-10s %7d %7d %7d %9d %8d" % (unit, *counts[unit].values()))
    print("mutants: %d killed, %d proved, %d waived, %d survived, %d not run, of %d" %
          (*totals.values(), len(results)))

    # Units whose share is still to come
    waived_rows = sum(1 for row in table if (row.get("waiver") or "").strip())
    missing = candidates.uncovered()
    if missing:
        print("share still to come, no testbench of their unit: " + " ".join(missing))
    short = ["%s (%d of %d)" % (unit, sum(row["unit"] == unit for row in table), due)
             for unit, (_, _, due) in sorted(candidates.shares().items())
             if sum(row["unit"] == unit for row in table) < due]
    if short:
        print("share still to come, fewer rows than the share: " + " ".join(short))
    failed_units = sorted({bench for (bench, _), state in bases.items() if state != "passed"})
    if failed_units:
        print("share still to come, unmutated tests fail: " + " ".join(failed_units))
    if waived_rows > MAX_WAIVERS:
        print("mutants: %d rows are waived, more than the %d allowed" % (waived_rows, MAX_WAIVERS))
    used = os.times()
    print("mutants: %.0f s wall-clock, %.0f s CPU summed over every process" %
          (time.time() - start, used.children_user + used.children_system + used.user +
           used.system))
    if args.find:
        return 0
    good = (totals["survived"] == 0 and totals["not run"] == 0 and waived_rows <= MAX_WAIVERS
            and all(row["test"] != "*" for row in rows))
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
