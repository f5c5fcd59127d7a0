#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from Verilator coverage data."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="coverage data files")
    parser.add_argument("--root", default=".", help="checkout the RTL paths are relative to")
    parser.add_argument("--exclusions", required=True, help="exclusion table")
    parser.add_argument("--covers", required=True, help="folder of the cover-point checkers")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--missed", help="file to list every point that was not hit")
    return parser.parse_args()


class Failure(Exception):
    pass


def relative(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


def module_of(file):
    # Every RTL file holds one module or package named after it
    return os.path.splitext(os.path.basename(file))[0]


def span_lines(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(paths, root):
    points = defaultdict(int)
    users = defaultdict(int)
    for path in paths:
        if not os.path.isfile(path):
            raise Failure(f"data file {path} is missing")
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = POINT.match(text)
                if not match:
                    raise Failure(f"{path}:{number}: line not understood: {text[:120]}")
                fields = {}
                for item in match.group(1).split("\001"):
                    if item:
                        key, _, value = item.partition("\002")
                        fields[key] = value
                for key in ("f", "l", "page"):
                    if key not in fields:
                        raise Failure(f"{path}:{number}: point without '{key}': {text[:120]}")
                count = int(match.group(2))
                file = relative(fields["f"], root)
                page = fields["page"]
                if page.startswith("v_user/"):
                    users[(file, int(fields["l"]), fields.get("o", ""))] += count
                    continue
                if page.startswith("v_line/"):
                    kind = "line"
                elif page.startswith("v_branch/"):
                    kind = "branch"
                else:
                    raise Failure(f"{path}:{number}: page {page} not understood")
                if not file.startswith("rtl/"):
                    continue
                key = (kind, file, int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                       fields.get("S", fields["l"]), module_of(file))
                points[key] += count
    return points, users


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 4 or fields[1] not in ("line", "branch", "all") or not fields[3].strip():
                raise Failure(f"{path}:{number}: want file, kind, pattern and reason, tab separated")
            # A pattern "START .. END" takes every line from a match of START to the next match of END
            try:
                parts = [re.compile(part) for part in fields[2].split(" .. ")]
            except re.error as error:
                raise Failure(f"{path}:{number}: bad pattern: {error}") from error
            if len(parts) > 2:
                raise Failure(f"{path}:{number}: a pattern has at most one ' .. '")
            rules.append({"file": fields[0], "kind": fields[1], "parts": parts, "reason": fields[3],
                          "where": f"{path}:{number}", "points": 0, "lines": {}})
    return rules


def source(root, file, cache):
    if file not in cache:
        try:
            with open(os.path.join(root, file), encoding="utf-8", errors="replace") as handle:
                cache[file] = handle.read().split("\n")
        except OSError as error:
            raise Failure(f"source {file} of a point cannot be read: {error}") from error
    return cache[file]


def rule_lines(rule, file, text):
    # Number the lines that a rule takes out of one file
    if file not in rule["lines"]:
        taken = set()
        start = None
        for number, line in enumerate(text, 1):
            if start is None and rule["parts"][0].search(line):
                start = number
            if start is not None and rule["parts"][-1].search(line) and (number > start or len(rule["parts"]) == 1):
                taken.update(range(start, number + 1))
                start = None
        rule["lines"][file] = taken
    return rule["lines"][file]


def excluded(point, rules, root, cache):
    kind, file, line = point[0], point[1], point[2]
    for rule in rules:
        if rule["kind"] not in ("all", kind) or not fnmatch.fnmatch(file, rule["file"]):
            continue
        if line in rule_lines(rule, file, source(root, file, cache)):
            rule["points"] += 1
            return True
    return False


class Tally:
    def __init__(self):
        self.lines = {}
        self.branches = [0, 0]

    def add_line(self, file, line, hit):
        key = (file, line)
        self.lines[key] = self.lines.get(key, True) and hit

    def add_branch(self, hit):
        self.branches[0] += hit
        self.branches[1] += 1

    def line_counts(self):
        return sum(self.lines.values()), len(self.lines)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total):5.1f} %"


