#!/usr/bin/env python3
# Hierarchical blocks of the stitched netlist

import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module (\\\S+ |\S+)\(")
TOP = "cg_top"


def fail(message):
    print(f"gate_hier_blocks: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    if len(sys.argv) != 3:
        fail("usage: gate_hier_blocks.py NETLIST CONFIG")
    netlist, config = Path(sys.argv[1]), Path(sys.argv[2])
    if not netlist.is_file():
        fail(f"{netlist} is missing")

    # List the unit modules
    # Yosys gives every submodule of a unit an escaped name with a dollar sign, so the plain names
    # are exactly the unit builds that synth_stitch.py joined.
    units = []
    with netlist.open() as text:
        for line in text:
            match = MODULE.match(line)
            if match and not match.group(1).startswith("\\"):
                units.append(match.group(1))
    if TOP not in units:
        fail(f"{netlist} has no module {TOP}")
    units.remove(TOP)
    if not units:
        fail(f"{netlist} has no unit module below {TOP}")

    # Write one block per unit
    lines = ["`verilator_config", ""]
    lines += [f'hier_block -module "{unit}"' for unit in units]
    config.write_text("\n".join(lines) + "\n")
    print(f"gate_hier_blocks: {len(units)} blocks in {config}")


if __name__ == "__main__":
    main()
