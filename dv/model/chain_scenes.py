#!/usr/bin/env python3
# =============================================================================
# chain_scenes.py : radar scenes for the detector and extractor chain
# =============================================================================
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pkmodel import regs, stimulus  # noqa: E402
from pkmodel.case import NOISE, Case  # noqa: E402
from pkmodel.cases import (ACCAD, ACOSD, BWD, CA, FWD, GO, OS, SCENE_SCALE,  # noqa: E402
                           censor_constants, offsets)
from plxmodel.model import Extractor  # noqa: E402
from plxmodel.plot import FLAG_NAMES  # noqa: E402
from plxmodel.records import Detection, Summary  # noqa: E402
from plxmodel import regs as plx_regs  # noqa: E402
from plxmodel.scene import Target  # noqa: E402

# =============================================================================
# Scene seeds
# =============================================================================
# scene                  seed
SEEDS = {
    "chain_extended":      5101,
    "chain_split_pair":    5102,
    "chain_merge_bridge":  5108,
    "chain_azimuth_wrap":  5103,
    "chain_sea_edge":      5104,
    "chain_clutter_patch": 5105,
    "chain_long_target":   5106,
    "chain_dense":         5107,
    "chain_held_link":     5109,
}

# =============================================================================
# Extractor settings
# =============================================================================
# Written over APB before ENABLE. A scene left out runs at the reset values.
SETTINGS = {
    "chain_extended":      {"GAP_R": 2, "MIN_CELLS": 4, "MIN_SWEEPS": 2},
    "chain_split_pair":    {"SPLIT_DROP": 0x0600, "GAP_AZ": 1},
    "chain_merge_bridge":  {"GAP_R": 0, "SPLIT_DROP": 0, "GAP_AZ": 3},
    "chain_azimuth_wrap":  {"GAP_AZ": 4, "MIN_SWEEPS": 2},
    "chain_sea_edge":      {"GAP_R": 0, "MIN_CELLS": 3},
    "chain_clutter_patch": {"EXT_R": 4, "MIN_CELLS": 2},
    "chain_long_target":   {"EXT_AZ": 16, "MIN_SWEEPS": 3},
    "chain_dense":         {"GAP_R": 3, "EXT_R": 32, "SPLIT_DROP": 0, "MIN_CELLS": 8},
    "chain_held_link":     {"GAP_AZ": 3, "MIN_CELLS": 2},
}


# repetition intervals and range gate in cycles for L = 128
STAGGER = (1700, 1850, 1600)
RANGE_GATE = 60

# =============================================================================
# Scene drawing
# =============================================================================
class Clutter:
    """Clutter of one kind over the sweep, with an edge and a patch in dB."""

    def __init__(self, kind="gaussian", shape=None, edge=None, patch=None):
        self.kind = kind
        self.shape = shape
        self.edge = edge
        self.patch = patch
        if kind == "gaussian":
            self.mean_power = NOISE
        else:
            sample = stimulus.clutter_amplitude(np.random.default_rng(0), 20000, kind, shape,
                                                SCENE_SCALE)
            self.mean_power = float(np.mean(np.abs(sample) ** 2))

    def draw(self, rng, length):
        if self.kind == "gaussian":
            z = stimulus.gaussian(rng, length, NOISE)
        else:
            z = stimulus.clutter_amplitude(rng, length, self.kind, self.shape, SCENE_SCALE)
        if self.edge is not None:
            z = stimulus.edge(z, self.edge[0], self.edge[1])
        if self.patch is not None:
            first, last, step_db = self.patch
            z[first:last + 1] *= 10.0 ** (step_db / 20.0)
        return z


class Onset(Target):
    """A target that appears at full level from azimuth tag `azimuth` on."""

    def gain(self, azimuth):
        return 1.0 if (azimuth - self.azimuth) & 0xFFFF < 0x8000 else 0.0


def draw_sweep(case, length, azimuth, clutter, targets):
    """I and Q of one sweep, targets scaled by their beam gain at azimuth.

    Target SNR is taken against the mean clutter power outside any edge or
    patch, and Swerling 2 targets draw a new power in every cell and sweep.
    """
    z = clutter.draw(case.rng, length)
    returns = []
    for target in targets:
        gain = target.gain(azimuth)
        if gain < 1e-3:
            continue
        for cell, db in target.cells():
            if 0 <= cell < length:
                power = clutter.mean_power * stimulus.db(target.snr_db + db) * gain
                returns.append((cell, stimulus.target_amplitude(case.rng, power, target.swerling)))
    return stimulus.quantize(stimulus.add_targets(z, returns))


