#!/usr/bin/env python3
# =============================================================================
# slice_netlist.py : Layout slice netlist with every unit as its wrapper
# =============================================================================

import argparse
import json
import os
import subprocess
import sys

TOP = "crw_slice_layout"


def base_name(module):
    return module.split("$", 1)[0]


def fail(message):
    sys.exit("slice_netlist.py: " + message)


# =============================================================================
# Wrapper ports onto slice nets
# =============================================================================


def wrapper_connections(unit, wrapper, slice_cells):
    """Slice signal of every wrapper port bit, from the pins that the bit reaches."""
    by_module = {}
    for name, cell in slice_cells.items():
        by_module.setdefault(base_name(cell["type"]), []).append(name)

    inner = {}
    for name, cell in wrapper["cells"].items():
        module = base_name(cell["type"])
        matches = by_module.get(module, [])
        if len(matches) != 1:
            fail("%s wraps %s, which the slice holds %d times" % (unit, module, len(matches)))
        inner[name] = matches[0]

    # Every pin bit of the wrapper's own cells, by the wrapper net it sits on
    endpoints = {}
    for name, cell in wrapper["cells"].items():
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                endpoints.setdefault(bit, []).append((name, pin, index))

    def slice_signal(bit, where):
        signals = set()
        for name, pin, index in endpoints.get(bit, []):
            slice_bits = slice_cells[inner[name]]["connections"].get(pin)
            if slice_bits is None or index >= len(slice_bits):
                fail("%s: pin %s of %s has no bit %d in the slice" % (unit, pin, name, index))
            signals.add(json.dumps(slice_bits[index]))
        if len(signals) > 1:
            fail("%s: %s reaches different slice nets %s" % (unit, where, sorted(signals)))
        return json.loads(signals.pop()) if signals else None

    # Nets inside the wrapper must join the same pins in the slice
    port_bits = {bit for port in wrapper["ports"].values() for bit in port["bits"]}
    for bit in endpoints:
        if isinstance(bit, int) and bit not in port_bits:
            slice_signal(bit, "wrapper net %d" % bit)

    connections = {}
    directions = {}
    for port, info in wrapper["ports"].items():
        directions[port] = info["direction"]
        connections[port] = [slice_signal(bit, "%s[%d]" % (port, index)) if isinstance(bit, int)
                             else None for index, bit in enumerate(info["bits"])]

    # Every slice net on a unit pin must reach a port of the wrapper
    covered = set()
    for name, cell in wrapper["cells"].items():
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, int) and bit in port_bits:
                    covered.add((name, pin, index))
                elif isinstance(bit, int) and len(endpoints[bit]) > 1:
                    covered.add((name, pin, index))
    for name, slice_name in inner.items():
        for pin, bits in slice_cells[slice_name]["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, int) and (name, pin, index) not in covered:
                    fail("%s: %s.%s[%d] is connected in the slice but is no port of crw_%s_layout"
                         % (unit, slice_name, pin, index, unit))
    return connections, directions, set(inner.values())


# =============================================================================
# Drivers of the composed netlist
# =============================================================================


def check_drivers(module):
    drivers = {}
    loads = []
    for port, info in module["ports"].items():
        for bit in info["bits"]:
            if info["direction"] == "input":
                drivers.setdefault(bit, []).append("port " + port)
            else:
                loads.append((bit, "port " + port))
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            fail("cell %s of type %s has no pin directions" % (name, cell["type"]))
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                if directions[pin] == "output":
                    drivers.setdefault(bit, []).append("%s.%s" % (name, pin))
                else:
                    loads.append((bit, "%s.%s" % (name, pin)))
    for bit, where in drivers.items():
        if len(where) > 1:
            fail("net %d has %d drivers: %s" % (bit, len(where), ", ".join(where)))
    undriven = sorted({load for bit, load in loads if bit not in drivers})
    if undriven:
        fail("%d loads without a driver, first %s" % (len(undriven), ", ".join(undriven[:8])))


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder of slice_netlist.tcl's outputs")
    parser.add_argument("--units", required=True, nargs="+")
    args = parser.parse_args()

    with open(os.path.join(args.dir, "slice_glue.json")) as handle:
        design = json.load(handle)
    with open(os.path.join(args.dir, "wrappers.json")) as handle:
        wrappers = json.load(handle)["modules"]

    top = design["modules"][TOP]
    cells = top["cells"]
    replaced = set()
    units = {}

    for unit in args.units:
        wrapper = wrappers.get("crw_%s_layout" % unit)
        if wrapper is None:
            fail("no elaborated wrapper crw_%s_layout" % unit)
        connections, directions, inner = wrapper_connections(unit, wrapper, cells)
        if inner & replaced:
            fail("%s shares a slice instance with another unit" % unit)
        replaced |= inner
        units[unit] = (connections, directions)

    for name in replaced:
        del cells[name]
    leftover = sorted(cell["type"] for cell in cells.values() if "$" in cell["type"])
    if leftover:
        fail("slice instances that no unit wraps: " + ", ".join(leftover))

    # A wrapper output that repeats a pin already driven is left open, since the
    # unit drives both from the one source
    driven = {bit for cell in cells.values() for pin, bits in cell["connections"].items()
              if cell["port_directions"][pin] == "output" for bit in bits}
    driven |= {bit for info in top["ports"].values() if info["direction"] == "input"
               for bit in info["bits"]}
    next_bit = 1 + max(bit for name in design["modules"]
                       for info in design["modules"][name].get("netnames", {}).values()
                       for bit in info["bits"] if isinstance(bit, int))
    stubs = []
    repeated = 0
    for unit, (connections, directions) in units.items():
        pins = {}
        for port, bits in connections.items():
            wired = []
            for bit in bits:
                if bit is None or (directions[port] == "output" and bit in driven):
                    repeated += bit is not None
                    wired.append(next_bit)
                    next_bit += 1
                else:
                    wired.append(bit)
                    if directions[port] == "output":
                        driven.add(bit)
            pins[port] = wired
        cells["u_" + unit] = {"hide_name": 0, "type": "crw_%s_layout" % unit, "parameters": {},
                              "attributes": {}, "port_directions": dict(directions),
                              "connections": pins}
        stubs.append((unit, wrappers["crw_%s_layout" % unit]["ports"]))

    check_drivers(top)

    # The composed top alone, for the writer
    composed = {"creator": design.get("creator", ""), "modules": {TOP: top}}
    with open(os.path.join(args.dir, "slice.json"), "w") as handle:
        json.dump(composed, handle)

    # Empty units, linked where a unit has no netlist
    stub_dir = os.path.join(args.dir, "unit_stubs")
    os.makedirs(stub_dir, exist_ok=True)
    for unit, ports in stubs:
        names = list(ports)
        with open(os.path.join(stub_dir, "crw_%s_layout.v" % unit), "w") as handle:
            handle.write("// Generated by syn/slice_netlist.py: ports of crw_%s_layout\n" % unit)
            handle.write("module crw_%s_layout (%s);\n" % (unit, ", ".join(names)))
            for name in names:
                width = len(ports[name]["bits"])
                span = "[%d:0] " % (width - 1) if width > 1 else ""
                handle.write("  %s %s%s;\n" % (ports[name]["direction"], span, name))
            handle.write("endmodule\n")

    # Port bits of every unit, which the timing script finds on each instance
    with open(os.path.join(args.dir, "unit_ports.txt"), "w") as handle:
        for unit, ports in stubs:
            for name, info in ports.items():
                width = len(info["bits"])
                for index in range(width):
                    pin = "%s[%d]" % (name, index) if width > 1 else name
                    handle.write("%s %s %s\n" % (unit, pin, info["direction"]))

    netlist = os.path.join(args.dir, "crw_slice_layout.v")
    subprocess.run(["yosys", "-q", "-p",
                    "read_json %s; hierarchy -top %s; write_verilog -noattr -noexpr %s"
                    % (os.path.join(args.dir, "slice.json"), TOP, netlist)], check=True)
    with open(netlist) as handle:
        text = handle.read()
    with open(netlist, "w") as handle:
        handle.write("// Generated by syn/slice_netlist.tcl and syn/slice_netlist.py\n" + text)
    print("slice_netlist.py: %s with %d units, %d glue cells and %d repeated unit outputs left open"
          % (netlist, len(units), len(cells) - len(units), repeated))


if __name__ == "__main__":
    main()
