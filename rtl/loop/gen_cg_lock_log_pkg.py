#!/usr/bin/env python3
"""Write the C/N0 logarithm table package cg_lock_log_pkg.sv."""
import math
import sys

LOG_ENTRIES = 256
LOG_BITS = 12
MAX_DUMP_MS = 20
OFFSET_ENTRIES = 32
OFFSET_BITS = 15


def nearest(exact, name):
    # A value this close to a rounding tie would need more than double precision.
    if abs(exact - math.floor(exact) - 0.5) < 1e-6:
        sys.exit(f"{name} is too close to a rounding tie")
    return math.floor(exact + 0.5)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "cg_lock_log_pkg.sv"
    log = [nearest(10240 * math.log10(1 + (2 * j + 1) / 512), f"LOG[{j}]")
           for j in range(LOG_ENTRIES)]
    offset = [0] * OFFSET_ENTRIES
    for m in range(1, MAX_DUMP_MS + 1):
        offset[m] = nearest(10240 * math.log10(1000 / m), f"OFFSET[{m}]")
    log2_db = nearest(1024 * 10 * math.log10(2), "log2 step")
    assert max(log) < 2**LOG_BITS and max(offset) < 2**OFFSET_BITS

    lines = [
        "// C/N0 logarithm tables, written by gen_cg_lock_log_pkg.py",
        "",
        "package cg_lock_log_pkg;",
        "",
        f"  localparam int LogEntries = {LOG_ENTRIES};",
        f"  localparam int LogBits = {LOG_BITS};",
        f"  localparam int OffsetEntries = {OFFSET_ENTRIES};",
        f"  localparam int OffsetBits = {OFFSET_BITS};",
        "",
        "  // round(1024 * 10 log10(2))",
        f"  localparam int Log2Db = {log2_db};",
        "",
        "  // round(10240 * log10(1 + (2 j + 1) / 512))",
        "  localparam logic [LogBits-1:0] Log[LogEntries] = '{",
    ]
    lines += [f"      {LOG_BITS}'d{v}," for v in log]
    lines[-1] = lines[-1].rstrip(",")
    lines += [
        "  };",
        "",
        "  // round(10240 * log10(1000 / m)) for m = 1 to 20, 0 elsewhere",
        "  localparam logic [OffsetBits-1:0] Offset[OffsetEntries] = '{",
    ]
    lines += [f"      {OFFSET_BITS}'d{v}," for v in offset]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  };", "", "endpackage", ""]
    with open(out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
