#!/usr/bin/env python3
# =============================================================================
# gen_asc_vectors.py : association unit vectors from the extractor model
# =============================================================================
"""Writes the item stream seen by pk_plx_asc and the plots it must close.

The plot extractor model is run on a scene, and every pass is recorded as
the run builder would present it. One item a line, fields in hex:

  P <plot_max>
  S <seq> <az> <time> <elapsed> <gap_r> <gap_az> <drop> <ext_az> <min_cells> <min_sweeps>
  B <pos> <kind>                   live boundary at the sweep start, in order
  R <lo> <hi> <cells> <sw> <swr> <peak> <peak_range> <cut_lo> <cut_hi> <new_cut>
  E <incomplete>
  F                                 flush
  C <n> <sw> <swr> <swa> <rmin> <rmax> <first> <az_first> <last> <az_last>
    <peak> <peak_range> <peak_az> <time> <flags> <min_cells> <min_sweeps>
  X <plot_full> <open>              counts at the end
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "..", "model"))

from plxmodel import model as pm          # noqa: E402
from plxmodel import regs, scenes         # noqa: E402
from plxmodel.records import StreamBuilder  # noqa: E402

MASK52 = (1 << 52) - 1


class Recorder(pm.Extractor):
    """The model, with every pass and flush written down as unit items."""

    def __init__(self, plot_max):
        super().__init__(plot_max)
        self.lines = ["P %x" % plot_max]
        self.captured = None

    def _runs(self, sweep):
        self.captured = super()._runs(sweep)
        return self.captured

    def _pass(self, sweep):
        live = sorted(self.boundaries.items())
        super()._pass(sweep)
        runs, new_cuts = self.captured
        cfg = sweep.settings
        self.lines.append("S %x %x %x %x %x %x %x %x %x %x" % (
            sweep.seq, sweep.azimuth, sweep.time, sweep.elapsed,
            cfg["GAP_R"], cfg["GAP_AZ"], cfg["SPLIT_DROP"], cfg["EXT_AZ"],
            cfg["MIN_CELLS"], cfg["MIN_SWEEPS"]))
        for pos, kind in live:
            self.lines.append("B %x %x" % (pos, kind))
        for run in runs:
            r_peak, peak, _ = run.peak()
            new_cut = int(run.high_cut is not None and new_cuts.get(run.last) == run.high_cut)
            self.lines.append("R %x %x %x %x %x %x %x %x %x %x" % (
                run.first, run.last, len(run.cells),
                sum(w for _, _, w in run.cells),
                sum(w * r for r, _, w in run.cells), peak, r_peak,
                cut(run.low_cut), cut(run.high_cut), new_cut))
        self.lines.append("E %x" % int(sweep.incomplete))

    def _flush(self):
        self.lines.append("F")
        super()._flush()

    def _close(self, plot, flags, sweep):
        super()._close(plot, flags, sweep)
        s = self.sweep_settings
        self.lines.append("C " + " ".join("%x" % v for v in (
            plot.count, plot.sum_w, plot.sum_wr, plot.sum_wa & MASK52,
            plot.range_min, plot.range_max, plot.first, plot.azimuth_first,
            plot.last, plot.azimuth_last, plot.peak, plot.peak_range,
            plot.peak_azimuth, plot.peak_time, plot.flags,
            s["MIN_CELLS"], s["MIN_SWEEPS"])))


def cut(kind):
    return 0 if kind is None else 1 | (kind << 1)


def play(records, settings, plot_max, events=(), enable=True):
    """Runs the model; the unit's close queue is taken never to fill."""
    model = Recorder(plot_max)
    for name, value in settings.items():
        model.write(name, value)
    if enable:
        model.write("CTRL", regs.CTRL_ENABLE)
    events = sorted(events, key=lambda e: e[0])
    for index, record in enumerate(records):
        while events and events[0][0] == index:
            _, _, name, value = events.pop(0)
            if name == "IDLE":
                model.stall_input()
            elif name != "SINK":
                model.write(name, value)
        model.beats(record.beats())
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    model.lines.append("X %x %x" % (model.counters["CNT_PLOT_FULL"], model.open_count))
    return model.lines


# -----------------------------------------------------------------------------
# Random scenes
# -----------------------------------------------------------------------------
def random_scene(seed, sweeps=60, plot_max=256, cells=512):
    """Targets that wander, fade, touch and part, with random settings."""
    rng = random.Random(seed)
    base = scenes.BASE
    build = StreamBuilder(seq=rng.randrange(1 << 16), azimuth=rng.randrange(1 << 16),
                          trigger_time=rng.randrange(1 << 40), cells=cells)
    scenes.lead_in(build)
    targets = []
    for sweep in range(sweeps):
        if rng.random() < 0.3 or not targets:
            targets.append([rng.randrange(cells - 40), rng.randrange(1, 12),
                            rng.uniform(1.0, 6.0), rng.randrange(4, 40)])
        hits = {}
        for target in targets:
            if target[3] <= 0 or rng.random() < 0.1:
                continue
            target[0] = max(0, min(cells - 20, target[0] + rng.choice((-1, 0, 0, 1))))
            for k in range(target[1]):
                if rng.random() < 0.85:
                    level = base + scenes.q610(max(0.1, target[2] + rng.uniform(-1.5, 1.5)))
                    r = target[0] + k
                    hits[r] = max(hits.get(r, 0), min(level, 0xFFFF))
            target[3] -= 1
        targets = [t for t in targets if t[3] > 0]
        skip = 1 if rng.random() < 0.05 else 0
        build.sweep([(r, hits[r], base) for r in sorted(hits)],
                    flags=1 if rng.random() < 0.05 else 0, skip=skip)
        build.advance(rng.choice((32, 64, -16, 4000)))
    for _ in range(3):
        build.sweep([]).advance(64)
    settings = scenes.settings(GAP_R=rng.randrange(4), GAP_AZ=rng.randrange(4),
                               SPLIT_DROP=rng.choice((0, scenes.q610(0.5), scenes.q610(1.0))),
                               EXT_R=rng.choice((255, 12, 6)),
                               EXT_AZ=rng.choice((255, 8, 4)),
                               MIN_CELLS=rng.randrange(1, 4), MIN_SWEEPS=rng.randrange(1, 3))
    return build.records, settings, plot_max


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scene", required=True,
                        help="a scene name, or random_<seed>[_<plot_max>]")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.scene.startswith("random_"):
        parts = args.scene.split("_")[1:]
        seed = int(parts[0])
        plot_max = int(parts[1]) if len(parts) > 1 else 256
        records, settings, plot_max = random_scene(seed, plot_max=plot_max)
        lines = play(records, settings, plot_max)
    else:
        scene = scenes.SCENES[args.scene]()
        lines = play(scene.records, scene.settings, scene.plot_max, scene.events,
                     scene.enable)

    with open(args.out, "w") as f:
        f.write("# %s, generated by gen_asc_vectors.py from the extractor model\n" % args.scene)
        for line in lines:
            f.write(line + "\n")


if __name__ == "__main__":
    main()
