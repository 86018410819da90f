#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Build the top-level testbench once and run its tests
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP = "tb_crw_hn"


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = line.split()
                entries.append((fields[0], fields[1:]))
    return entries


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def build(file_list, mdir, jobs):
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-lint", "-Wno-style", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique", "-j", str(jobs), "--top-module", TOP,
        "-f", file_list, "-Mdir", mdir,
    ]
    os.makedirs(mdir, exist_ok=True)
    log = os.path.join(mdir, "build.log")
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        with open(log) as handle:
            sys.stdout.write(handle.read()[-4000:])
        print("BUILD FAILED, see %s" % log)
        return False
    return True


def run_one(binary, name, plusargs, log_dir, timeout):
    seed = "1"
    for arg in plusargs:
        match = re.match(r"\+seed=(\d+)$", arg)
        if match:
            seed = match.group(1)
    if not any(arg.startswith("+test=") for arg in plusargs):
        plusargs = ["+test=" + name] + plusargs
    command = [binary, "+verilator+rand+reset+2", "+verilator+seed+" + seed] + plusargs
    log = os.path.join(log_dir, name + ".log")
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
        reason = ""
    except subprocess.TimeoutExpired:
        code = -1
        reason = "wall-clock time-out after %d s" % timeout
    elapsed = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) and not re.search(r"^TEST FAILED", text, re.M)
    if not passed and not reason:
        failed = re.search(r"^TEST FAILED.*$", text, re.M)
        reason = failed.group(0) if failed else "exit code %d, no TEST PASSED line" % code
    measures = re.findall(r"MEASURE .*$", text, re.M)
    return name, bool(passed), reason, elapsed, measures, log


def throughput(measures):
    for measure in measures:
        match = re.search(r"throughput=([0-9.]+)", measure)
        if match:
            return float(match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser(description="Top-level testbench runner")
    parser.add_argument("--build-dir", default=os.environ.get(
        "CRW_TB_BUILD", os.path.join(tempfile.gettempdir(), "crw_hn_tb")))
    parser.add_argument("--jobs", type=int, default=2, help="tests run in parallel")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit per test, seconds")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--file-list", default="dv/tb/tb.f")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--extra", default="", help="plusargs added to every test, for diagnosis")
    parser.add_argument("tests", nargs="*", help="run only these tests")
    args = parser.parse_args()

    mdir = os.path.abspath(args.build_dir)
    if not args.no_build and not build(args.file_list, mdir, args.build_jobs):
        return 1
    binary = os.path.join(mdir, "V" + TOP)
    log_dir = os.path.join(mdir, "logs")
    os.makedirs(log_dir, exist_ok=True)

    entries = read_list(args.list)
    if args.tests:
        entries = [entry for entry in entries if entry[0] in args.tests]
        missing = set(args.tests) - set(entry[0] for entry in entries)
        if missing:
            print("no such test: %s" % " ".join(sorted(missing)))
            return 1
    known = read_known(args.known)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, binary, name, plusargs + args.extra.split(), log_dir, args.timeout)
                   for name, plusargs in entries]
        results = [future.result() for future in futures]

    # A test with +ratio_of=<other> +ratio_min=<percent> also needs its
    # throughput to reach that share of the other test's
    by_name = dict((result[0], result) for result in results)
    plus = dict(entries)
    for index, (name, passed, reason, elapsed, measures, log) in enumerate(results):
        other = [arg[10:] for arg in plus[name] if arg.startswith("+ratio_of=")]
        if not other or not passed:
            continue
        share = [int(arg[11:]) for arg in plus[name] if arg.startswith("+ratio_min=")] or [100]
        mine = throughput(measures)
        theirs = throughput(by_name[other[0]][4]) if other[0] in by_name else None
        if mine is None or theirs is None or theirs <= 0:
            passed, reason = False, "throughput ratio against %s could not be measured" % other[0]
        else:
            ratio = 100.0 * mine / theirs
            measures = measures + ["MEASURE throughput_ratio=%.1f%% of %s (target at least %d%%)" %
                                   (ratio, other[0], share[0])]
            if ratio < share[0]:
                passed, reason = False, "throughput %.1f%% of %s, target at least %d%%" % (ratio, other[0], share[0])
        results[index] = (name, passed, reason, elapsed, measures, log)

    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    for name, passed, reason, elapsed, measures, log in results:
        if name in known:
            status = "XPASS" if passed else "XFAIL"
        else:
            status = "PASS" if passed else "FAIL"
        counts[status] += 1
        line = "%-5s %-32s %7.1f s" % (status, name, elapsed)
        if not passed:
            line += "  " + reason
        if status == "XFAIL":
            line += "  [known: %s]" % known[name]
        print(line, flush=True)
        for measure in measures:
            print("      " + measure)
        if status == "FAIL":
            print("      log: %s" % log)

    print("summary: %d passed, %d failed, %d known failures, %d known issues passing" %
          (counts["PASS"], counts["FAIL"], counts["XFAIL"], counts["XPASS"]))
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
