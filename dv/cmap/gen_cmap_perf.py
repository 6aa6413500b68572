#!/usr/bin/env python3
# =============================================================================
# gen_cmap_perf.py : steady rotations for the clutter map rate measurement
# =============================================================================
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))

from gen_cmap_case import MapCase, land_scene   # noqa: E402
from pkmodel.case import FrontEnd               # noqa: E402

# memory of the measurement: latency in cycles and ready percentage
LATENCY = 1000
READY_PCT = 50
LEARN = 2
GATE = 40

# name: (L, RS, bin step, repetition interval or 0 for back to back, scans)
RUNS = {
    "l64_step1": (64, 0, 1, 2000, 4),
    "l64_step2": (64, 0, 2, 2000, 6),
    "l4096_step1": (4096, 2, 1, 40000, 3),
    "l4096_step2": (4096, 2, 2, 40000, 4),
    "l64_b2b_step1": (64, 0, 1, 0, 4),
    "l64_b2b_step2": (64, 0, 2, 0, 6),
}


def build(name, seed):
    length, rs, step, interval, scans = RUNS[name]
    c = land_scene(MapCase("perf_" + name, seed, length=length, rs=rs, learn=LEARN,
                           memory=(LATENCY, LATENCY, READY_PCT)))
    front = FrontEnd(c.case, [interval], GATE) if interval else None
    steady = None
    for scan in range(scans):
        if scan == LEARN:
            steady = c.seq
        for b in range(0, 16, step):
            if front is None:
                c.group(b, scan)
            else:
                i, q = c.scene.sweep(b, scan)
                front.sweep(i, q, c.azim(b))
    return c, steady, interval


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a clutter map rate case.")
    parser.add_argument("run", choices=sorted(RUNS) + ["list"])
    parser.add_argument("out", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    if args.run == "list":
        print("\n".join(RUNS))
        return 0
    c, steady, interval = build(args.run, args.seed)
    c.save(args.out)
    with open(os.path.join(args.out, "perf.txt"), "w") as f:
        f.write("steady_from %d\n" % steady)
        f.write("back_to_back %d\n" % int(interval == 0))
    return 0


if __name__ == "__main__":
    sys.exit(main())
