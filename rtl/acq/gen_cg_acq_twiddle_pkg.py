#!/usr/bin/env python3
"""Write the FFT twiddle table package cg_acq_twiddle_pkg.sv."""
import math
import sys

POINTS = 8192
WIDTH = 16
AMPLITUDE = 2**15 - 1
ENTRIES = POINTS // 8 + 1


def entry(value):
    exact = AMPLITUDE * value
    nearest = math.floor(exact + 0.5)
    # A value this close to a tie would need more than double precision.
    if abs(exact - math.floor(exact) - 0.5) < 1e-6:
        sys.exit(f"twiddle {exact} is too close to a rounding tie")
    return nearest


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "cg_acq_twiddle_pkg.sv"
    lines = [
        "// FFT twiddle table, written by gen_cg_acq_twiddle_pkg.py",
        "",
        "package cg_acq_twiddle_pkg;",
        "",
        f"  localparam int TwiddleWidth = {WIDTH};",
        f"  localparam int TwiddleEntries = {ENTRIES};",
        "",
        f"  // round({AMPLITUDE} cos(2 pi i / {POINTS})) and the same for sin, first octant",
        "  localparam logic [TwiddleWidth-1:0] TwiddleCos[TwiddleEntries] = '{",
    ]
    for table in (math.cos, math.sin):
        if table is math.sin:
            lines += ["  };", "", "  localparam logic [TwiddleWidth-1:0] TwiddleSin[TwiddleEntries] = '{"]
        for i in range(ENTRIES):
            sep = "," if i < ENTRIES - 1 else ""
            lines.append(f"      {WIDTH}'d{entry(table(2 * math.pi * i / POINTS))}{sep}")
    lines += ["  };", "", "endpackage", ""]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"wrote {out}")


if __name__ == "__main__":
    main()
