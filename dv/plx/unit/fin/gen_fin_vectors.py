#!/usr/bin/env python3
# =============================================================================
# gen_fin_vectors.py : closed plots and expected plot records
# =============================================================================
"""Write closed plots and their expected records for the pk_plx_fin testbench.

Every line holds hexadecimal fields after a one-letter tag.

  P lost min_cells min_sweeps flags store reported beat0 .. beat4
  E

The expected records follow the centroid, qualification and record rules of
the Papakura Plot Extractor Interface Specification, Sections 5.2 to 5.4.
"""

import argparse
import random

# -----------------------------------------------------------------------------
# Store entry, lowest field first
# -----------------------------------------------------------------------------
STORE_FIELDS = (
    ("cells", 20), ("sum_w", 36), ("sum_wr", 48), ("sum_wa", 52),
    ("range_min", 12), ("range_max", 12), ("first", 16), ("azimuth_first", 16),
    ("last", 16), ("azimuth_last", 16), ("peak", 16), ("peak_range", 12),
    ("peak_azimuth", 16), ("peak_time", 64), ("valley", 1), ("valley_level", 16),
    ("flags", 8),
)
STORE_W = sum(width for _, width in STORE_FIELDS)

SEQ_MOD = 1 << 16
AC_MOD = 1 << 20
SW_MAX = (1 << 36) - 1
LOST_MAX = 0xFFFF
TYPE_PLOT = 3


def pack_store(plot):
    word = 0
    shift = 0
    for name, width in STORE_FIELDS:
        word |= (plot[name] & ((1 << width) - 1)) << shift
        shift += width
    return word


# -----------------------------------------------------------------------------
# Reference arithmetic
# -----------------------------------------------------------------------------
def range_centroid(sum_wr, sum_w):
    return (32 * sum_wr + sum_w) // (2 * sum_w)


def azimuth_offset(sum_wa, sum_w):
    magnitude = (32 * abs(sum_wa) + sum_w) // (2 * sum_w)
    return -magnitude if sum_wa < 0 else magnitude


def record_beats(plot, queue, pseq, lost):
    spanned = (plot["last"] - plot["first"]) % SEQ_MOD + 1
    flags = plot["flags"] | queue["flags"]
    rc = range_centroid(plot["sum_wr"], plot["sum_w"])
    ac = (16 * plot["azimuth_first"] + azimuth_offset(plot["sum_wa"], plot["sum_w"])) % AC_MOD
    beat0 = (TYPE_PLOT << 60 | flags << 52 | (pseq % SEQ_MOD) << 36 | lost << 20
             | plot["cells"])
    beat1 = rc << 48 | ac << 28 | plot["range_min"] << 16 | plot["range_max"]
    beat2 = (plot["azimuth_first"] << 48 | plot["azimuth_last"] << 32
             | plot["peak"] << 16 | plot["peak_range"])
    beat3 = (plot["peak_azimuth"] << 48 | (spanned & 0xFF) << 40
             | min(plot["sum_w"], SW_MAX))
    beat4 = plot["peak_time"]
    return [beat0, beat1, beat2, beat3, beat4]


# -----------------------------------------------------------------------------
# Plots
# -----------------------------------------------------------------------------
def base_plot(rng):
    first = rng.randrange(SEQ_MOD)
    spanned = rng.randint(1, 20)
    range_min = rng.randrange(4000)
    return {
        "cells": rng.randint(1, 300),
        "range_min": range_min,
        "range_max": min(4095, range_min + rng.randrange(64)),
        "first": first,
        "last": (first + spanned - 1) % SEQ_MOD,
        "azimuth_first": rng.randrange(SEQ_MOD),
        "azimuth_last": rng.randrange(SEQ_MOD),
        "peak": rng.randrange(1 << 16),
        "peak_range": rng.randrange(4096),
        "peak_azimuth": rng.randrange(SEQ_MOD),
        "peak_time": rng.randrange(1 << 64),
        "valley": rng.randrange(2),
        "valley_level": rng.randrange(1 << 16),
        "flags": rng.randrange(1 << 5),
    }


