#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : Run the tests with cover points and summarize them
# =============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Only passing tests count, and a known failure that passes counts too
RESULT = re.compile(r"^(PASS|FAIL|XFAIL|XPASS)\s+(\S+)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fields_of(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line.rstrip("\n"))
            if not match:
                continue
            fields = fields_of(match.group(1))
            if fields.get("t") != "covergroup":
                continue
            hier = fields.get("h", "")
            group, point = hier.split(".")[:2] if hier.count(".") >= 2 else (hier, "")
            group = group.replace("__vlAnonCG_", "")
            points.append((group, point, fields.get("bin", ""), int(match.group(2))))
    return points


def main():
    parser = argparse.ArgumentParser(description="Functional coverage of the top-level tests")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--file-list", default="dv/tb/tb.f")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--only", nargs="+", default=[], metavar="TEST")
    args = parser.parse_args()

    mdir = os.path.abspath(args.build_dir)
    log_dir = os.path.join(mdir, "logs")
    for old in glob.glob(os.path.join(log_dir, "*.dat")):
        os.remove(old)

    # Test runs
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--coverage",
               "--build-dir", mdir, "--jobs", str(args.jobs), "--build-jobs", str(args.build_jobs),
               "--file-list", args.file_list, "--list", args.list, "--known", args.known]
    if args.no_build:
        command.append("--no-build")
    if args.only:
        command += ["--only"] + args.only
    run = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         universal_newlines=True)
    sys.stdout.write(run.stdout)
    passed = []
    for line in run.stdout.splitlines():
        match = RESULT.match(line)
        if match and match.group(1) in ("PASS", "XPASS"):
            passed.append(match.group(2))
    if not passed:
        print("COVERAGE FAILED: no test passed, so there is nothing to merge")
        return 1

    # Merge in verilator_coverage
    files = [os.path.join(log_dir, name + ".dat") for name in passed]
    missing = [path for path in files if not os.path.exists(path)]
    if missing:
        print("COVERAGE FAILED: passing tests wrote no coverage file: %s" %
              " ".join(os.path.basename(path) for path in missing))
        return 1
    merged = os.path.join(mdir, "coverage.dat")
    merge = subprocess.run(["verilator_coverage", "--write", merged] + files, cwd=ROOT)
    if merge.returncode != 0 or not os.path.exists(merged):
        print("COVERAGE FAILED: verilator_coverage could not merge %d files" % len(files))
        return 1

    # Summary by cover point
    points = read_points(merged)
    if not points:
        print("COVERAGE FAILED: the merged file holds no cover point")
        return 1
    table = {}
    for group, point, name, count in points:
        table.setdefault((group, point), []).append((name, count))
    report = os.path.join(mdir, "coverage.txt")
    total = 0
    hit = 0
    with open(report, "w") as handle:
        handle.write("Cover points of %d passing tests\n\n" % len(passed))
        handle.write("%-14s %-22s %6s %6s\n" % ("Group", "Point", "Bins", "Hit"))
        for (group, point), bins in sorted(table.items()):
            reached = sum(1 for name, count in bins if count > 0)
            total += len(bins)
            hit += reached
            handle.write("%-14s %-22s %6d %6d\n" % (group, point, len(bins), reached))
        handle.write("\n%d of %d bins hit (%.1f%%)\n\nBins never hit\n" %
                     (hit, total, 100.0 * hit / total))
        for (group, point), bins in sorted(table.items()):
            for name, count in bins:
                if count == 0:
                    handle.write("  %s.%s.%s\n" % (group, point, name))
    with open(report) as handle:
        sys.stdout.write(handle.read())
    print("coverage report: %s" % report)
    return 0 if hit == total and run.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
