#!/usr/bin/env python3
# =============================================================================
# unit_netlist.py : Slice file list with one unit as its netlist
# =============================================================================

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PROPS = "dv/tb/crw_slice_props.sv"


def flatten(path, seen=None):
    """Entries of a Verilator file list, nested lists expanded in place."""
    entries = []
    with open(os.path.join(ROOT, path)) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            entries += flatten(words[index + 1])
            index += 2
            continue
        entries.append(word)
        index += 1
    return entries


def read(path):
    with open(os.path.join(ROOT, path)) as handle:
        return handle.read()


def wrapped_module(unit):
    """The one RTL module that the unit's layout wrapper instantiates."""
    text = read("syn/crw_%s_layout.sv" % unit)
    modules = re.findall(r"^\s+(crw_\w+)\s*#\s*\(", text, re.M)
    if len(modules) != 1:
        raise SystemExit("syn/crw_%s_layout.sv instantiates %d modules (%s), so its netlist "
                         "cannot take the place of one module of the slice"
                         % (unit, len(modules), " ".join(modules)))
    return modules[0]


def closing(text, begin):
    """Index of the parenthesis that closes the one at begin."""
    depth = 0
    for index in range(begin, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise SystemExit("unbalanced parentheses in a module header")


def header_of(text, module):
    """Package import and parameter block of an ANSI module header, as written."""
    start = re.search(r"^module\s+%s\b" % module, text, re.M).end()
    return text[start:closing(text, text.index("(", text.index("#", start))) + 1]


def ports_of(text, module):
    """Port list of an ANSI module header after its parameter block, as written."""
    start = re.search(r"^module\s+%s\b" % module, text, re.M).end()
    begin = text.index("(", start + len(header_of(text, module)))
    return text[begin + 1:closing(text, begin)]


def port_names(ports):
    """Direction, name and unpacked flag of each port of a port list."""
    plain = re.sub(r"//[^\n]*", "", ports)
    parts, depth, current = [], 0, ""
    for char in plain:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    result, direction = [], None
    for part in parts:
        part = part.strip()
        if not part:
            continue
        first = part.split()[0]
        if first in ("input", "output", "inout"):
            direction = first
        found = re.search(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)$", part)
        result.append((direction, found.group(1), bool(found.group(2))))
    return result


def array_wrapper(module, header, ports, unit, check):
    """RTL module that packs its unpacked array ports into the netlist's flat vectors."""
    # An enum element of an output array takes the netlist's bits as they are
    lines = ["module %s%s (%s);" % (module, header, ports), check,
             "  /* verilator lint_off ENUMVALUE */"]
    connects = []
    for direction, name, unpacked in port_names(ports):
        if not unpacked:
            connects.append("      .%s(%s)" % (name, name))
            continue
        flat = "%s_flat" % name
        width = "$bits(%s[0])" % name
        lines.append("  logic [$bits(%s)-1:0] %s;" % (name, flat))
        lines.append("  for (genvar i = 0; i < $size(%s); i++) begin : g_%s" % (name, name))
        field = "%s[($size(%s)-1-i)*%s+:%s]" % (flat, name, width, width)
        if direction == "input":
            lines.append("    assign %s = %s[i];" % (field, name))
        else:
            lines.append("    assign %s[i] = %s;" % (name, field))
        lines.append("  end")
        connects.append("      .%s(%s)" % (name, flat))
    lines.append("  /* verilator lint_on ENUMVALUE */")
    lines.append("  crw_%s_layout u_netlist (\n%s\n  );" % (unit, ",\n".join(connects)))
    lines.append("endmodule\n")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cells", nargs="+", required=True, help="cell and macro models")
    args = parser.parse_args()

    module = wrapped_module(args.unit)
    rtl = [entry for entry in flatten("rtl/crw_hn.f")]
    defining = [entry for entry in rtl if entry.endswith(".sv") and
                re.search(r"^module\s+%s\b" % module, read(entry), re.M)]
    if len(defining) != 1:
        raise SystemExit("module %s is defined in %d files of rtl/crw_hn.f" % (module, len(defining)))
    header = header_of(read(defining[0]), module)
    ports = ports_of(read(defining[0]), module)
    unpacked = any(flag for _, _, flag in port_names(ports))

    # The netlist's top takes the RTL module's name and parameters, so the slice instantiates
    # it unchanged. It was synthesized at CrwCfgLayout, so any other configuration stops.
    with open(args.netlist) as handle:
        netlist = handle.read()
    top = re.compile(r"^module crw_%s_layout\((.*?)\);" % args.unit, re.M | re.S)
    if not top.search(netlist):
        raise SystemExit("%s has no module crw_%s_layout" % (args.netlist, args.unit))
    check = ("\n  initial if (Cfg != crw_pkg::CrwCfgLayout)\n"
             "    $fatal(1, \"netlist of %s synthesized at CrwCfgLayout only\");\n" % module)
    # The netlist's ports are flat vectors, element 0 of an unpacked array most significant.
    # A module with unpacked array ports keeps the netlist's top under its own name inside a
    # wrapper of the RTL module's header and ports.
    if unpacked:
        netlist += "\n" + array_wrapper(module, header, ports, args.unit, check)
    else:
        netlist = top.sub(lambda found: "module %s%s (%s);%s" % (module, header, found.group(1),
                                                                 check), netlist, count=1)
    os.makedirs(args.out, exist_ok=True)
    netlist_copy = os.path.join(args.out, "%s_netlist.v" % module)
    with open(netlist_copy, "w") as handle:
        handle.write(netlist)

    # The slice properties read some units' internal signals, which a netlist does not keep
    parents = [entry for entry in rtl if entry.endswith(".sv")]
    instances = set()
    for entry in parents:
        instances.update(re.findall(r"^\s+%s\s*#\s*\(.*?\)\s*(u_\w+)\s*\(" % module, read(entry),
                                    re.M | re.S))
    props = read(PROPS)
    keep_props = not any(re.search(r"\b%s\." % name, props) for name in instances)

    entries = [entry for entry in rtl if entry != defining[0]]
    entries += flatten("dv/models/models.f")
    if keep_props:
        entries.append(PROPS)
    entries += args.cells + [netlist_copy]
    with open(os.path.join(args.out, "slice.f"), "w") as handle:
        handle.write("\n".join(entries) + "\n")
    print("unit_netlist: %s replaced by %s, slice properties %s" %
          (module, netlist_copy, "kept" if keep_props else "left out"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
