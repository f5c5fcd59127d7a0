#!/usr/bin/env python3
"""Replace the drawn text on one line of a copied RTL file."""
import sys


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path) as handle:
        lines = handle.readlines()

    # Follow a line that other edits have moved: take the occurrence of the
    # drawn text nearest to the recorded line
    found = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    if not found:
        return 1
    target = min(found, key=lambda number: (abs(number - line), number))
    if target != line:
        print(f"moved from line {line} to {target}")

    text = lines[target - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[target - 1] = indent + new + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