def scan(case, length, tags, clutter, targets, trig=None, integration=1):
    """Send one group per `integration` tags, throttled on free banks.

    trig maps a sweep index to the trigger kind of its header ('pulse',
    'beat' or None for a missed trigger); 'pulse' is the default.
    """
    trig = trig or {}
    for first in range(0, len(tags), integration):
        sweeps = [draw_sweep(case, length, tag, clutter, targets)
                  for tag in tags[first:first + integration]]
        kind = trig.get(first // integration, "pulse")
        case.group(sweeps, azim=tags[first], trig=kind)


def staggered(case, length, tags, clutter, targets, intervals, gate, trig=None):
    """Send one sweep per tag on a staggered repetition interval.

    Each sweep waits out the dead time left by the previous interval, then
    takes its trigger ('pulse', 'beat' or None for a missed one) and the
    range gate before its header.
    """
    model = case.model
    trig = trig or {}
    dead = 0
    for index, tag in enumerate(tags):
        i, q = draw_sweep(case, length, tag, clutter, targets)
        kind = trig.get(index, "pulse")
        model.gap(dead)
        if kind == "pulse":
            model.trig_pulse()
            model.gap(gate - 1)
        else:
            model.gap(gate)
        model.header(tag, trig=(kind == "beat"))
        for k in range(length):
            model.sample(int(i[k]), int(q[k]), tlast=(k == length - 1))
        dead = intervals[index % len(intervals)] - gate - 2 * (length + 1)
        assert dead > 0


def tags_from(start, step, count):
    return [(start + k * step) & 0xFFFF for k in range(count)]


def finish(case):
    model = case.model
    case.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_RPT_DROP, regs.CNT_PROTO,
                 regs.SUM_FLAGS):
        model.read(addr)
    return case


# =============================================================================
# Scenes
# =============================================================================
def chain_extended(seed):
    """Three fluctuating targets of 3 to 8 cells over several sweeps, OS detection."""
    c = Case("chain_extended", seed)
    length = 256
    c.configure(mode=OS, n=32, p=16, g=2, kos=24, m=1, length=length,
                scalars=offsets(os_=2.5))
    c.sync()
    targets = [Target(cell=60, azimuth=0x0300, snr_db=28.0, extent=5, beamwidth=320, swerling=2),
               Target(cell=140, azimuth=0x0480, snr_db=30.0, extent=8, beamwidth=400, swerling=2),
               Target(cell=215, azimuth=0x0380, snr_db=26.0, extent=3, beamwidth=256, swerling=2)]
    scan(c, length, tags_from(0x0000, 0x40, 28), Clutter(), targets)
    return finish(c)


def chain_split_pair(seed):
    """Two targets with a valley between them in range, and a crossing pair in azimuth."""
    c = Case("chain_split_pair", seed)
    length = 192
    c.configure(mode=OS, n=32, p=16, g=2, kos=24, m=1, length=length,
                scalars=offsets(os_=2.5))
    c.sync()
    valley = (0.0, 0.0, 0.0, 0.0, -10.0, -10.0, 0.0, 0.0, 0.0, 0.0)
    targets = [Target(cell=50, azimuth=0x0200, snr_db=32.0, profile=valley, beamwidth=400),
               Target(cell=120, azimuth=0x0180, snr_db=30.0, extent=4, beamwidth=260),
               Target(cell=122, azimuth=0x0400, snr_db=30.0, extent=4, beamwidth=260)]
    scan(c, length, tags_from(0x0000, 0x40, 24), Clutter(), targets)
    return finish(c)


def chain_merge_bridge(seed):
    """Two targets joined in range by a third that rises later in the scan."""
    c = Case("chain_merge_bridge", seed)
    length = 128
    c.configure(mode=OS, n=32, p=16, g=2, kos=24, m=1, length=length,
                scalars=offsets(os_=2.5))
    c.sync()
    targets = [Target(cell=50, azimuth=0x0200, snr_db=30.0, extent=3, beamwidth=700),
               Target(cell=56, azimuth=0x0200, snr_db=30.0, extent=3, beamwidth=700),
               Onset(cell=53, azimuth=0x0180, snr_db=32.0, extent=3),
               Target(cell=95, azimuth=0x0100, snr_db=28.0, extent=2, beamwidth=400),
               Target(cell=99, azimuth=0x0380, snr_db=28.0, extent=2, beamwidth=400)]
    scan(c, length, tags_from(0x0000, 0x40, 18), Clutter(), targets)
    return finish(c)


def chain_azimuth_wrap(seed):
    """A target across azimuth 0 on staggered triggers, some missed, GO detection."""
    c = Case("chain_azimuth_wrap", seed)
    length = 128
    c.configure(mode=GO, n=16, p=8, g=2, m=1, length=length, scalars=offsets(go=3.0))
    c.sync()
    targets = [Target(cell=40, azimuth=0x0000, snr_db=28.0, extent=4, beamwidth=480, swerling=2),
               Target(cell=95, azimuth=0xFE00, snr_db=25.0, extent=2, beamwidth=300, swerling=2)]
    trig = {6: None, 9: "beat", 10: None, 13: "beat"}
    staggered(c, length, tags_from(0xFA00, 0x80, 20), Clutter(), targets, STAGGER, RANGE_GATE,
              trig=trig)
    return finish(c)


