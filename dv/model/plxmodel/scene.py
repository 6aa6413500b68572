# =============================================================================
# scene.py : radar scenes run through the CFAR model
# =============================================================================
"""Scenes of extended targets over a scan, turned into CFAR records.

Targets are drawn on the I/Q samples of every sweep, the sweeps of a group
are integrated and converted to levels as the detector does, and the
detector model decides every cell. The records then follow the report
port's rules: detections in range order, then the summary, groups numbered
in completion order and wrapping at 2^16. A stalled sink drops detection
records and merges summaries through the report queue model.
"""
from dataclasses import dataclass

import numpy as np

from pkmodel import regs, stimulus
from pkmodel.arith import POW_MAX, levels
from pkmodel.detector import DetectorSet, detect_sweep
from pkmodel.report import ReportQueues

from .records import (FLAG_COMMIT, FLAG_NO_TRIG, FLAG_SATURATED, MASK16,
                      Detection, Summary)

NOISE = 2.0e6
SLOT = 8
FIRST_DECISION = 85
SWEEP_GAP = 120
AZIMUTH_TURN = 1 << 16

# -----------------------------------------------------------------------------
# Detector settings
# -----------------------------------------------------------------------------
CA_OFFSET = 4.0
EDGE_EXTRA = 0.5


def q610(value):
    return int(round(value * 1024))


def cfar_set(mode=regs.CA, n=16, g=2, offset=CA_OFFSET, p=None, kos=None,
             integration=1, extra=None):
    """Active detector set for a scene, CA with a flat offset by default."""
    shadow = regs.reset_shadow()
    shadow[regs.DET_CFG] = regs.det_cfg(mode, regs.FORWARD, g, n, p, kos)
    shadow[regs.INTEG] = integration
    for k in range(6):
        shadow[regs.OFF_CA_FULL + 4 * k] = q610(offset)
        shadow[regs.OFF_CA_FULL + regs.EDGE_DELTA + 4 * k] = q610(offset + EDGE_EXTRA)
    shadow.update(extra or {})
    return DetectorSet(shadow)


# -----------------------------------------------------------------------------
# Scan and time base
# -----------------------------------------------------------------------------
def signed16(value):
    value &= MASK16
    return value - AZIMUTH_TURN if value & 0x8000 else value


class CircularScan:
    """Azimuth tag of each sweep, stepping and wrapping through 0."""

    def __init__(self, start, step):
        self.start = start
        self.step = step

    def tags(self, count):
        return [(self.start + k * self.step) & MASK16 for k in range(count)]


class SectorScan:
    """Sector scan between two tags, reversing at each end.

    The sector may contain tag 0. The scan visits each edge tag once and
    then steps back the other way.
    """

    def __init__(self, low, high, step, start=None, direction=1):
        self.low = low & MASK16
        self.width = (high - low) & MASK16
        self.step = step
        self.offset = ((start if start is not None else low) - low) & MASK16
        self.direction = direction

    def tags(self, count):
        out = []
        offset = self.offset
        direction = self.direction
        for _ in range(count):
            out.append((self.low + offset) & MASK16)
            following = offset + direction * self.step
            if not 0 <= following <= self.width:
                direction = -direction
                following = offset + direction * self.step
            offset = following
        return out


class TimeBase:
    """Trigger times (clock cycles) with a staggered repetition interval."""

    def __init__(self, start=0x0000_0001_FFFF_8000, intervals=(40000, 41000, 39000)):
        self.start = start
        self.intervals = intervals

    def times(self, count):
        out = []
        time = self.start
        for k in range(count):
            out.append(time)
            time += self.intervals[k % len(self.intervals)]
        return out


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
@dataclass
class Target:
    """An extended target: flat in range over `extent` cells, beam-shaped in azimuth.

    profile, when given, is a dB offset per cell of the extent, so that a
    valley or two peaks can be placed at exact cells. beamwidth is the
    two-way -3 dB width in azimuth tags.
    """
    cell: int
    azimuth: int
    snr_db: float
    extent: int = 1
    beamwidth: int = 600
    profile: tuple = None
    swerling: int = 0

    def gain(self, azimuth):
        offset = signed16(azimuth - self.azimuth)
        return float(np.exp(-4.0 * np.log(2.0) * (offset / self.beamwidth) ** 2))

    def cells(self):
        profile = self.profile or (0.0,) * self.extent
        return [(self.cell + k, db) for k, db in enumerate(profile)]


