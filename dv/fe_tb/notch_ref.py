#!/usr/bin/env python3
"""Notch filter vectors for the front-end unit bench.

The reference follows the notch rules of the interface specification
(section Sample front end, Notch filters) in integer arithmetic, and writes
the input words and the expected output, zs, band power and locked flag of
each sample for tb_fe_notch.sv.
"""

import argparse
import math
import random


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


class Notch:
    def __init__(self, mode, radius, mu, power_shift, init, threshold, cascade=False):
        self.mode = mode
        self.cascade = cascade
        self.a = radius
        self.mu = mu
        self.ps = power_shift
        self.init = init
        self.threshold = threshold
        self.restart()

    def restart(self):
        self.zr = self.init[0] << 10
        self.zi = self.init[1] << 10
        self.f1 = (0, 0)
        self.f2 = (0, 0)
        self.e1 = (0, 0)
        self.f3 = (0, 0)
        self.c1 = None
        self.c2 = None
        self.applied = False
        self.power = 0
        self.locked = False

    def zs(self):
        return (self.zr >> 10, self.zi >> 10)

    def step(self, x):
        applied = self.mode == 1 or (self.mode == 2 and self.locked)
        self.applied = applied
        if self.mode == 0:
            return x
        zsr, zsi = self.zs()
        f1r, f1i = self.f1
        pr = sat(rnd(zsr * f1r - zsi * f1i, 14), 17)
        pi = sat(rnd(zsr * f1i + zsi * f1r, 14), 17)
        fr = sat(x[0] + ((self.a * pr + 128) >> 8), 16)
        fi = sat(x[1] + ((self.a * pi + 128) >> 8), 16)
        er = sat(fr - pr, 16)
        ei = sat(fi - pi, 16)
        # Step on the cascade error of two samples back once it is there
        e1r, e1i = self.e1 if self.c2 is None else self.c2
        f2r, f2i = self.f2 if self.c2 is None else self.f3
        gr = e1r * f2r + e1i * f2i
        gi = e1i * f2r - e1r * f2i
        self.zr = sat(self.zr + (gr >> self.mu), 26)
        self.zi = sat(self.zi + (gi >> self.mu), 26)
        q = f1r * f1r + f1i * f1i
        self.power = self.power + ((q - self.power) >> self.ps)
        if not self.locked and self.power > self.threshold:
            self.locked = True
        elif self.locked and self.power < (self.threshold >> 1):
            self.locked = False
        self.f3 = self.f2
        self.f2 = self.f1
        self.f1 = (fr, fi)
        self.e1 = (er, ei)
        self.c2 = self.c1
        self.error = (er, ei)
        return (sat(er, 12), sat(ei, 12)) if applied else x


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--samples", type=int, default=6000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=["lobes", "same"], default="lobes")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    fs = 40.92e6
    separation = 1638
    noise = 10.0
    if args.case == "lobes":
        # Two CW interferers near the BOC(6,1) lobes, 40 dB above the noise
        first = Notch(2, 230, 8, 8, (9717, 13191), 0x01000000, cascade=True)
        second = Notch(2, 230, 8, 8, (9717, -13191), 0x01000000)
        tones = [(6.05e6, 1000.0, 0.3), (-6.2e6, 700.0, 1.1)]
    else:
        # One interferer that both notches start on, notch 1 only watching
        first = Notch(3, 230, 8, 8, (9717, 13191), 0x01000000, cascade=True)
        second = Notch(2, 230, 8, 8, (9800, 13100), 0x01000000)
        tones = [(6.1e6, 1000.0, 0.7)]

    with open(args.out, "w") as out:
        settings = [first.mode, second.mode, first.init[0], first.init[1], second.init[0], second.init[1]]
        out.write(" ".join("%08x" % (w & 0xFFFF) for w in settings) + "\n")
        for n in range(args.samples):
            value = complex(rng.gauss(0, noise), rng.gauss(0, noise))
            for freq, amp, phase in tones:
                value += amp * complex(math.cos(2 * math.pi * freq / fs * n + phase),
                                       math.sin(2 * math.pi * freq / fs * n + phase))
            x = (sat(round(value.real), 12), sat(round(value.imag), 12))
            y1 = first.step(x)
            y2 = second.step(y1)

            # Hand the error of notch 2 back to notch 1
            if first.cascade and first.mode:
                cascading = first.applied and second.mode != 0
                first.c1 = second.error if cascading else None

            # Keep notch 2 off the interferer of notch 1
            z1 = first.zs()
            z2 = second.zs()
            if (second.mode and first.mode and first.locked and second.locked
                    and abs(z1[0] - z2[0]) < separation and abs(z1[1] - z2[1]) < separation):
                second.restart()
                z2 = second.zs()
            words = [x[0], x[1], y1[0], y1[1], y2[0], y2[1], z1[0], z1[1], z2[0], z2[1]]
            words = [w & 0xFFFF for w in words]
            words += [first.power, second.power, int(first.locked), int(second.locked)]
            out.write(" ".join("%08x" % w for w in words) + "\n")


if __name__ == "__main__":
    main()