def chain_sea_edge(seed):
    """Lognormal sea clutter with a 10 dB edge, GO then ACOSD after a reprogram."""
    c = Case("chain_sea_edge", seed)
    length = 256
    clutter = Clutter("lognormal", 0.355, edge=(128, 10.0))
    targets = [Target(cell=100, azimuth=0x0200, snr_db=22.0, extent=4, beamwidth=400, swerling=2),
               Target(cell=132, azimuth=0x0300, snr_db=30.0, extent=5, beamwidth=400, swerling=2),
               Target(cell=190, azimuth=0x0400, snr_db=32.0, extent=3, beamwidth=400, swerling=2)]
    tags = tags_from(0x0000, 0x40, 24)

    # GO over the first half of the scan
    c.configure(mode=GO, n=24, p=16, g=2, m=1, length=length, scalars=offsets(go=2.5))
    c.sync()
    scan(c, length, tags[:12], clutter, targets)

    # the scan goes on under ACOSD with the committed lognormal constants
    c.sync()
    c.configure(mode=ACOSD, direction=FWD, n=24, p=16, g=2, kos=18, m=1, length=length,
                scalars=offsets(), tables=censor_constants(ACOSD, FWD, 24, 16, "lognormal", 0.355))
    c.sync()
    scan(c, length, tags[12:], clutter, targets)
    return finish(c)


def chain_clutter_patch(seed):
    """Weibull clutter with a 12 dB patch, ACCAD backward, M = 2."""
    c = Case("chain_clutter_patch", seed)
    length = 320
    clutter = Clutter("weibull", 1.5, patch=(140, 200, 12.0))
    targets = [Target(cell=80, azimuth=0x0300, snr_db=24.0, extent=4, beamwidth=500, swerling=2),
               Target(cell=165, azimuth=0x0400, snr_db=34.0, extent=6, beamwidth=500, swerling=2),
               Target(cell=260, azimuth=0x0500, snr_db=26.0, extent=3, beamwidth=500, swerling=2)]
    c.configure(mode=ACCAD, direction=BWD, n=36, p=24, g=2, kos=27, m=2, length=length,
                scalars=offsets(), tables=censor_constants(ACCAD, BWD, 36, 24, "weibull", 1.5))
    c.sync()
    scan(c, length, tags_from(0x0000, 0x40, 32), clutter, targets, integration=2)
    return finish(c)


def chain_long_target(seed):
    """A fixed target over more sweeps than EXT_AZ, CA at L = 64."""
    c = Case("chain_long_target", seed)
    length = 64
    c.configure(mode=CA, n=16, p=8, g=2, m=1, length=length, scalars=offsets(ca=3.0))
    c.sync()
    targets = [Target(cell=20, azimuth=0x2000, snr_db=30.0, extent=2, beamwidth=1 << 20),
               Target(cell=45, azimuth=0x0500, snr_db=25.0, extent=1, beamwidth=900, swerling=2)]
    scan(c, length, tags_from(0x0000, 0x40, 72), Clutter(), targets)
    return finish(c)


def chain_dense(seed):
    """Sweeps of detections in most cells and a saturated group, L = 512, M = 2.

    Every other cell is strong, so runs bridge the gaps and are cut at
    EXT_R, and the detection records arrive at the detector's full rate.
    """
    c = Case("chain_dense", seed)
    length = 512
    c.configure(mode=OS, n=16, p=8, g=0, kos=8, m=2, length=length,
                scalars=offsets(os_=1.0, edge_extra=0.0))
    c.sync()
    comb = tuple(0.0 if k % 2 == 0 else -40.0 for k in range(length - 16))
    targets = [Target(cell=8, azimuth=0x0100, snr_db=20.0, profile=comb, beamwidth=1 << 20)]
    scan(c, length, tags_from(0x0100, 0x40, 8), Clutter(), targets, integration=2)

    # full scale in every other cell of two sweeps clips the integration
    full_i, full_q = stimulus.full_scale(length)
    sweeps = []
    for tag in (0x0300, 0x0340):
        i, q = draw_sweep(c, length, tag, Clutter(), targets)
        i[100:300:2] = full_i[100:300:2]
        q[100:300:2] = full_q[100:300:2]
        sweeps.append((i, q))
    c.group(sweeps, azim=0x0300)
    scan(c, length, tags_from(0x0380, 0x40, 6), Clutter(), targets, integration=2)
    return finish(c)


