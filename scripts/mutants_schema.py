#!/usr/bin/env python3
"""Plant several faults in one RTL copy, each behind its own run-time select.

Usage: mutants_schema.py COPY < rows
Each input row is id, file, line, old text and new text, separated by tabs.
A fault is active only when the simulation is started with +mutant=N, N being
the number of its id, so one build serves every fault of a testbench. The
script prints "planted ID LINE" or "alone ID" for a fault whose line has a
form it cannot guard, which is then built on its own.
"""
import re
import sys

PACKAGE = """
// Planted fault select of a test copy
package cg_mutant_pkg;
  function automatic int unsigned read_select();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) value = 0;
    return value;
  endfunction
  int unsigned selected = read_select();
endpackage
"""

ASSIGN = re.compile(r"^assign\s+(.+?)\s*=\s*(.+);$")
IF = re.compile(r"^((?:end\s+else\s+)?if\s*)\((.+)\)(\s*begin)?$")
IF_STATEMENT = re.compile(r"^((?:end\s+else\s+)?if\s*)\((.+)\)(\s+[\w.\[\]]+\s*<?=\s*[^;]+;)$")
STATEMENT = re.compile(r"^((?:default|\d+'[bdhoBDHO][0-9a-fA-F_]+)\s*:\s*)?((?:return\s+|[\w.\[\]:+\-' ]+?\s*<?=\s*).+;)$")


def guard(old, new, select):
    """Return the guarded line, or None when the form is not handled."""
    old_assign, new_assign = ASSIGN.match(old), ASSIGN.match(new)
    if old_assign and new_assign and old_assign.group(1) == new_assign.group(1):
        return f"assign {old_assign.group(1)} = ({select}) ? ({new_assign.group(2)}) : ({old_assign.group(2)});"

    old_if, new_if = IF.match(old), IF.match(new)
    if old_if and new_if and old_if.group(1) == new_if.group(1) and old_if.group(3) == new_if.group(3):
        tail = old_if.group(3) or ""
        return f"{old_if.group(1)}(({select}) ? ({new_if.group(2)}) : ({old_if.group(2)})){tail}"

    old_if, new_if = IF_STATEMENT.match(old), IF_STATEMENT.match(new)
    if old_if and new_if and old_if.group(1) == new_if.group(1) and old_if.group(3) == new_if.group(3):
        return f"{old_if.group(1)}(({select}) ? ({new_if.group(2)}) : ({old_if.group(2)})){old_if.group(3)}"

    old_statement, new_statement = STATEMENT.match(old), STATEMENT.match(new)
    if old_statement and new_statement and old_statement.group(1) == new_statement.group(1):
        label = old_statement.group(1) or ""
        return (f"{label}if ({select}) begin {new_statement.group(2)} end "
                f"else begin {old_statement.group(2)} end")
    return None


def main():
    copy = sys.argv[1]
    rows = [line.rstrip("\n").split("\t") for line in sys.stdin if line.strip()]

    # Find every line first, so that one file may carry several faults
    files = {}
    for fault, path, line, old, new in rows:
        if path not in files:
            with open(f"{copy}/{path}") as handle:
                files[path] = handle.readlines()
        lines = files[path]
        found = [number for number, text in enumerate(lines, 1) if text.strip() == old]
        if not found:
            print(f"gone {fault}")
            continue
        target = min(found, key=lambda number: (abs(number - int(line)), number))
        select = f"cg_mutant_pkg::selected == {int(fault.lstrip('M'))}"
        guarded = guard(old, new, select)
        if guarded is None:
            print(f"alone {fault}")
            continue
        text = lines[target - 1]
        indent = text[: len(text) - len(text.lstrip())]
        lines[target - 1] = indent + guarded + "\n"
        print(f"planted {fault} {target}")

    for path, lines in files.items():
        with open(f"{copy}/{path}", "w") as handle:
            handle.writelines(lines)

    # Append the select package to the package file every testbench reads first
    with open(f"{copy}/rtl/pkg/cg_pkg.sv", "a") as handle:
        handle.write(PACKAGE)
    return 0


if __name__ == "__main__":
    sys.exit(main())