def declared_covers(folder):
    names = set()
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        with open(os.path.join(folder, name), encoding="utf-8") as handle:
            text = handle.read()
        names.update(re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover\s+property\b", text, re.M))
    return names


def main():
    args = parse_args()
    root = os.path.abspath(args.root)
    points, users = read_points(args.data, root)
    if not points:
        raise Failure("no RTL line or branch point in the data")
    rules = read_exclusions(args.exclusions)
    cache = {}

    # Sort every point into its folder and module, with and without exclusions
    every = defaultdict(Tally)
    kept = defaultdict(Tally)
    missed = []
    excluded_count = {"line": 0, "branch": 0}
    for point, count in sorted(points.items()):
        kind, file, line = point[0], point[1], point[2]
        unit = os.path.dirname(file)
        module = point[6]
        drop = excluded(point, rules, root, cache)
        excluded_count[kind] += drop
        for key in ("all", unit, f"{unit} {module}"):
            for tally, use in ((every[key], True), (kept[key], not drop)):
                if not use:
                    continue
                if kind == "line":
                    for number in span_lines(dict(l=str(line), S=point[5])):
                        tally.add_line(file, number, count > 0)
                else:
                    tally.add_branch(count > 0)
        if count == 0 and not drop:
            missed.append((file, line, kind, point[4], module))

    # Print the table
    print("coverage: lines and branches of the RTL, all points and with the exclusions taken out")
    header = f"{'unit':<38} {'lines':>20} {'branches':>20}   {'lines, excl.':>20} {'branches, excl.':>20}"
    print(f"coverage: {header}")
    units = sorted(key for key in every if key != "all" and " " not in key)
    for unit in units:
        for key in [unit] + sorted(k for k in every if k.startswith(unit + " ")):
            name = key if key == unit else "  " + key.split(" ", 1)[1]
            a, b = every[key], kept[key]
            print(f"coverage: {name:<38} {cell(*a.line_counts())} {cell(*a.branches)}   "
                  f"{cell(*b.line_counts())} {cell(*b.branches)}")
    a, b = every["all"], kept["all"]
    print(f"coverage: {'rtl (all units)':<38} {cell(*a.line_counts())} {cell(*a.branches)}   "
          f"{cell(*b.line_counts())} {cell(*b.branches)}")

    # Show what each exclusion took out
    print(f"coverage: {excluded_count['line']} line and {excluded_count['branch']} branch points excluded")
    for rule in rules:
        print(f"coverage: exclusion {rule['where']} took {rule['points']} points: {rule['reason']}")
        if rule["points"] == 0:
            print(f"coverage: warning: exclusion {rule['where']} matches no point")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for file, line, kind, comment, module in sorted(missed):
                handle.write(f"{file}:{line} {kind} {comment} ({module})\n")
        print(f"coverage: {len(missed)} points not hit, listed in {args.missed}")

    # Report the cover points by name
    names = defaultdict(int)
    for (file, _, name), count in users.items():
        if file.startswith("dv/cover/"):
            names[name] += count
    declared = declared_covers(args.covers)
    failures = []
    for name in sorted(declared - set(names)):
        failures.append(f"cover point {name} is declared but not in the data")
    hit = sorted(name for name in names if names[name] > 0)
    missed_covers = sorted(name for name in names if names[name] == 0)
    for name in sorted(names):
        print(f"coverage: cover point {name:<40} {'hit ' + str(names[name]) if names[name] else 'MISSED'}")
    print(f"coverage: {len(hit)} cover points hit, {len(missed_covers)} missed"
          + (f": {', '.join(missed_covers)}" if missed_covers else ""))

    # Judge the figures with the exclusions taken out
    line_figure = percent(*b.line_counts())
    branch_figure = percent(*b.branches)
    if line_figure < args.target:
        failures.append(f"line coverage {line_figure:.1f} % is under the target of {args.target:.0f} %")
    if branch_figure < args.target:
        failures.append(f"branch coverage {branch_figure:.1f} % is under the target of {args.target:.0f} %")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print(f"coverage: lines {line_figure:.1f} % and branches {branch_figure:.1f} % meet the target of "
              f"{args.target:.0f} %")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
