#!/usr/bin/env python3
# =============================================================================
# gen_plx_perf.py : dense detector cases for the extractor rate run
# =============================================================================
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pkmodel import regs  # noqa: E402
from pkmodel.case import Case  # noqa: E402
from pkmodel.cases import offsets  # noqa: E402

# Sweeps per case, so that both lengths run in a few seconds
SWEEPS = {64: 24, 4096: 9}

FLUSH_EVERY = 4
TARGET_SNR  = 20
CA_OFFSET   = 1.0

# Target cells in each group of four
SPARSE = (1,)
DENSE  = (0, 1, 2)


def targets(length, cells):
    return [(base + cell, TARGET_SNR) for base in range(0, length, 4) for cell in cells]


def dense_case(length, seed):
    # One target in every fourth cell gives L/4 runs per sweep, each kept
    # apart from the next by more than GAP_R, so that successive sweeps open
    # as many plots as the extractor holds. The testbench writes FLUSH after
    # every FLUSH_EVERY summaries, and the sweep after it has three targets in
    # every four cells, so that records arrive while the flush holds the input.
    c = Case("plx_perf_%d" % length, seed)
    c.params["flush_every"] = FLUSH_EVERY
    c.params["sweeps"] = SWEEPS[length]
    c.configure(mode=regs.CA, n=8, p=4, g=0, m=1, length=length,
                scalars=offsets(ca=CA_OFFSET))
    c.sync()

    # Every sweep waits for the last decision of the one two before it, which
    # frees its bank, so the detector runs its sweeps back to back.
    for sweep in range(SWEEPS[length]):
        if sweep >= 2:
            c.model.stim_wait(sweep - 2)
        cells = DENSE if sweep > 0 and sweep % FLUSH_EVERY == 0 else SPARSE
        i, q = c.scene(length, targets=targets(length, cells))
        c.sweep(i, q, azim=0x100 + sweep, lead_gap=1)
    return c


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("length", type=int, choices=sorted(SWEEPS))
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    dense_case(args.length, args.seed).write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
