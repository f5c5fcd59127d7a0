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


def main():
    for row in sys.stdin:
        kind, path, line, text = row.rstrip("\n").split("\t", 3)
        code = text.split("//")[0]
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + replacement + code[match.end():]
                new_text = new + text[len(code):]
                unit = path.split("/")[1]
                print("\t".join([kind, unit, path, line, text.strip(), new_text.strip(), "-"]))
                break
        else:
            print(f"mutants: no operator in {path}:{line}", file=sys.stderr)
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
