# =============================================================================
# scenes.py : named scenes for the plot extractor
# =============================================================================
"""Named scenes, each a CFAR record stream plus extractor settings.

Scenes marked CFAR draw I/Q and run the detector model. The others write
the records directly, because they need exact levels at exact cells or
sizes that the detector model would take too long to produce. Levels are
Q6.10 codes (1024 per log2 unit) and every direct detection sits on the
threshold BASE.
"""
from dataclasses import dataclass, field

from . import regs
from .records import FLAG_MERGED, FLAG_OVERFLOW, StreamBuilder
from .scene import (CircularScan, Scene, SectorScan, Target, TimeBase,
                    cfar_set, q610)

# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
SEEDS = {
    "extended_targets": 7101,
    "split_pair": 7102,
    "sticky_cut": 7103,
    "cut_split": 7104,
    "cut_extent": 7105,
    "merge_late": 7106,
    "band_widths": 7107,
    "flush_full": 7108,
    "azimuth_zero": 7109,
    "sector_reverse": 7110,
    "overflow_merged": 7111,
    "capacity": 7112,
    "seq_wrap": 7113,
    "malformed": 7114,
}

DEFAULTS = {
    "GAP_R": 1,
    "GAP_AZ": 2,
    "SPLIT_DROP": 0,
    "EXT_R": 255,
    "EXT_AZ": 255,
    "MIN_CELLS": 1,
    "MIN_SWEEPS": 1,
}

PLOT_MAX = 256
BASE = q610(20.0)


@dataclass
class PlxScene:
    """Input records and the extractor settings of one scene.

    settings are written before the first record, then ENABLE is set.
    writes are (position, anchor, field, value): the model applies the write
    before record `position`, and the testbench issues it at the anchor of
    the case folder's apb.txt. sink_stall
    holds the plot sink's tready low over a (first, last) cycle range.
    """
    name: str
    seed: int
    records: list
    settings: dict
    writes: list = field(default_factory=list)
    plot_max: int = PLOT_MAX
    sink_stall: tuple = None


def settings(**fields):
    out = dict(DEFAULTS)
    out.update(fields)
    return out


def level(offset):
    """Level code `offset` log2 units above BASE."""
    return BASE + q610(offset)


def cells(first, offsets):
    """(range, level, threshold) triples from consecutive level offsets."""
    return [(first + k, level(v), BASE) for k, v in enumerate(offsets)]


# -----------------------------------------------------------------------------
# Scenes through the detector model
# -----------------------------------------------------------------------------
def extended_targets(seed=SEEDS["extended_targets"]):
    scene = Scene("extended_targets", seed, cells=256,
                  scan=CircularScan(0x2000, 64))
    scene.add(Target(40, 0x2300, 24.0, extent=1),
              Target(90, 0x2400, 22.0, extent=4),
              Target(150, 0x2380, 26.0, extent=8, beamwidth=900),
              Target(210, 0x2600, 20.0, extent=2, swerling=1))
    return PlxScene("extended_targets", seed, scene.run(40), settings())


def split_pair(seed=SEEDS["split_pair"]):
    scene = Scene("split_pair", seed, cells=256, scan=CircularScan(0x4000, 48))
    scene.add(Target(120, 0x4200, 26.0, extent=3),
              Target(125, 0x4380, 26.0, extent=3))
    return PlxScene("split_pair", seed, scene.run(32),
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0)))


def azimuth_zero(seed=SEEDS["azimuth_zero"]):
    scene = Scene("azimuth_zero", seed, cells=256, scan=CircularScan(0xFC00, 64))
    scene.add(Target(70, 0x0000, 24.0, extent=3),
              Target(180, 0xFF40, 22.0, extent=2))
    return PlxScene("azimuth_zero", seed, scene.run(32), settings())


def sector_reverse(seed=SEEDS["sector_reverse"]):
    scan = SectorScan(0xF000, 0x0200, 64, start=0xFD00)
    scene = Scene("sector_reverse", seed, cells=256, scan=scan)
    scene.add(Target(60, 0x0180, 24.0, extent=2),
              Target(160, 0xF100, 24.0, extent=3))
    return PlxScene("sector_reverse", seed, scene.run(48), settings(GAP_AZ=3))


