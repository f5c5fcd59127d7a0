#!/usr/bin/env python3
"""Replace the drawn text on one line of a copied RTL file."""
import sys


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path) as handle:
        lines = handle.readlines()
    if line > len(lines) or lines[line - 1].strip() != old:
        return 1
    indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
    lines[line - 1] = indent + new + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
