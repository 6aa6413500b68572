#!/usr/bin/env python3
# =============================================================================
# cmap_stats.py : map-only false alarms against the closed form
# =============================================================================
import argparse
import os
import sys

import numpy as np
from scipy.stats import norm

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))

from cmapmodel import arith         # noqa: E402
from pkmodel.arith import levels    # noqa: E402

MEDIAN_POWER = 2.0 ** 20


def closed_form(offset, sigma, k_reg, groups):
    """Pfa of a cell against m + OFFSET once the map has converged."""
    gain = 2.0 ** -k_reg
    spread = sigma * np.sqrt(1.0 + gain / (groups * (2.0 - gain)))
    return norm.sf(offset / spread)


def run(seed, sigma_ln, k_reg, groups, offset, bins, cells, warmup, scans):
    """Hits per map cell over the measured scans, and trials per map cell."""
    rng = np.random.default_rng(seed)
    entries = np.zeros((bins, cells), dtype=np.int64)
    count = 0
    hits = np.zeros((bins, cells), dtype=np.int64)
    for scan in range(warmup + scans):
        z = rng.standard_normal((groups, bins, cells))
        power = np.maximum(np.rint(MEDIAN_POWER * np.exp(sigma_ln * z)), 1).astype(np.int64)
        level = levels(power.ravel()).reshape(power.shape)
        if scan >= warmup:
            threshold = arith.threshold(entries, offset)
            hits += (level > threshold[None, :, :]).sum(axis=0)
        sample = arith.scan_sample(level.sum(axis=0), groups)
        if count == 0:
            entries = sample
        else:
            entries = arith.update_entry(entries, sample, arith.gain_shift(k_reg, count))
        count = arith.new_count(count, False)
    return hits, groups * scans


def main(argv=None):
    parser = argparse.ArgumentParser(description="Map-only false alarms at RS = 0.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sigma", type=float, default=0.7, help="lognormal sigma (natural log)")
    parser.add_argument("--k", type=int, default=3)
    parser.add_argument("--groups", type=int, default=2)
    parser.add_argument("--offset", type=float, default=2.0, help="OFFSET in log2 units")
    parser.add_argument("--bins", type=int, default=32)
    parser.add_argument("--cells", type=int, default=256)
    parser.add_argument("--warmup", type=int, default=64)
    parser.add_argument("--scans", type=int, default=24)
    args = parser.parse_args(argv)

    offset = int(round(args.offset * 1024))
    sigma = 1024.0 * args.sigma / np.log(2.0)
    hits, trials = run(args.seed, args.sigma, args.k, args.groups, offset,
                       args.bins, args.cells, args.warmup, args.scans)

    # map cells are independent of each other, the scans of one are not
    per_cell = hits.ravel() / trials
    measured = per_cell.mean()
    error = per_cell.std(ddof=1) / np.sqrt(per_cell.size)
    expected = closed_form(offset, sigma, args.k, args.groups)
    within = abs(measured - expected) <= 3 * error
    print("cells %d  K %d  g %d  sigma %.3f  OFFSET %.3f" % (
        hits.size * trials, args.k, args.groups, args.sigma, args.offset))
    print("measured Pfa %.5f  closed form %.5f  standard error %.5f  %s" % (
        measured, expected, error, "within 3 SE" if within else "OUTSIDE 3 SE"))
    return 0 if within else 1


if __name__ == "__main__":
    sys.exit(main())