def seq_wrap(seed=SEEDS["seq_wrap"]):
    scene = Scene("seq_wrap", seed, cells=128, seq=0xFFFA,
                  scan=CircularScan(0x1000, 64),
                  timebase=TimeBase(start=0xFFFF_FFFF_FFFE_0000))
    scene.add(Target(64, 0x1180, 24.0, extent=2))
    return PlxScene("seq_wrap", seed, scene.run(16), settings())


def overflow_merged(seed=SEEDS["overflow_merged"]):
    """A sink stalled over six groups: detections dropped, summaries merged."""
    scene = Scene("overflow_merged", seed, cells=128,
                  scan=CircularScan(0x3000, 64),
                  cfar=cfar_set(offset=2.0))
    scene.add(*[Target(10 + 12 * k, 0x3180, 24.0, extent=2) for k in range(9)])
    scene.stall = (2, 7)
    records = scene.run(14)
    flags = [r.flags for r in records if hasattr(r, "flags")]
    assert any(f & FLAG_MERGED for f in flags) and any(f & FLAG_OVERFLOW for f in flags)
    return PlxScene("overflow_merged", seed, records, settings())


# -----------------------------------------------------------------------------
# Scenes written directly
# -----------------------------------------------------------------------------
# Two boats side by side in range, cells 100..110 and 111..121. The deep
# profile has a valley at 110 that cuts at SPLIT_DROP = 1.0, and the shallow
# one stays within 0.5 of both peaks from 105 to 115.
DEEP_A = (2.0, 3.0, 4.0, 5.0, 5.5, 6.0, 5.5, 5.0, 4.5, 4.0, 2.5)
DEEP_B = (4.0, 5.0, 5.5, 6.0, 5.5, 5.0, 4.5, 4.0, 3.0, 2.5, 2.0)
SHALLOW_A = (2.0, 3.0, 4.0, 5.0, 5.5, 6.0, 5.9, 5.8, 5.7, 5.6, 5.5)
SHALLOW_B = (5.6, 5.7, 5.8, 5.9, 6.0, 5.5, 5.0, 4.5, 4.0, 3.0, 2.0)


def boats(deep, a_drop=0.0, a=True, b=True):
    """Detections of boat A (lowered by a_drop) and boat B."""
    out = []
    if a:
        out += cells(100, [v - a_drop for v in (DEEP_A if deep else SHALLOW_A)])
    if b:
        out += cells(111, DEEP_B if deep else SHALLOW_B)
    return out


def lead_in(build):
    """An empty first sweep, so that the scene's plots are not INCOMPLETE."""
    return build.sweep([]).advance(64)


def sticky_cut(seed=SEEDS["sticky_cut"]):
    build = StreamBuilder(seq=40, azimuth=0x1000, cells=256)
    lead_in(build)
    build.sweep(boats(True)).advance(64)
    for _ in range(6):
        build.sweep(boats(False)).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("sticky_cut", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0)))


def cut_split(seed=SEEDS["cut_split"]):
    """Boat A fades for one sweep and recovers, which splits it in azimuth."""
    build = StreamBuilder(seq=300, azimuth=0x5000, cells=256)
    lead_in(build)
    build.sweep(boats(True)).advance(64)
    for drop in (0.0, 0.0, 1.5, 1.5, 0.0, 0.0, 0.0):
        build.sweep(boats(False, a_drop=drop)).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("cut_split", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0)))


def cut_extent(seed=SEEDS["cut_extent"]):
    """Boat A is seen two sweeps before B, so it reaches EXT_AZ first."""
    build = StreamBuilder(seq=1000, azimuth=0x7000, cells=256)
    lead_in(build)
    for _ in range(2):
        build.sweep(boats(True, b=False)).advance(64)
    build.sweep(boats(True)).advance(64)
    for _ in range(7):
        build.sweep(boats(False)).advance(64)
    for _ in range(6):
        build.sweep([]).advance(64)
    return PlxScene("cut_extent", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0), EXT_AZ=4))


def merge_late(seed=SEEDS["merge_late"]):
    """Two runs of one target for three sweeps, joined by the fourth."""
    build = StreamBuilder(seq=7, azimuth=0x0800, cells=512)
    lead_in(build)
    halves = cells(200, (3.0, 4.0, 4.5, 4.0)) + cells(207, (4.0, 5.0, 4.0, 3.0))
    whole = cells(200, (3.0, 4.0, 4.5, 4.0, 2.0, 1.5, 2.0, 4.0, 5.0, 4.0, 3.0))
    for sweep in range(6):
        build.sweep(halves if sweep < 3 else whole).advance(48)
    for _ in range(4):
        build.sweep([]).advance(48)
    return PlxScene("merge_late", seed, build.records, settings(GAP_R=1))


