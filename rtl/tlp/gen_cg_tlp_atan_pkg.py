#!/usr/bin/env python3
"""Write the CORDIC angle table package cg_tlp_atan_pkg.sv."""
import math
import sys

STAGES = 24


def angle(k):
    exact = 2.0**32 * math.atan(2.0**-k) / (2.0 * math.pi)
    nearest = math.floor(exact + 0.5)
    # A value this close to a tie would need more than double precision.
    if abs(exact - math.floor(exact) - 0.5) < 1e-4:
        sys.exit(f"angle {k} is too close to a rounding tie")
    return nearest


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "cg_tlp_atan_pkg.sv"
    lines = [
        "// CORDIC angle table, written by gen_cg_tlp_atan_pkg.py",
        "",
        "package cg_tlp_atan_pkg;",
        "",
        f"  localparam int AtanStages = {STAGES};",
        "",
        "  // round(2^32 * atan(2^-k) / (2 pi))",
        "  localparam logic [31:0] Atan[AtanStages] = '{",
    ]
    for k in range(STAGES):
        sep = "," if k < STAGES - 1 else ""
        lines.append(f"      32'd{angle(k)}{sep}")
    lines += ["  };", "", "endpackage", ""]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"wrote {out}")


if __name__ == "__main__":
    main()
