#!/usr/bin/env python3
# Compare gate-level reset runs across seeds

import re
import sys
from pathlib import Path

DIGEST = re.compile(r"^gate_reset: (initial|data|control) digest ([0-9a-f]{16})$")
SEED = re.compile(r"^gate_reset: seed (\d+),")


def fail(message):
    print(f"gate_reset_compare: FAIL, {message}")
    sys.exit(1)


def read_run(path):
    """Return the seed and the three digests of one run."""
    seed = None
    digests = {}
    for line in Path(path).read_text().splitlines():
        match = SEED.match(line)
        if match:
            seed = int(match.group(1))
        match = DIGEST.match(line)
        if match:
            digests[match.group(1)] = match.group(2)
    if seed is None or len(digests) != 3:
        fail(f"{path} does not hold a finished run")
    return seed, digests


def main():
    if len(sys.argv) < 3:
        fail("at least two runs are needed")
    runs = [read_run(path) for path in sys.argv[1:]]

    print("gate_reset_compare: seed, initial state, data outputs, control outputs")
    for seed, digests in runs:
        print(f"gate_reset_compare: {seed:4d} {digests['initial']} {digests['data']} {digests['control']}")

    # Check that the seeds gave other start values
    # Equal initial digests mean the random values never reached the netlist, and then equal
    # control outputs would prove nothing.
    initial = {digests["initial"] for _, digests in runs}
    if len(initial) != len(runs):
        fail(f"{len(runs)} seeds gave only {len(initial)} distinct start states")

    control = {digests["control"] for _, digests in runs}
    if len(control) != 1:
        fail(f"the control outputs took {len(control)} different courses over {len(runs)} seeds")
    print(f"gate_reset_compare: PASS, {len(runs)} seeds, one course of the control outputs")


if __name__ == "__main__":
    main()
