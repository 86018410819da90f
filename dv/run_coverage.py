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

# Cross bins that the Interface Specification rules out. Verilator ignores
# binsof, so they are taken out here, each with its reason.
EXCLUDED = [
    (r"cg_crossing\.x_shared_copy\.(unique_|once|invalidate|make_invalid|clean)_x_auto_1",
     "copy is set only on SnpShared (section 2.3)"),
    (r"cg_crossing\.x_op_cross\.(shared|unique_|once)_x_after_dbid",
     "a snoop after the DBID comes only from a victim tracker (section 4.13)"),
    (r"cg_snoop\.x_op_held_data\..*_x_(i|s)_x_auto_1",
     "a core holding the line in I or S has no data to send"),
    (r"cg_request\.x_op_own\.(read_shared|read_unique)_x_(s|e|o|m)",
     "ReadShared and ReadUnique are sent from I (section 4.3)"),
    (r"cg_request\.x_op_own\.clean_unique_x_(i|e|o|m)", "CleanUnique is sent from S (section 4.3)"),
    (r"cg_request\.x_op_own\.write_back_x_(i|s|e)", "WriteBack is sent from M or O (section 4.3)"),
    (r"cg_request\.x_op_own\.evict_clean_x_(i|o|m)", "EvictClean is sent from E or S (section 4.3)"),
    (r"cg_request\.x_op_others_source\.(write_back|evict_clean)_x_\w+_x_(hit|miss|forward)",
     "WriteBack and EvictClean return no data (section 4.5)"),
    (r"cg_request\.x_op_others_source\.(read_shared|read_unique)_x_\w+_x_none",
     "ReadShared and ReadUnique complete with CompData (section 4.5)"),
    (r"cg_request\.x_op_others_source\.atomic_x_\w+_x_forward",
     "the home returns the old value of an atomic (section 4.9)"),
    (r"cg_error\.x_src_sev\.(filter_x_contained|data_x_uncontained|snoop_x_corrected|"
     r"snoop_x_uncontained|protocol_x_corrected|protocol_x_uncontained)",
     "the error table gives this source no such severity (section 8.1)"),
]


def excluded(name):
    for pattern, reason in EXCLUDED:
        if re.fullmatch(pattern, name):
            return reason
    return None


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
    waived = []
    with open(report, "w") as handle:
        handle.write("Cover points of %d passing tests: %s\n\n" % (len(passed), " ".join(passed)))
        handle.write("%-14s %-22s %6s %6s %9s\n" % ("Group", "Point", "Bins", "Hit", "Excluded"))
        for (group, point), bins in sorted(table.items()):
            counted = []
            for name, count in bins:
                reason = excluded("%s.%s.%s" % (group, point, name))
                if reason is None:
                    counted.append((name, count))
                else:
                    waived.append(("%s.%s.%s" % (group, point, name), count, reason))
            reached = sum(1 for name, count in counted if count > 0)
            total += len(counted)
            hit += reached
            handle.write("%-14s %-22s %6d %6d %9d\n" %
                         (group, point, len(counted), reached, len(bins) - len(counted)))
        handle.write("\n%d of %d bins hit (%.1f%%), %d bins excluded\n\nBins never hit\n" %
                     (hit, total, 100.0 * hit / total, len(waived)))
        for (group, point), bins in sorted(table.items()):
            for name, count in bins:
                full = "%s.%s.%s" % (group, point, name)
                if count == 0 and excluded(full) is None:
                    handle.write("  %s\n" % full)
        handle.write("\nExcluded bins\n")
        for full, count, reason in waived:
            handle.write("  %s%s: %s\n" % (full, " (HIT %d)" % count if count else "", reason))
    with open(report) as handle:
        sys.stdout.write(handle.read())
    print("coverage report: %s" % report)
    # An excluded bin that is hit means the exclusion or the design is wrong
    return 0 if hit == total and run.returncode == 0 and not any(c for _, c, _ in waived) else 1


if __name__ == "__main__":
    sys.exit(main())