# -----------------------------------------------------------------------------
# Scene
# -----------------------------------------------------------------------------
class Scene:
    """Clutter and targets over a scan, one CFAR group per integration."""

    def __init__(self, name, seed, cells=256, integration=1, cfar=None,
                 clutter="gaussian", power=NOISE, shape=None, edge=None,
                 scan=None, timebase=None, seq=0, commit_first=False):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.cells = cells
        self.integration = integration
        self.cfar = cfar or cfar_set(integration=integration)
        self.clutter = clutter
        self.power = power
        self.shape = shape
        self.edge = edge
        self.scan = scan or CircularScan(0, 64)
        self.timebase = timebase or TimeBase()
        self.seq = seq & MASK16
        self.commit_first = commit_first
        self.targets = []
        self.no_trig = set()
        self.stall = None
        self.levels = []
        self.samples = []

    def add(self, *targets):
        self.targets.extend(targets)
        return self

    # -------------------------------------------------------------------------
    # One group
    # -------------------------------------------------------------------------
    def _sweep_power(self, azimuth):
        z = stimulus.clutter(self.rng, self.cells, self.clutter, self.power, self.shape)
        if self.edge is not None:
            z = stimulus.edge(z, self.edge[0], self.edge[1])
        returns = []
        for target in self.targets:
            gain = target.gain(azimuth)
            if gain < 1e-3:
                continue
            for cell, db in target.cells():
                if 0 <= cell < self.cells:
                    mean = self.power * stimulus.db(target.snr_db + db) * gain
                    returns.append((cell, stimulus.target_amplitude(
                        self.rng, mean, target.swerling)))
        i, q = stimulus.quantize(stimulus.add_targets(z, returns))
        self.samples.append((azimuth, i, q))
        return i * i + q * q

    def _group(self, tags):
        power = np.zeros(self.cells, dtype=np.int64)
        flags = 0
        for azimuth in tags:
            total = power + self._sweep_power(azimuth)
            if (total > POW_MAX).any():
                flags |= FLAG_SATURATED
            power = np.minimum(total, POW_MAX)
        cell_levels = [int(v) for v in levels(power)]
        self.levels.append(cell_levels)
        return detect_sweep(cell_levels, self.cfar), flags

    # -------------------------------------------------------------------------
    # Record stream
    # -------------------------------------------------------------------------
    def run(self, groups):
        """CFAR records of `groups` consecutive groups, in port order."""
        sweeps = groups * self.integration
        tags = self.scan.tags(sweeps)
        times = self.timebase.times(sweeps)
        period = SLOT * self.cells + FIRST_DECISION + SWEEP_GAP
        records = []
        held = []
        for index in range(groups):
            first = index * self.integration
            decisions, flags = self._group(tags[first:first + self.integration])
            seq = (self.seq + index) & MASK16
            if index == 0 and self.commit_first:
                flags |= FLAG_COMMIT
            if index in self.no_trig:
                flags |= FLAG_NO_TRIG
            time = times[first - 1] if index in self.no_trig and first else times[first]
            start = index * period + FIRST_DECISION
            group = []
            for cell, (hit, level, threshold, depth) in enumerate(decisions):
                if hit:
                    group.append(Detection(range=cell, level=level,
                                           threshold=threshold, trigger_time=time,
                                           seq=seq, azimuth=tags[first],
                                           mode=self.cfar.mode, depth=depth,
                                           cycle=start + SLOT * cell))
            group.append(Summary(seq=seq, azimuth=tags[first], trigger_time=time,
                                 flags=flags, detections=len(group),
                                 cells=self.cells,
                                 cycle=start + SLOT * (self.cells - 1)))
            if self.stall and self.stall[0] <= index <= self.stall[1]:
                held.append(group)
                if index == self.stall[1]:
                    records.extend(self._stalled(held, group[-1].cycle))
                    held = []
            else:
                records.extend(group)
        records.extend(r for group in held for r in group)
        return records

    def _stalled(self, groups, release):
        """Records sent after a sink stall over `groups`, drops and merges applied.

        The sink is taken to be stalled from the first decision of the first
        group to the last decision of the last, with the queues empty before.
        """
        queues = ReportQueues()
        for group in groups:
            for record in group[:-1]:
                queues.push_detection({"seq": record.seq, "record": record})
            summary = group[-1]
            queues.push_summary({"seq": summary.seq, "flags": summary.flags,
                                 "record": summary})
        out = []
        while True:
            entry = queues.pop()
            if entry is None:
                break
            record = entry["record"]
            if entry["type"] == "U":
                record.flags = entry["flags"]
                record.lost = entry["lost"]
                record.dropped = entry["dropped"]
            record.cycle = release
            out.append(record)
        return out
