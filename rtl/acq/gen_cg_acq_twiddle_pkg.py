#!/usr/bin/env python3
"""Write the FFT twiddle and mixer rotor tables, cg_acq_twiddle_pkg.sv."""
import math
import sys

POINTS = 8192
QUARTER = POINTS // 4
OCTANT = POINTS // 8
WIDTH = 16
ONE = 16384
ROTOR_POINTS = 1024
ROTOR_QUARTER = ROTOR_POINTS // 4
ROTOR_ONE = 2047
ROTOR_WIDTH = 12


def quarter_sine(r):
    exact = ONE * math.sin(2.0 * math.pi * r / POINTS)
    nearest = math.floor(exact + 0.5)
    # A value this close to a tie would need more than double precision.
    if 0 < r < QUARTER and abs(exact - math.floor(exact) - 0.5) < 1e-6:
        sys.exit(f"T({r}) is too close to a rounding tie")
    return nearest


def rotor_sine(r):
    exact = ROTOR_ONE * math.sin(2.0 * math.pi * r / ROTOR_POINTS)
    nearest = math.floor(exact + 0.5)
    if 0 < r < ROTOR_QUARTER and abs(exact - math.floor(exact) - 0.5) < 1e-6:
        sys.exit(f"R({r}) is too close to a rounding tie")
    return nearest


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "cg_acq_twiddle_pkg.sv"
    table = [quarter_sine(r) for r in range(QUARTER + 1)]
    cosine = [table[QUARTER - i] for i in range(OCTANT + 1)]
    sine = [table[i] for i in range(OCTANT + 1)]
    lines = [
        "// FFT twiddle table, written by gen_cg_acq_twiddle_pkg.py",
        "",
        "package cg_acq_twiddle_pkg;",
        "",
        f"  localparam int TwiddleWidth = {WIDTH};",
        f"  localparam int TwiddleEntries = {OCTANT + 1};",
        "",
    ]
    for name, values, rule in (("TwiddleCos", cosine, f"T({QUARTER} - i)"), ("TwiddleSin", sine, "T(i)")):
        lines.append(f"  // {rule} with T(r) = round({ONE} sin(2 pi r / {POINTS}))")
        lines.append(f"  localparam logic [TwiddleWidth-1:0] {name}[TwiddleEntries] = '{{")
        for i, value in enumerate(values):
            sep = "," if i < OCTANT else ""
            lines.append(f"      {WIDTH}'d{value}{sep}")
        lines += ["  };", ""]
    lines.append(f"  localparam int RotorWidth = {ROTOR_WIDTH};")
    lines.append(f"  localparam int RotorEntries = {ROTOR_QUARTER + 1};")
    lines.append("")
    lines.append(f"  // R(r) = round({ROTOR_ONE} sin(2 pi r / {ROTOR_POINTS}))")
    lines.append("  localparam logic [RotorWidth-1:0] RotorSin[RotorEntries] = '{")
    for r in range(ROTOR_QUARTER + 1):
        sep = "," if r < ROTOR_QUARTER else ""
        lines.append(f"      {ROTOR_WIDTH}'d{rotor_sine(r)}{sep}")
    lines += ["  };", "", "endpackage", ""]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"wrote {out}")


if __name__ == "__main__":
    main()
