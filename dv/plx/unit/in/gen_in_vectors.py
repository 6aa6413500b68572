#!/usr/bin/env python3
# =============================================================================
# gen_in_vectors.py : input unit stimulus and expected item stream
# =============================================================================
"""Write a record stream with register writes and, from the reference model,
the START, DET and END items and flushes that the input unit must issue.

Stimulus lines, one per beat or register write:

  B data last       one input beat
  W ctrl            CTRL write, applied once every earlier record is taken
  G gap             GAP_R write, applied the same way

Expected lines:

  S seq az time elapsed gap has_det
  D range level weight
  E incomplete
  F                 a flush
  N records errors sweeps
"""

import argparse
import random

from plxmodel import regs
from plxmodel.model import Extractor
from plxmodel.records import (FLAG_MERGED, FLAG_OVERFLOW, Detection, Raw,
                              StreamBuilder)

THRESHOLD = 4096


class Recorder(Extractor):
    """Model that logs the items of each enabled sweep and every flush."""

    def __init__(self):
        super().__init__(plot_max=8)
        self.log = []

    def _pass(self, sweep):
        dets = sweep.detections
        self.log.append("S %x %x %x %x %x %d" % (
            sweep.seq, sweep.azimuth, sweep.time, sweep.elapsed,
            sweep.settings["GAP_R"], 1 if dets else 0))
        for det in dets:
            self.log.append("D %x %x %x" % (det.range, det.level, det.weight))
        self.log.append("E %d" % int(sweep.incomplete))
        super()._pass(sweep)

    def _flush(self):
        self.log.append("F")
        super()._flush()


def cells(rng, count):
    ranges = sorted(rng.sample(range(0, 4096), count))
    return [(r, THRESHOLD + rng.randrange(1, 20000), THRESHOLD) for r in ranges]


def build(seed, sweeps):
    rng = random.Random(seed)
    model = Recorder()
    stim = []
    builder = StreamBuilder(seq=0xFFF0 + rng.randrange(8), azimuth=rng.randrange(1 << 16),
                            trigger_time=rng.randrange(1 << 40))

    def emit(records):
        for record in records:
            for data, last in record.beats():
                stim.append("B %x %d" % (data, last))
            model.record(record)

    def write_ctrl(value):
        stim.append("W %x" % value)
        model.write("CTRL", value)

    def write_gap(value):
        stim.append("G %x" % value)
        model.write("GAP_R", value)

    write_ctrl(regs.CTRL_ENABLE)
    for _ in range(sweeps):
        builder.records = []
        choice = rng.random()
        flags = 0
        if choice < 0.1:
            flags = FLAG_OVERFLOW
        elif choice < 0.2:
            flags = FLAG_MERGED
        summary = rng.random() > 0.15
        skip = rng.choice([0, 0, 0, 1, 3])
        count = rng.choice([0, 1, 2, 5, 12, 30])
        builder.advance(rng.randrange(1, 40))
        builder.sweep(cells(rng, count), flags=flags, summary=summary, skip=skip)
        records = list(builder.records)

        # input errors at random places in the sweep
        if rng.random() < 0.3 and records:
            where = rng.randrange(len(records))
            first = records[0]
            kind = rng.randrange(6)
            if kind == 0:
                bad = Raw([((0xF << 60), 0), (0, 0), (first.seq << 48, 1)])
            elif kind == 1:
                beats = first.beats()
                bad = Raw([beats[0], (beats[1][0], 1)])
            elif kind == 2:
                beats = first.beats()
                bad = Raw([beats[0], beats[1], (beats[2][0], 0), (0, 1)])
            elif kind == 3:
                bad = Detection(range=0, level=THRESHOLD + 5, threshold=THRESHOLD,
                                trigger_time=0, seq=first.seq, azimuth=0)
            elif kind == 4:
                bad = Detection(range=100, level=THRESHOLD, threshold=THRESHOLD,
                                trigger_time=0, seq=first.seq, azimuth=0)
            else:
                bad = Detection(range=5, level=THRESHOLD + 1, threshold=THRESHOLD,
                                trigger_time=0, seq=(first.seq - 1) & 0xFFFF, azimuth=0)
            records.insert(where if kind != 3 else max(where, 1), bad)

        # register writes before or inside the sweep
        cut = rng.randrange(len(records) + 1)
        emit(records[:cut])
        roll = rng.random()
        if roll < 0.1:
            write_ctrl(regs.CTRL_ENABLE | regs.CTRL_FLUSH)
        elif roll < 0.18:
            write_ctrl(0)
        elif roll < 0.26:
            write_ctrl(regs.CTRL_ENABLE)
        elif roll < 0.32:
            write_ctrl(regs.CTRL_FLUSH)
        elif roll < 0.4:
            write_gap(rng.randrange(4))
        emit(records[cut:])

    # a final summary of a fresh sequence ends the last sweep
    builder.records = []
    builder.sweep([], summary=True)
    emit(builder.records)

    counters = model.counters
    model.log.append("N %x %x %x" % (counters["CNT_RECORDS"], counters["CNT_INPUT_ERR"],
                                     counters["CNT_SWEEPS"]))
    return stim, model.log


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweeps", type=int, default=200)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()
    stim, expect = build(args.seed, args.sweeps)
    with open(args.stim, "w") as out:
        out.write("\n".join(stim) + "\n")
    with open(args.expect, "w") as out:
        out.write("\n".join(expect) + "\n")


if __name__ == "__main__":
    main()
