#!/usr/bin/env python3
"""Pick a fault for each drawn line from the fixed operator list."""
import re
import sys

# Fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-<])-(?![->:])", "+"),
    (r"~", ""),
]


def fault(text):
    """Return the mutated line, or None when no operator applies."""
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def candidates():
    for row in sys.stdin:
        path, line, text = row.rstrip("\n").split("\t", 2)
        if fault(text) is not None:
            print("\t".join([path, line, text]))
    return 0


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--candidates":
        return candidates()
    for row in sys.stdin:
        kind, path, line, text = row.rstrip("\n").split("\t", 3)
        new_text = fault(text)
        if new_text is None:
            print(f"mutants: no operator in {path}:{line}", file=sys.stderr)
            return 1
        unit = path.split("/")[1]
        print("\t".join([kind, unit, path, line, text.strip(), new_text.strip()]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
