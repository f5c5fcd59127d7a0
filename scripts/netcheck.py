#!/usr/bin/env python3
"""Net check of a flattened Yosys JSON netlist."""
import json
import sys


def main():
    if len(sys.argv) != 3:
        print("usage: netcheck.py NETLIST.json TOP")
        return 2
    with open(sys.argv[1]) as handle:
        design = json.load(handle)
    top = sys.argv[2]
    if top not in design["modules"]:
        print(f"netcheck: FAIL top {top} missing from netlist")
        return 1
    module = design["modules"][top]

    # Name every bit after its first public net
    names = {}
    for name, net in module["netnames"].items():
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and (bit not in names or names[bit].startswith("$")):
                names[bit] = f"{name}[{index}]"

    # Collect drivers and users
    drivers = {}
    used = set()
    xdriven = []
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if not isinstance(bit, int):
                continue
            if port["direction"] == "input":
                drivers.setdefault(bit, []).append(f"input {name}")
            else:
                used.add(bit)
    for cell_name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            direction = directions.get(port)
            if direction is None:
                print(f"netcheck: FAIL cell {cell_name} port {port} has no direction")
                return 1
            for bit in bits:
                # The front end drives an undriven net from a buffer of x, while x on
                # other cells is a don't-care of a case or a ROM read clock.
                if bit == "x" and direction != "output" and cell["type"] in ("$buf", "$pos"):
                    outputs = [b for p, bs in cell["connections"].items()
                               if directions.get(p) == "output" for b in bs]
                    target = names.get(outputs[0], "?") if outputs else "?"
                    xdriven.append(f"{cell['type']} {cell_name} port {port} (drives {target})")
                if not isinstance(bit, int):
                    continue
                if direction == "output":
                    drivers.setdefault(bit, []).append(f"{cell['type']} {cell_name}")
                else:
                    used.add(bit)

    # Report problems
    undriven = sorted(bit for bit in used if bit not in drivers)
    multiple = sorted(bit for bit, who in drivers.items() if len(who) > 1)
    for bit in undriven[:20]:
        print(f"netcheck: undriven {names.get(bit, bit)}")
    for bit in multiple[:20]:
        print(f"netcheck: multiply driven {names.get(bit, bit)} by {', '.join(drivers[bit])}")
    for where in sorted(set(xdriven))[:20]:
        print(f"netcheck: undriven (x) input of {where}")
    print(f"netcheck: {len(undriven)} undriven bits, {len(set(xdriven))} x-driven inputs, "
          f"{len(multiple)} multiply driven bits")
    return 1 if undriven or multiple or xdriven else 0


if __name__ == "__main__":
    sys.exit(main())
