#!/usr/bin/env python3
# =============================================================================
# candidates.py : List the RTL lines that a one-line mutant may be drawn from
# =============================================================================
"""Prints file:line:text for every logic statement of an RTL file that a unit
testbench builds, with the unit whose testbench covers it. Declarations,
comments and the assertion section at the end of each module are left out.
The mutant table was drawn from this list with
  python3 dv/mutants/candidates.py | shuf -n 80 --random-source=<(yes crewel)"""

import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Most specific unit testbench of each RTL file
UNITS = [
    (r"rtl/common/", "common"), (r"rtl/io/", "io"), (r"rtl/ras/", "ras"),
    (r"rtl/xbar/crw_xbar_retry\.sv", "retry"), (r"rtl/xbar/", "xbar"),
    (r"rtl/slice/crw_atom\.sv", "atom"), (r"rtl/slice/crw_(dat|mem|beat)", "datmem"),
    (r"rtl/slice/crw_mnt", "mnt"), (r"rtl/slice/crw_pipe", "pipe"),
    (r"rtl/slice/crw_snp", "snp"), (r"rtl/slice/crw_(tag|err_queue)", "tag"),
    (r"rtl/slice/crw_trk", "trk"),
]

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


def unit_of(path):
    """The unit whose own testbench builds an RTL file, or None."""
    unit = next((name for pattern, name in UNITS if re.match(pattern, path)), None)
    if unit is None or path.endswith("_pkg.sv"):
        return None
    if path not in expand(os.path.join("dv", "unit", unit, "tb.f")):
        return None
    return unit


def uncovered():
    """RTL files of the block that no unit testbench of their own builds."""
    return [path for path in expand("rtl/crw_hn.f")
            if not path.endswith("_pkg.sv") and unit_of(path) is None]


def main():
    for path in sorted({f for u in os.listdir(os.path.join(ROOT, "dv", "unit"))
                        for f in expand(os.path.join("dv", "unit", u, "tb.f"))}):
        unit = unit_of(path)
        if unit is None:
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
            print("%s:%d:%s:%s" % (unit, number, path, line.strip()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