def chain_held_link(seed):
    """Four targets in every sweep for the run with the link held, OS at L = 128.

    The case is written for a report sink that is not always ready, so the
    detector's drop counts and OVERFLOW flags are not checked against the
    detector model.
    """
    c = Case("chain_held_link", seed, sink_ready_pct=50)
    length = 128
    c.configure(mode=OS, n=32, p=16, g=2, kos=24, m=1, length=length,
                scalars=offsets(os_=2.5))
    c.sync()
    targets = [Target(cell=30, azimuth=0x0000, snr_db=30.0, extent=4, beamwidth=1 << 20),
               Target(cell=60, azimuth=0x0600, snr_db=28.0, extent=6, beamwidth=900, swerling=2),
               Target(cell=85, azimuth=0x0400, snr_db=30.0, extent=3, beamwidth=700, swerling=2),
               Target(cell=105, azimuth=0x0900, snr_db=26.0, extent=5, beamwidth=900, swerling=2)]
    scan(c, length, tags_from(0x0000, 0x40, 48), Clutter(), targets)
    return finish(c)


SCENES = {
    "chain_extended": chain_extended,
    "chain_split_pair": chain_split_pair,
    "chain_merge_bridge": chain_merge_bridge,
    "chain_azimuth_wrap": chain_azimuth_wrap,
    "chain_sea_edge": chain_sea_edge,
    "chain_clutter_patch": chain_clutter_patch,
    "chain_long_target": chain_long_target,
    "chain_dense": chain_dense,
    "chain_held_link": chain_held_link,
}
assert sorted(SCENES) == sorted(SEEDS)
assert set(SETTINGS) <= set(SCENES)
assert all(name in plx_regs.FIELDS for values in SETTINGS.values() for name in values)


# =============================================================================
# Plot summary
# =============================================================================
def expected_records(case):
    """Detector records of the case as the extractor receives them."""
    out = []
    for line in case.model.rpt_lines:
        words = line.split()
        if words[0] == "D":
            seq, cell, mode, depth = (int(w) for w in words[1:5])
            out.append(Detection(range=cell, level=int(words[5], 16), threshold=int(words[6], 16),
                                 trigger_time=int(words[7]), seq=seq, azimuth=int(words[8], 16),
                                 mode=mode, depth=depth))
        else:
            seq, flags, hits, cells, trig = (int(words[1]), int(words[2], 16), int(words[3]),
                                             int(words[4]), int(words[5]))
            out.append(Summary(seq=seq, azimuth=int(words[6], 16), trigger_time=trig,
                               flags=flags, detections=hits, cells=cells))
    return out


def summarize(name, case):
    """One line of records in, plots out, largest plot and flag counts."""
    model = Extractor()
    for field, value in SETTINGS.get(name, {}).items():
        assert not model.write(field, value), "%s: %s = %d refused" % (name, field, value)
    model.write("CTRL", plx_regs.CTRL_ENABLE)
    records = expected_records(case)
    model.records(records)
    model.write("CTRL", plx_regs.CTRL_ENABLE | plx_regs.CTRL_FLUSH)
    plots = model.plots
    flags = {label: sum(1 for p in plots if p.flags & bit) for bit, label in FLAG_NAMES}
    multi = sum(1 for p in plots if p.cells > 1 and p.sweeps > 1)
    return ("%-20s sweeps %3d records %5d plots %4d multi %3d cells %4d sweeps %3d "
            "rejected %d dropped %d flags %s" % (
                name, len(case.model.completed), len(records), len(plots), multi,
                max((p.cells for p in plots), default=0),
                max((p.sweeps for p in plots), default=0),
                model.counters["CNT_REJECTED"], model.counters["CNT_DROPPED"],
                " ".join("%s=%d" % kv for kv in flags.items())))


def write_settings(name, outdir):
    """plx_regs.txt of the case: register name, address and value in hex."""
    if name not in SETTINGS:
        return
    with open(os.path.join(outdir, "plx_regs.txt"), "w") as out:
        out.write("# extractor settings of %s, written by chain_scenes.py\n" % name)
        for field, value in SETTINGS[name].items():
            out.write("%-10s %03x %08x\n" % (field, plx_regs.FIELDS[field][0], value))


# =============================================================================
# Command line
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", help="scene name, 'list' or 'summary'")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, help="replaces the scene's own seed")
    args = parser.parse_args()
    if args.name == "list":
        print("\n".join(SCENES))
        return 0
    if args.name == "summary":
        for name, scene in SCENES.items():
            print(summarize(name, scene(SEEDS[name] if args.seed is None else args.seed)))
        return 0
    if args.name not in SCENES or args.outdir is None:
        parser.error("unknown scene or missing outdir (known: %s)" % " ".join(SCENES))
    case = SCENES[args.name](SEEDS[args.name] if args.seed is None else args.seed)
    case.write(args.outdir)
    write_settings(args.name, args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
