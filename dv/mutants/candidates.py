#!/usr/bin/env python3
# =============================================================================
# candidates.py : List the RTL lines that a one-line mutant may be drawn from
# =============================================================================
"""Prints unit:line:file:text for every logic statement of an RTL file that the
testbench of its unit builds. Declarations, comments and the assertion section
at the end of each module are left out. The first 30 rows of the mutant table
were drawn from this list with
  python3 dv/mutants/candidates.py | shuf -n 80 --random-source=<(yes crewel)
and the rows of the units added after it (rows 49 to 57) with
  python3 dv/mutants/candidates.py --units dat_corr dat_egr dat_mbuf err_queue \
      hn mnt_dec sf slice snp_prot | shuf --random-source=<(yes crewel)
--shares prints each unit's candidate lines, share and rows due."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Unit of each RTL file and the testbench that runs its mutants, most specific first. Files
# added after the first draw are units of their own, so that their share is not taken by
# rows that their testbench already holds. RTL that no unit testbench builds runs in the
# top-level testbench (top).
UNITS = [
    (r"rtl/common/", "common", "common"), (r"rtl/io/", "io", "io"), (r"rtl/ras/", "ras", "ras"),
    (r"rtl/xbar/crw_xbar_retry(_[a-z]+)?\.sv", "retry", "retry"), (r"rtl/xbar/", "xbar", "xbar"),
    (r"rtl/slice/crw_atom\.sv", "atom", "atom"),
    (r"rtl/slice/crw_dat_egr\.sv", "dat_egr", "datmem"),
    (r"rtl/slice/crw_dat_corr\.sv", "dat_corr", "datmem"),
    (r"rtl/slice/crw_dat_mbuf\.sv", "dat_mbuf", "dat_mbuf"),
    (r"rtl/slice/crw_(dat|mem|beat)", "datmem", "datmem"),
    (r"rtl/slice/crw_mnt_dec\.sv", "mnt_dec", "pipe"), (r"rtl/slice/crw_mnt", "mnt", "mnt"),
    (r"rtl/slice/crw_pipe", "pipe", "pipe"), (r"rtl/slice/crw_sf", "sf", "top"),
    (r"rtl/slice/crw_slice", "slice", "top"),
    (r"rtl/slice/crw_snp_prot\.sv", "snp_prot", "snp"), (r"rtl/slice/crw_snp", "snp", "snp"),
    (r"rtl/slice/crw_err_queue\.sv", "err_queue", "tag"),
    (r"rtl/slice/crw_set_pipe\.sv", "set_pipe", "tag"), (r"rtl/slice/crw_tag", "tag", "tag"),
    (r"rtl/slice/crw_trk", "trk", "trk"), (r"rtl/top/crw_hn\.sv", "hn", "top"),
]

# Rows of a draw, shared out by candidate lines
DRAW_ROWS = 30

SKIP = re.compile(r"^\s*(//|input|output|parameter|localparam|typedef|import|module|endmodule|`"
                  r"|\)|\(|end|begin|else\s*begin\s*$)")


def expand(path):
    files = []
    for line in open(os.path.join(ROOT, path)):
        line = line.strip()
        if line.startswith("-f"):
            files += expand(line.split()[1])
        elif line.startswith("rtl/") and line.endswith(".sv"):
            files.append(line)
    return files


def bench_files(bench):
    if bench == "top":
        return expand(os.path.join("dv", "tb", "tb.f"))
    return expand(os.path.join("dv", "unit", bench, "tb.f"))


def owner_of(path):
    """The unit of an RTL file and the testbench that builds it, or None."""
    entry = next(((unit, bench) for pattern, unit, bench in UNITS if re.match(pattern, path)),
                 None)
    if entry is None or path.endswith("_pkg.sv") or path not in bench_files(entry[1]):
        return None
    return entry


def unit_of(path):
    entry = owner_of(path)
    return entry[1] if entry else None


def uncovered():
    """RTL files of the block that no testbench of their unit builds."""
    return [path for path in expand("rtl/crw_hn.f")
            if not path.endswith("_pkg.sv") and owner_of(path) is None]


def lines():
    """(unit, line number, file, text) of every candidate line."""
    paths = set(expand("rtl/crw_hn.f"))
    paths |= {f for u in os.listdir(os.path.join(ROOT, "dv", "unit"))
              for f in expand(os.path.join("dv", "unit", u, "tb.f"))}
    found = []
    for path in sorted(paths):
        entry = owner_of(path)
        if entry is None:
            continue
        in_assertions = False
        for number, line in enumerate(open(os.path.join(ROOT, path)).read().split("\n"), 1):
            if re.search(r"//\s*Assertions", line) or re.match(r"^\s*a_\w+\s*:", line):
                in_assertions = True
            if re.match(r"^endmodule", line):
                in_assertions = False
            if in_assertions or SKIP.match(line):
                continue
            code = line.split("//")[0]
            if not re.search(r"(assign |<=|[^=!<>]=[^=]|\bif\s*\()", code):
                continue
            if not re.search(r"(&&|\|\||==|!=|[+\-<>?~!&|^]|\b\d+'[bdh])", code):
                continue
            found.append((entry[0], number, path, line.strip()))
    return found


def shares():
    """Candidate lines, share of the draw by largest remainder and rows due of every unit.
    A unit whose share rounds to zero is still due one row."""
    counts = {}
    for unit, _, _, _ in lines():
        counts[unit] = counts.get(unit, 0) + 1
    total = sum(counts.values())
    share = {unit: DRAW_ROWS * count // total for unit, count in counts.items()}
    left = DRAW_ROWS - sum(share.values())
    for unit in sorted(counts, key=lambda unit: (-(DRAW_ROWS * counts[unit] % total), unit))[:left]:
        share[unit] += 1
    return {unit: (counts[unit], share[unit], max(1, share[unit])) for unit in counts}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=[], help="list only these units")
    parser.add_argument("--shares", action="store_true", help="print the share of each unit")
    args = parser.parse_args()
    if args.shares:
        print("%-10s %5s %5s %4s" % ("unit", "lines", "share", "due"))
        for unit, (count, share, due) in sorted(shares().items()):
            print("%-10s %5d %5d %4d" % (unit, count, share, due))
        return 0
    for unit, number, path, text in lines():
        if not args.units or unit in args.units:
            print("%s:%d:%s:%s" % (unit, number, path, text))
    return 0


if __name__ == "__main__":
    sys.exit(main())
