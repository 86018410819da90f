#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : Merge and report RTL and cover point coverage
# =============================================================================

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
RANGE = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")

# Cross bins that the Interface Specification rules out. Verilator ignores
# binsof, so they are taken out here, each with its reason.
EXCLUDED = [
    (r"cg_crossing\.x_shared_copy\.(unique_|once|invalidate|make_invalid|clean)_x_auto_1",
     "copy is set only on SnpShared (section 2.3)"),
    (r"cg_crossing\.x_op_cross\.(shared|unique_|once)_x_after_dbid",
     "a snoop after the DBID comes only from a victim tracker (section 4.13)"),
    (r"cg_crossing\.x_op_cross\.(make_invalid|clean)_x_after_dbid",
     "only maintenance sends these from a victim tracker, and it counts a WriteBack sent DBID as "
     "passed, so its snoop follows the WriteData (section 4.14)"),
    (r"cg_snoop\.x_op_held_data\..*_x_(i|s)_x_auto_1",
     "a core holding the line in I or S has no data to send"),
    (r"cg_snoop\.x_op_held_data\.(unique_|once|make_invalid)_x_(e|o|m)_x_auto_1",
     "SnpUnique and SnpOnce forward and SnpMakeInvalid discards, so none sends data to the home "
     "(section 4.7)"),
    (r"cg_snoop\.x_op_held_data\.(invalidate|clean)_x_(o|m)_x_auto_0",
     "SnpInvalidate and SnpClean always take dirty data to the home (section 4.7)"),
    (r"cg_snoop\.x_op_held_data\.(invalidate|clean)_x_e_x_auto_1",
     "an E line sends no data on SnpInvalidate or SnpClean (section 4.7)"),
    (r"cg_request\.x_op_own\.(read_shared|read_unique)_x_(s|e|o|m)",
     "ReadShared and ReadUnique are sent from I (section 4.3)"),
    (r"cg_request\.x_op_own\.clean_unique_x_(i|e|o|m)", "CleanUnique is sent from S (section 4.3)"),
    (r"cg_request\.x_op_own\.write_back_x_(i|s|e)", "WriteBack is sent from M or O (section 4.3)"),
    (r"cg_request\.x_op_own\.evict_clean_x_(i|o|m)", "EvictClean is sent from E or S (section 4.3)"),
    (r"cg_request\.x_op_others_source\.write_back_x_owner_x_none",
     "WriteBack is sent from M or O, and no other core then holds M, O or E (section 4.6)"),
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

# Known-issue lines that a missed figure must have
MISSES = {
    "lines": "coverage_rtl_lines",
    "branches": "coverage_rtl_branches",
    "bins": "coverage_cover_points",
}


class Failure(Exception):
    pass


def read_rows(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    rows.append(line.split())
    return rows


def fields_of(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def covergroups():
    """Covergroups declared in the top-level testbench, each of which must reach the merge."""
    with open(os.path.join(ROOT, "dv", "env", "crw_coverage.svh")) as handle:
        return re.findall(r"^\s*covergroup\s+(\w+)\s*;", handle.read(), re.M)


def bin_excluded(name):
    for pattern, reason in EXCLUDED:
        if re.fullmatch(pattern, name):
            return reason
    return None


# =============================================================================
# Test results and coverage files
# =============================================================================

def passing_files(results_paths, expected, label):
    """Coverage files of the passing tests, after checking that every expected test ran.

    A test that several results files name takes its result from the last of them, so the
    tests of a later run can be merged over an earlier full run."""
    if not expected:
        raise Failure("no %s tests listed" % label)
    results = {}
    for results_path in results_paths:
        if not os.path.exists(results_path):
            raise Failure("%s results missing: %s" % (label, results_path))
        for row in read_rows(results_path):
            if len(row) != len(expected[0]) + 2:
                raise Failure("unparsed line in %s: %s" % (results_path, " ".join(row)))
            if row[0] not in ("PASS", "FAIL", "XFAIL", "XPASS"):
                raise Failure("unknown result in %s: %s" % (results_path, " ".join(row)))
            results[tuple(row[1:-1])] = (row[0], row[-1])
    files, left_out = [], []
    for test in expected:
        if test not in results:
            raise Failure("%s test did not run: %s" % (label, " ".join(test)))
        status, data = results[test]
        if status == "FAIL":
            raise Failure("%s test failed: %s" % (label, " ".join(test)))
        if status == "XFAIL":
            left_out.append(" ".join(test))
            continue
        if not os.path.exists(data):
            raise Failure("%s test wrote no coverage file: %s" % (label, " ".join(test)))
        files.append(data)
    return files, left_out


def unit_tests():
    tests = []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root)):
        for row in read_rows(os.path.join(unit_root, unit, "tests.txt")):
            tests.append((unit, row[0]))
    return tests


def merge(files, out):
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    steps = [["verilator_coverage", "--write", merged] + files,
             ["verilator_coverage", "--write-info", info, merged],
             ["verilator_coverage", "--annotate", os.path.join(out, "annotate"), merged]]
    with open(os.path.join(out, "merge.log"), "w") as log:
        for step in steps:
            if subprocess.run(step, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode:
                raise Failure("verilator_coverage failed, see %s" % log.name)
    for path in (merged, info):
        if not os.path.exists(path):
            raise Failure("verilator_coverage wrote no %s" % path)
    return merged, info


# =============================================================================
# Coverage records
# =============================================================================

def read_points(merged):
    """RTL branch points summed over instances, and cover point bins."""
    branches, bins = {}, {}
    with open(merged, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                raise Failure("unparsed line in %s: %r" % (merged, line[:120]))
            fields = fields_of(match.group(1))
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "covergroup":
                # A bin record is <group>.<point>.<bin> in its hierarchy and names its bin
                hier = fields.get("h", "").split(".")
                if len(hier) < 3 or "*" in fields.get("h", "") or not fields.get("bin"):
                    raise Failure("unreadable cover bin record in %s: %r" % (merged, line[:120]))
                group = hier[0].replace("__vlAnonCG_", "")
                name = "%s.%s.%s" % (group, hier[1], fields["bin"])
                bins[name] = bins.get(name, 0) + count
            elif kind in ("line", "branch"):
                # A block point covers its lines, and every other point is one arm of a decision
                if fields.get("o") == "block" or not fields.get("f", "").startswith("rtl/"):
                    continue
                if not fields.get("l", "").isdigit():
                    raise Failure("unparsed line in %s: %r" % (merged, line[:120]))
                key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                branches[key] = branches.get(key, 0) + count
            else:
                raise Failure("coverage record of unexpected type %r in %s" % (kind, merged))
    return branches, bins


def read_lines(info):
    """Hit count of every RTL source line, from the lcov file of verilator_coverage."""
    lines, source = {}, None
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            tag, _, value = line.partition(":")
            if tag == "SF":
                source = value
            elif tag == "DA":
                fields = value.split(",")
                if source is None or len(fields) < 2 or not all(f.isdigit() for f in fields[:2]):
                    raise Failure("unparsed line in %s: %r" % (info, line[:120]))
                if source.startswith("rtl/"):
                    lines[(source, int(fields[0]))] = int(fields[1])
            elif tag in ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "end_of_record") or not line:
                continue
            else:
                raise Failure("unparsed line in %s: %r" % (info, line[:120]))
    return lines


def read_exclusions(path):
    entries = []
    if not os.path.exists(path):
        raise Failure("exclusion file missing: %s" % path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = RANGE.match(text)
            if not match:
                raise Failure("%s:%d: expected <file>:<line>[-<line>] <reason>" % (path, number))
            first = int(match.group(2))
            last = int(match.group(3) or first)
            entries.append([match.group(1), first, last, match.group(4), 0])
    return entries


def excluded_by(entries, source, number):
    for entry in entries:
        if fnmatch.fnmatch(source, entry[0]) and entry[1] <= number <= entry[2]:
            return entry
    return None


# =============================================================================
# Report
# =============================================================================

def spans(numbers):
    """Line numbers written as ranges, 12-14, 20."""
    parts, first, last = [], None, None
    for number in numbers:
        if last is not None and number == last + 1:
            last = number
            continue
        if first is not None:
            parts.append("%d-%d" % (first, last) if last > first else "%d" % first)
        first = last = number
    if first is not None:
        parts.append("%d-%d" % (first, last) if last > first else "%d" % first)
    return ", ".join(parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="RTL line, branch and cover point coverage")
    parser.add_argument("--top", required=True, action="append",
                        help="build folder of the top-level tests; given more than once, a "
                        "test's result comes from the last folder that ran it")
    parser.add_argument("--unit", required=True, help="build folder of the unit tests")
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--exclusions",
                        default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    try:
        top_files, top_out = passing_files([os.path.join(top, "results.txt") for top in args.top],
                                           [(row[0],) for row in read_rows(args.list)], "top-level")
        unit_files, unit_out = passing_files([os.path.join(args.unit, "results.txt")],
                                             unit_tests(), "unit")
        merged, info = merge(top_files + unit_files, out)
        branches, bins = read_points(merged)
        lines = read_lines(info)
        entries = read_exclusions(args.exclusions)
    except Failure as failure:
        print("COVERAGE FAILED: %s" % failure)
        return 1
    if not lines or not branches or not bins:
        print("COVERAGE FAILED: the merged file holds no RTL line, branch or cover point")
        return 1
    absent = sorted(set(covergroups()) - set(name.split(".")[0] for name in bins))
    if absent:
        print("COVERAGE FAILED: covergroups with no bin in the merged file: %s" % " ".join(absent))
        return 1

    # Lines and branches by file
    table = {}
    for (source, number), count in lines.items():
        row = table.setdefault(source, [0, 0, 0, 0, 0])
        entry = excluded_by(entries, source, number)
        if entry:
            entry[4] += 1
            row[4] += 1
            continue
        row[0] += 1
        row[1] += count > 0
    for (source, number, _, _), count in branches.items():
        row = table.setdefault(source, [0, 0, 0, 0, 0])
        entry = excluded_by(entries, source, number)
        if entry:
            entry[4] += 1
            row[4] += 1
            continue
        row[2] += 1
        row[3] += count > 0
    stale = [entry for entry in entries if entry[4] == 0]
    stale_bins = [pattern for pattern, _ in EXCLUDED
                  if not any(re.fullmatch(pattern, name) for name in bins)]

    # Cover point bins
    counted = {name: count for name, count in bins.items() if bin_excluded(name) is None}
    waived = {name: count for name, count in bins.items() if bin_excluded(name) is not None}
    bins_hit = sum(1 for count in counted.values() if count > 0)

    totals = [sum(row[index] for row in table.values()) for index in range(5)]
    figures = {
        "lines": percent(totals[1], totals[0]),
        "branches": percent(totals[3], totals[2]),
        "bins": percent(bins_hit, len(counted)),
    }
    known = set(row[0] for row in read_rows(args.known))

    report = os.path.join(out, "coverage.txt")
    with open(report, "w") as handle:
        handle.write("Coverage of %d top-level and %d unit tests that passed\n" %
                     (len(top_files), len(unit_files)))
        for test in top_out + unit_out:
            handle.write("  left out, known failure: %s\n" % test)
        handle.write("\n%-40s %7s %7s %6s %8s %7s %6s %5s\n" %
                     ("File", "Lines", "Hit", "%", "Branches", "Hit", "%", "Excl"))
        for source in sorted(table):
            row = table[source]
            handle.write("%-40s %7d %7d %6.1f %8d %7d %6.1f %5d\n" %
                         (source, row[0], row[1], percent(row[1], row[0]), row[2], row[3],
                          percent(row[3], row[2]), row[4]))
        handle.write("%-40s %7d %7d %6.1f %8d %7d %6.1f %5d\n\n" %
                     ("Total", totals[0], totals[1], figures["lines"], totals[2], totals[3],
                      figures["branches"], totals[4]))
        handle.write("Cover point bins: %d of %d hit (%.1f%%), %d excluded\n\n" %
                     (bins_hit, len(counted), figures["bins"], len(waived)))
        for name, label in (("lines", "RTL lines"), ("branches", "RTL branches"),
                            ("bins", "Cover point bins")):
            met = figures[name] >= TARGET if name != "bins" else bins_hit == len(counted)
            goal = "%.0f%%" % TARGET if name != "bins" else "every bin"
            handle.write("%-17s %6.1f%%  target %-9s %s\n" %
                         (label, figures[name], goal, "met" if met else "MISSED"))

        # Files ranked by their missed lines and branches, for the tests still to be written
        handle.write("\nFiles by missed lines and branches\n")
        handle.write("%-40s %7s %8s\n" % ("File", "Lines", "Branches"))
        ranked = sorted(table, key=lambda source: (-(table[source][0] - table[source][1] +
                                                     table[source][2] - table[source][3]),
                                                   source))
        for source in ranked:
            row = table[source]
            if row[0] > row[1] or row[2] > row[3]:
                handle.write("%-40s %7d %8d\n" % (source, row[0] - row[1], row[2] - row[3]))

        handle.write("\nRTL lines never hit\n")
        for source in ranked:
            numbers = sorted(number for (name, number), count in lines.items()
                             if name == source and count == 0 and
                             not excluded_by(entries, source, number))
            if numbers:
                handle.write("  %s: %s\n" % (source, spans(numbers)))

        # A module that no test builds has no points, so it is named here instead
        handle.write("\nRTL modules with no coverage point\n")
        for folder, _, names in sorted(os.walk(os.path.join(ROOT, "rtl"))):
            for name in sorted(names):
                source = os.path.relpath(os.path.join(folder, name), ROOT)
                if name.endswith(".sv") and not name.endswith("_pkg.sv") and source not in table:
                    handle.write("  %s\n" % source)

        handle.write("\nExclusions (%s)\n" % os.path.relpath(args.exclusions, ROOT))
        for source, first, last, reason, count in entries:
            handle.write("  %s:%d-%d  %d points  %s\n" % (source, first, last, count, reason))
        handle.write("\nCover point bins never hit\n")
        for name in sorted(counted):
            if counted[name] == 0:
                handle.write("  %s\n" % name)
        handle.write("\nCover point bins excluded\n")
        for name in sorted(waived):
            hit = " (HIT %d)" % waived[name] if waived[name] else ""
            handle.write("  %s%s: %s\n" % (name, hit, bin_excluded(name)))
        handle.write("\nRTL branches never taken\n")
        for (source, number, column, comment), count in sorted(branches.items()):
            if count == 0 and not excluded_by(entries, source, number):
                handle.write("  %s:%d.%s %s\n" % (source, number, column, comment))
    with open(report) as handle:
        sys.stdout.write(handle.read())
    print("coverage report: %s, annotated sources in %s" % (report, os.path.join(out, "annotate")))

    # A figure under its target fails the target. A miss that is listed in the known issues is
    # printed as such and leaves the exit status alone, as a listed failing test does, while an
    # unlisted miss fails the run.
    errors = []
    if stale:
        errors.append("exclusions that match no point: %s" %
                      " ".join("%s:%d" % (entry[0], entry[1]) for entry in stale))
    if stale_bins:
        errors.append("bin exclusions that match no bin: %s" % " ".join(stale_bins))
    if any(waived.values()):
        errors.append("an excluded cover bin was hit, so its exclusion or the design is wrong")
    for name, issue in MISSES.items():
        missed = figures[name] < TARGET if name != "bins" else bins_hit < len(counted)
        if missed and issue in known:
            print("COVERAGE MISSED, listed as %s: %s at %.1f%%, under the target" %
                  (issue, name, figures[name]))
        elif missed:
            errors.append("%s at %.1f%%, under the target, and not listed as %s in %s" %
                          (name, figures[name], issue, os.path.relpath(args.known, ROOT)))
        if not missed and issue in known:
            print("NOTE: %s is listed as a miss but met its target, so its line can go" % issue)
    for error in errors:
        print("COVERAGE FAILED: %s" % error)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
