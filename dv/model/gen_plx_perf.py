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
from plxmodel import regs as plx_regs  # noqa: E402

# Sweeps per case, so that both lengths run in a few seconds
SWEEPS = {64: 24, 4096: 9}

# Walk case: every fourth cell of a short sweep, each cut from the next by
# the extent limit, so that every open plot has a live boundary above it.
# The sweep without plots keeps one target near its end, well above the
# plots, so that it starts at that record and its pass is under way when its
# summary arrives and FLUSH is written.
WALK_LENGTH = 1040
WALK_PLOTS  = 256
WALK_MARK   = WALK_LENGTH - 4
WALK_SWEEPS = 9
WALK_PERIOD = 3
WALK_REGS   = {"GAP_R": 3, "EXT_R": 1}
WALK_SNR    = 30
WALK_OFFSET = 5.0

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
    c.params["cells"] = length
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


def walk_case(seed):
    # Two sweeps open a plot on every fourth cell, up to PLOT_MAX, with a live
    # boundary between each pair. The third sweep holds only the mark, so its
    # pass walks every open plot after the sweep's last record, and the
    # testbench writes FLUSH on its summary, so that the flush of the same
    # plots follows the walk while the next sweep's records wait.
    c = Case("plx_perf_walk", seed)
    c.params["flush_every"] = WALK_PERIOD
    c.params["sweeps"] = WALK_SWEEPS
    c.params["cells"] = WALK_LENGTH
    c.configure(mode=regs.CA, n=8, p=4, g=0, m=1, length=WALK_LENGTH,
                scalars=offsets(ca=WALK_OFFSET))
    c.sync()

    for sweep in range(WALK_SWEEPS):
        if sweep >= 2:
            c.model.stim_wait(sweep - 2)
        if sweep % WALK_PERIOD == WALK_PERIOD - 1:
            cells = [(WALK_MARK, WALK_SNR)]
        else:
            cells = [(4 * plot, WALK_SNR) for plot in range(WALK_PLOTS)]
        i, q = c.scene(WALK_LENGTH, targets=cells)
        c.sweep(i, q, azim=0x100 + sweep, lead_gap=1)
    return c


def write_settings(outdir):
    """plx_regs.txt of the walk case, as the chained testbench reads it."""
    with open(os.path.join(outdir, "plx_regs.txt"), "w") as out:
        out.write("# extractor settings of the walk case, written by gen_plx_perf.py\n")
        for field, value in WALK_REGS.items():
            out.write("%-10s %03x %08x\n" % (field, plx_regs.FIELDS[field][0], value))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=[str(length) for length in sorted(SWEEPS)] + ["walk"])
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.case == "walk":
        walk_case(args.seed).write(args.outdir)
        write_settings(args.outdir)
    else:
        dense_case(int(args.case), args.seed).write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