def band_widths(seed=SEEDS["band_widths"], length=4096, sweeps=255):
    """A band detected in nearly every cell, for EXT_AZ sweeps.

    One cell in every 200 is missed, at an offset that moves each sweep, so
    the runs stay below EXT_R and chain through the open plot into one.
    Every weight is 65,535, the largest a detection can have, so the count
    and the sums approach their sized bounds. One sweep more closes the
    plot with TRUNCATED.
    """
    build = StreamBuilder(seq=0xFF00, azimuth=0x6000, cells=length)
    lead_in(build)
    for sweep in range(sweeps + 1):
        offset = (37 * sweep + 11) % 200
        build.sweep([(r, 0xFFFF, 0) for r in range(length)
                     if r % 200 != offset]).advance(16)
    for _ in range(4):
        build.sweep([]).advance(16)
    return PlxScene("band_widths", seed, build.records,
                    settings(GAP_R=0, EXT_R=255, EXT_AZ=sweeps))


def flush_full(seed=SEEDS["flush_full"], plot_max=PLOT_MAX, length=4096):
    """PLOT_MAX plots open, FLUSH, then a dense sweep at the detector's fastest.

    The dense sweep's first records follow the summary by 85 cycles, the
    first sixteen back to back as a full report FIFO empties, then one per
    decision slot. The sink is stalled throughout.
    """
    spacing = length // plot_max
    build = StreamBuilder(seq=200, azimuth=0x2000, cells=length)
    lead_in(build)
    targets = [(spacing * k + 2, level(4.0), BASE) for k in range(plot_max)]
    build.sweep(targets).advance(32)
    build.sweep(targets).advance(32)
    summary = build.records[-1]
    summary.cycle = 8000
    start = len(build.records)
    build.sweep([(r, level(3.0), BASE) for r in range(length)])
    burst = summary.cycle + 85
    for index, record in enumerate(build.records[start:]):
        if index == 0:
            record.cycle = burst
        elif index >= 16:
            record.cycle = burst + 3 * 16 + 8 * (index - 16)
    end = build.records[-1].cycle
    build.advance(32).sweep([])
    return PlxScene("flush_full", seed, build.records,
                    settings(GAP_R=1, EXT_R=255),
                    writes=[(start, "c%d" % (summary.cycle + 20), "CTRL",
                             regs.CTRL_ENABLE | regs.CTRL_FLUSH)],
                    plot_max=plot_max, sink_stall=(summary.cycle, end + 1000))


def capacity(seed=SEEDS["capacity"], plot_max=8, targets=12):
    """More separate targets than PLOT_MAX at a reduced PLOT_MAX."""
    build = StreamBuilder(seq=5, azimuth=0x0100, cells=256)
    lead_in(build)
    row = [(10 + 16 * k, level(3.0 + 0.25 * k), BASE) for k in range(targets)]
    for _ in range(4):
        build.sweep(row).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("capacity", seed, build.records, settings(GAP_R=1),
                    plot_max=plot_max)


def malformed(seed=SEEDS["malformed"]):
    """Records that break the format, between good sweeps of one target."""
    build = StreamBuilder(seq=90, azimuth=0x0400, cells=256)
    lead_in(build)
    target = cells(50, (3.0, 4.0, 3.0))
    build.sweep(target).advance(64)
    build.unknown_type()
    build.sweep(target).advance(64)
    build.tlast_early(40, level(2.0), BASE)
    build.sweep(target).advance(64)
    build.tlast_late(40, level(2.0), BASE)
    build.sweep(target).advance(64)
    build.sweep(cells(50, (3.0, 4.0)) + cells(49, (3.0,)) + cells(60, (2.0,))).advance(64)
    build.unknown_type(kind=0)
    build.sweep(target).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("malformed", seed, build.records, settings())


SCENES = {
    "extended_targets": extended_targets,
    "split_pair": split_pair,
    "sticky_cut": sticky_cut,
    "cut_split": cut_split,
    "cut_extent": cut_extent,
    "merge_late": merge_late,
    "band_widths": band_widths,
    "flush_full": flush_full,
    "azimuth_zero": azimuth_zero,
    "sector_reverse": sector_reverse,
    "overflow_merged": overflow_merged,
    "capacity": capacity,
    "seq_wrap": seq_wrap,
    "malformed": malformed,
}