def cell_plot(rng):
    """Sums of a plot built from cells, as the pass would hold them."""
    plot = base_plot(rng)
    sum_w = sum_wr = sum_wa = 0
    cells = rng.randint(1, 40)
    for _ in range(cells):
        weight = rng.randint(1, 65535)
        sum_w += weight
        sum_wr += weight * rng.randint(plot["range_min"], plot["range_max"])
        sum_wa += weight * rng.randint(-40, 40)
    plot.update(cells=cells, sum_w=sum_w, sum_wr=sum_wr, sum_wa=sum_wa)
    return plot


def tie_plot(rng):
    """Centroids exactly half-way between two codes."""
    plot = base_plot(rng)
    unit = rng.randint(1, 1 << 20)
    plot["sum_w"] = 32 * unit
    plot["sum_wr"] = (2 * rng.randrange(4095 * 16) + 1) * unit
    plot["sum_wa"] = rng.choice((-1, 1)) * (2 * rng.randrange(16 * 32000) + 1) * unit
    return plot


def extreme_plot(rng):
    """Largest sums and offsets the widths allow."""
    plot = base_plot(rng)
    sum_w = rng.choice((SW_MAX, SW_MAX - rng.randrange(1 << 20), 1, 2, 3,
                        rng.randrange(1, 1 << 36)))
    plot["sum_w"] = sum_w
    plot["sum_wr"] = rng.choice((sum_w * 4095, 0, rng.randrange(sum_w * 4095 + 1)))
    plot["sum_wa"] = rng.choice((-32768 * sum_w, 32767 * sum_w, -sum_w, 0,
                                 rng.randrange(-32768 * sum_w, 32767 * sum_w + 1)))
    plot["cells"] = rng.choice((1, (1 << 20) - 1, rng.randrange(1 << 20)))
    plot["azimuth_first"] = rng.choice((0, 1, 0xFFFF, 0xFFFE, plot["azimuth_first"]))
    return plot


def queue_entry(rng, plot):
    spanned = (plot["last"] - plot["first"]) % SEQ_MOD + 1
    near_cells = max(1, min(255, plot["cells"] + rng.choice((-1, 0, 0, 1))))
    near_sweeps = max(1, min(16, spanned + rng.choice((-1, 0, 0, 1))))
    lost = rng.choice((0, 0, 0, 1, rng.randrange(100), LOST_MAX, LOST_MAX - 1))
    return {
        "lost": lost,
        "min_cells": rng.choice((1, 1, near_cells, rng.randint(1, 255))),
        "min_sweeps": rng.choice((1, 1, near_sweeps, rng.randint(1, 16))),
        "flags": rng.choice((0, 0, 1 << 3, 1 << 4, 3 << 3)),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plots", type=int, default=2000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    pseq = 0
    carry = 0
    lines = []
    for index in range(args.plots):
        kind = rng.random()
        if kind < 0.5:
            plot = cell_plot(rng)
        elif kind < 0.75:
            plot = tie_plot(rng)
        else:
            plot = extreme_plot(rng)
        queue = queue_entry(rng, plot)
        spanned = (plot["last"] - plot["first"]) % SEQ_MOD + 1
        reported = plot["cells"] >= queue["min_cells"] and spanned >= queue["min_sweeps"]
        lost = min(LOST_MAX, carry + queue["lost"])
        beats = [0] * 5
        if reported:
            beats = record_beats(plot, queue, pseq, lost)
            pseq += 1
            carry = 0
        else:
            carry = lost
        lines.append("P %x %x %x %x %s %d %s" % (
            queue["lost"], queue["min_cells"], queue["min_sweeps"], queue["flags"],
            "%0*x" % ((STORE_W + 3) // 4, pack_store(plot)), int(reported),
            " ".join("%016x" % beat for beat in beats)))
    lines.append("E")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
