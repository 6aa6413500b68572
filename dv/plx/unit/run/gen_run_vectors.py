#!/usr/bin/env python3
# =============================================================================
# gen_run_vectors.py : random run builder cases from the model
# =============================================================================
"""Write random sweeps with live boundaries and the model's runs.

  C gap drop ext            configuration of a case
  X pos kind                live boundary, in rising order
  D range level weight      detection
  R lo hi cells sw swr peak peak_range cut_lo cut_hi new_cut
  E                         end of a case
"""

import argparse
import random

from plxmodel.model import Extractor, Sweep
from plxmodel.records import Detection

THRESHOLD = 4096
NO_CUT = 0


def cut_code(kind):
    """[0] cut present, [1] its kind."""
    return NO_CUT if kind is None else 1 | kind << 1


def one_case(rng):
    gap = rng.randrange(4)
    drop = rng.choice([0, 0x200, 0x800, 0x1000])
    ext = rng.choice([1, 2, 3, 5, 12, 64, 255])
    start = rng.randrange(0, 3800)
    ranges = []
    position = start
    for _ in range(rng.randrange(41)):
        position += rng.choice([1, 1, 1, 2, 3, 5])
        if position > 4095:
            break
        ranges.append(position)
    span = (ranges[-1] if ranges else start) + 6
    bounds = sorted(rng.sample(range(max(start - 5, 0), min(span, 4095)),
                               rng.randrange(7)))
    model = Extractor()
    model.boundaries = {b: rng.randrange(2) for b in bounds}
    # coarse levels in half the cases, so that peaks and valleys tie
    coarse = rng.random() < 0.5
    dets = []
    for r in ranges:
        if coarse:
            threshold = THRESHOLD
            level = threshold + 0x100 * rng.randrange(1, 24)
        else:
            threshold = THRESHOLD + rng.randrange(0, 0x400)
            level = threshold + rng.randrange(1, 0x1800)
        dets.append(Detection(range=r, level=level, threshold=threshold,
                              trigger_time=0, seq=0, azimuth=0))
    settings = {"GAP_R": gap, "SPLIT_DROP": drop, "EXT_R": ext}
    sweep = Sweep(seq=0, settings=settings, enabled=True, detections=dets)
    runs, new_cuts = model._runs(sweep)

    lines = ["C %x %x %x" % (gap, drop, ext)]
    lines += ["X %x %x" % (b, model.boundaries[b]) for b in bounds]
    lines += ["D %x %x %x" % (d.range, d.level, d.weight) for d in dets]
    for run in runs:
        peak_range, peak, _ = run.peak()
        new_cut = int(run.high_cut is not None and run.last in new_cuts)
        lines.append("R %x %x %x %x %x %x %x %x %x %x" % (
            run.first, run.last, len(run.cells), sum(w for _, _, w in run.cells),
            sum(w * r for r, _, w in run.cells), peak, peak_range,
            cut_code(run.low_cut), cut_code(run.high_cut), new_cut))
    lines.append("E")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=300)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        for _ in range(args.cases):
            out.write("\n".join(one_case(rng)) + "\n")


if __name__ == "__main__":
    main()
