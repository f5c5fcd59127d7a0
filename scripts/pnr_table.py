#!/usr/bin/env python3
"""Layout figures of the parts."""
import glob
import json
import os
import re
import sys

CHECKS = ("WC setup", "BC setup", "WC hold", "BC hold")
COLUMNS = ("part", "stage", "cells", "area_um2", "util_%") + tuple(
    check.replace(" ", "_") + "_ps" for check in CHECKS) + ("drc", "runtime")


class Part:
    def __init__(self, folder):
        self.folder = folder
        self.name = os.path.basename(os.path.normpath(folder))
        self.errors = []
        self.notes = []
        self.row = {column: "-" for column in COLUMNS}
        self.row["part"] = self.name

    def fail(self, message):
        self.errors.append(f"{self.name}: {message}")


def flow_folder(part, kind):
    found = glob.glob(os.path.join(part.folder, kind, "*", part.name, "*"))
    if len(found) != 1:
        part.fail(f"expected one {kind}/PLATFORM/{part.name}/VARIANT folder, found {len(found)}")
        return None
    return found[0]


def load_metrics(part, logs):
    metrics = []
    for path in sorted(glob.glob(os.path.join(logs, "*.json"))):
        try:
            with open(path) as handle:
                metrics.append((os.path.basename(path)[:-5], json.load(handle)))
        except (OSError, ValueError) as error:
            part.fail(f"cannot read {path}: {error}")
    if not metrics:
        part.fail(f"no metrics JSON in {logs}")
    return metrics


def metric(metrics, suffix):
    for step, values in reversed(metrics):
        for key, value in values.items():
            if key.endswith(suffix) and isinstance(value, (int, float)):
                return step, value
    return None, None


def parse_elapsed(text):
    fields = [float(field) for field in text.split(":")]
    seconds = 0.0
    for field in fields:
        seconds = seconds * 60 + field
    return seconds


def runtime(part, logs):
    total = 0.0
    counted = 0
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        if path.endswith(".tmp.log"):
            continue
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.match(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", line)
                if match:
                    total += parse_elapsed(match.group(1))
                    counted += 1
    if counted == 0:
        part.fail(f"no step log in {logs} gives its elapsed time")
        return "-"
    return f"{int(total // 3600)}:{int(total % 3600 // 60):02d}:{int(total % 60):02d}"


def running_step(part, logs):
    for path in sorted(glob.glob(os.path.join(logs, "*.tmp.log"))):
        step = os.path.basename(path)[:-8]
        counts = []
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.search(r"Number of violations = ([0-9]+)", line)
                if match:
                    counts.append(match.group(1))
        text = f"{step} has not finished"
        if counts:
            text += f", router violations after each pass so far: {', '.join(counts)}"
        part.notes.append(text)
        return step
    return None


def report_sections(path):
    sections = {}
    name = None
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("== "):
                name = line[3:]
                sections[name] = []
            elif name is not None and line.strip():
                sections[name].append(line)
    return sections


def section_value(part, sections, section, key):
    for line in sections.get(section, []):
        words = line.split()
        if len(words) == 2 and words[0] == key:
            try:
                return float(words[1])
            except ValueError:
                break
    part.fail(f"cg_timing_final.rpt has no readable '{key}' in section '{section}'")
    return None


def final_timing(part):
    path = os.path.join(part.folder, "cg_timing_final.rpt")
    if not os.path.isfile(path):
        return False
    print(f"pnr_table: reading {path}")
    sections = report_sections(path)
    for name in ("summary", "routing", "end") + tuple(f"slack {check}" for check in CHECKS):
        if name not in sections:
            part.fail(f"cg_timing_final.rpt has no '{name}' section")
    stage = [line.split()[1] for line in sections.get("summary", [])
             if line.startswith("stage ")]
    if stage != ["final"]:
        part.fail("cg_timing_final.rpt is not from the final stage")
    for check in CHECKS:
        slack = section_value(part, sections, f"slack {check}", "wns_ps")
        if slack is not None:
            part.row[check.replace(" ", "_") + "_ps"] = f"{slack:.1f}"
    routed = section_value(part, sections, "routing", "routed")
    violations = section_value(part, sections, "routing", "drc_violations")
    if violations is not None:
        part.row["drc"] = str(int(violations))
    if routed is not None and routed != 1:
        part.notes.append("cg_timing_final.rpt finds unrouted nets")
    return True


def router_violations(part, reports, metrics):
    path = os.path.join(reports, "5_route_drc.rpt")
    if os.path.isfile(path):
        with open(path, errors="replace") as handle:
            return str(sum("violation type" in line for line in handle))
    step, value = metric(metrics, "__route__drc_errors")
    if step is not None:
        return str(int(value))
    part.fail("no router DRC count (no 5_route_drc.rpt and no drc_errors metric)")
    return "-"


def read_part(folder):
    part = Part(folder)
    print(f"pnr_table: reading {folder}")
    if not os.path.isdir(folder):
        part.fail(f"{folder} is not a folder")
        return part
    logs = flow_folder(part, "logs")
    reports = flow_folder(part, "reports")
    if logs is None or reports is None:
        return part

    # Take the size from the latest step
    metrics = load_metrics(part, logs)
    if metrics:
        part.row["stage"] = metrics[-1][0]
    step = running_step(part, logs)
    if step is not None:
        part.row["stage"] += "+"
    for column, suffix, scale, digits in (
            ("cells", "__design__instance__count__stdcell", 1, 0),
            ("area_um2", "__design__instance__area__stdcell", 1, 1),
            ("util_%", "__design__instance__utilization", 100, 1)):
        source, value = metric(metrics, suffix)
        if source is None:
            part.fail(f"no metric ending in {suffix}")
        else:
            part.row[column] = f"{value * scale:.{digits}f}"

    # Take the slack per corner from the final report
    if not final_timing(part):
        part.fail("cg_timing_final.rpt not found, so no slack per corner")
        source, setup = metric(metrics, "__timing__setup__ws")
        _, hold = metric(metrics, "__timing__hold__ws")
        if source is not None and hold is not None:
            part.notes.append(f"flow metrics at {source}, not split by corner: "
                              f"setup {setup:.1f} ps, hold {hold:.1f} ps")
        part.row["drc"] = router_violations(part, reports, metrics)

    part.row["runtime"] = runtime(part, logs)
    if step is not None:
        part.notes.append("runtime covers the finished steps only")
    return part


def main():
    folders = sys.argv[1:]
    if not folders:
        print("usage: pnr_table.py PART_FOLDER...", file=sys.stderr)
        print("pnr_table: FAIL: no part folder given")
        return 2

    parts = [read_part(folder) for folder in folders]

    # Print the table
    widths = {column: max([len(column)] + [len(part.row[column]) for part in parts])
              for column in COLUMNS}
    print()
    print("  ".join(column.ljust(widths[column]) for column in COLUMNS))
    for part in parts:
        print("  ".join(part.row[column].ljust(widths[column]) for column in COLUMNS))
    print()
    for part in parts:
        for note in part.notes:
            print(f"{part.name}: {note}")

    errors = [error for part in parts for error in part.errors]
    for error in errors:
        print(f"pnr_table: FAIL: {error}")
    if errors:
        return 1
    print("pnr_table: every part complete")
    return 0


if __name__ == "__main__":
    sys.exit(main())
