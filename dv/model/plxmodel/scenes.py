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

from . import casefile, regs
from .casefile import COUNT_LAG, FLUSH_CLOSE_LAG, SWEEP_START_LAG, RaceAnchor
from .model import QUEUE_FREE_LAG, REPORT_HELD
from .plot import BEATS as PLOT_BEATS
from .records import BEATS, FLAG_MERGED, FLAG_OVERFLOW, StreamBuilder, Summary
from .scene import (CircularScan, Scene, SectorScan, Target, TimeBase,
                    cfar_set, q610)

# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
SEEDS = {
    "plx_extended_targets": 7101,
    "plx_split_pair":       7102,
    "plx_sticky_cut":       7103,
    "plx_cut_split":        7104,
    "plx_cut_extent":       7105,
    "plx_merge_late":       7106,
    "plx_band":             7107,
    "plx_flush_full":       7108,
    "plx_azimuth_wrap":     7109,
    "plx_sector_reverse":   7110,
    "plx_overflow_merged":  7111,
    "plx_capacity":         7112,
    "plx_seq_wrap":         7113,
    "plx_malformed":        7114,
    "plx_record":           7115,
    "plx_record_stall":     7116,
    "plx_reset_midsweep":   7117,
    "plx_enable_midsweep":  7118,
    "plx_flush_midsweep":   7119,
    "plx_config_midsweep":  7120,
    "plx_gap_r_raise":      7121,
    "plx_extent_merge":     7122,
    "plx_cut_middle_close": 7123,
    "plx_lost_rejected":    7124,
    "plx_id_churn":         7125,
    "plx_cut_first_cell":   7126,
    "plx_cfar_reset":       7127,
    "plx_back_to_back":     7128,
    "plx_same_cycle":       7129,
    "plx_gap_r_limits":     7130,
    "plx_gap_az_limits":    7131,
    "plx_split_drop":       7132,
    "plx_close_queue_full": 7133,
    "plx_err_level":        7134,
    "plx_extent_first":     7135,
    "plx_irq":              7136,
    "plx_start_write":      7137,
    "plx_start_enable":     7138,
    "plx_flush_pass_end":   7139,
    "plx_stall_beat":       7140,
    "plx_flush_waiting":    7141,
    "plx_irq_clear_flush":  7142,
    "plx_start_flush":      7143,
    "plx_count_read":       7144,
    "plx_close_before_free": 7145,
    "plx_close_at_free":    7146,
    "plx_close_after_free": 7147,
    "plx_seal_ageout":      7148,
    "plx_seal_pass_end":    7149,
    "plx_seal_walk":        7150,
    "plx_seal_new_cut":     7151,
    "plx_flush_many_at_free": 7152,
    "plx_flush_many_before_free": 7153,
    "plx_flush_many_early": 7154,
}

# Review rows that each scene covers
REVIEW = {
    "plx_sticky_cut":       ("X1",),
    "plx_band":             ("X2",),
    "plx_flush_full":       ("X3", "X17"),
    "plx_cut_split":        ("X4",),
    "plx_cut_extent":       ("X4",),
    "plx_record":           ("X5", "X17"),
    "plx_record_stall":     ("X5",),
    "plx_reset_midsweep":   ("X6", "X18"),
    "plx_enable_midsweep":  ("X6",),
    "plx_gap_r_raise":      ("X7",),
    "plx_extent_merge":     ("X8",),
    "plx_cut_middle_close": ("X9",),
    "plx_lost_rejected":    ("X10",),
    "plx_id_churn":         ("X11",),
    "plx_cut_first_cell":   ("X12",),
    "plx_cfar_reset":       ("X13",),
    "plx_back_to_back":     ("X14",),
    "plx_config_midsweep":  ("X15",),
    "plx_same_cycle":       ("X16",),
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

# Stamped streams
SLOT = 24
SWEEP_GAP = 400
DRAIN_GAP = 1500
STALL_IDLE = 70000


@dataclass
class PlxScene:
    """Input records and the extractor settings of one scene.

    settings are written before the first record, and ENABLE is set with
    them unless enable is false. events are (position, anchor, name, value)
    and take effect before record `position`. A register name is an APB
    write, issued at the anchor of the case folder's apb.txt. READ takes a
    (register, mask) value and IRQ checks the irq pin, both against the
    model at that point. SINK stalls (1) or releases (0) the plot sink,
    halfway between stamped records or, with a ``c<n>`` anchor, from cycle n
    (a stall) or after cycle n (a release). SENT tells the model that the
    oldest held record has left the stalled sink, and a value other than
    None is the cycle of the next flush's first close after that record's
    m_axis_tlast beat. IDLE marks an input pause
    long enough for the open sweep to stall, between stamped records.
    closing holds (name, value) events issued at the end, after the counters
    are read. notes go into params.txt as comments.
    """
    name: str
    seed: int
    records: list
    settings: dict
    events: list = field(default_factory=list)
    plot_max: int = PLOT_MAX
    enable: bool = True
    ready_pct: int = 100
    params: dict = field(default_factory=dict)
    notes: tuple = ()
    closing: list = field(default_factory=list)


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


def spots(ranges, offset=3.0):
    return [(r, level(offset), BASE) for r in ranges]


def lead_in(build):
    """An empty first sweep, so that the scene's plots are not INCOMPLETE."""
    return build.sweep([]).advance(64)


def empties(build, count, step=64):
    for _ in range(count):
        build.sweep([]).advance(step)
    return build


# -----------------------------------------------------------------------------
# Timing of stamped streams
# -----------------------------------------------------------------------------
def pace(records, start=400, slot=SLOT, gap=SWEEP_GAP):
    """Stamp every record, `slot` cycles apart and `gap` more after a summary."""
    cycle = start
    for record in records:
        record.cycle = cycle
        cycle += slot + (gap if isinstance(record, Summary) else 0)
    return records


def delay(records, position, cycles):
    """Move record `position` and every later stamp by `cycles`."""
    for record in records[position:]:
        if record.cycle is not None:
            record.cycle += cycles


def between(records, position):
    """A cycle halfway between records position - 1 and position."""
    return (records[position - 1].cycle + records[position].cycle) // 2


def write_between(records, position, name, value, room=200):
    """A write inside the gap that it opens before record `position`.

    Events must be made in order of position, because the gap moves every
    later record.
    """
    delay(records, position, room)
    return (position, "c%d" % between(records, position), name, value)


def sweep_starts(records):
    """Positions of the first record of every sweep."""
    out = []
    previous = None
    for index, record in enumerate(records):
        if previous is None or isinstance(previous, Summary) or previous.seq != record.seq:
            out.append(index)
        previous = record
    return out


# -----------------------------------------------------------------------------
# Scenes through the detector model
# -----------------------------------------------------------------------------
def plx_extended_targets(seed=SEEDS["plx_extended_targets"]):
    scene = Scene("plx_extended_targets", seed, cells=256,
                  scan=CircularScan(0x2000, 64))
    scene.add(Target(40, 0x2300, 24.0, extent=1),
              Target(90, 0x2400, 22.0, extent=4),
              Target(150, 0x2380, 26.0, extent=8, beamwidth=900),
              Target(210, 0x2600, 20.0, extent=2, swerling=1))
    return PlxScene("plx_extended_targets", seed, scene.run(40), settings())


def plx_split_pair(seed=SEEDS["plx_split_pair"]):
    scene = Scene("plx_split_pair", seed, cells=256, scan=CircularScan(0x4000, 48))
    scene.add(Target(120, 0x4200, 26.0, extent=3),
              Target(125, 0x4380, 26.0, extent=3))
    return PlxScene("plx_split_pair", seed, scene.run(32),
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0)))


def plx_azimuth_wrap(seed=SEEDS["plx_azimuth_wrap"]):
    scene = Scene("plx_azimuth_wrap", seed, cells=256, scan=CircularScan(0xFC00, 64))
    scene.add(Target(70, 0x0000, 24.0, extent=3),
              Target(180, 0xFF40, 22.0, extent=2))
    return PlxScene("plx_azimuth_wrap", seed, scene.run(32), settings())


def plx_sector_reverse(seed=SEEDS["plx_sector_reverse"]):
    scan = SectorScan(0xF000, 0x0200, 64, start=0xFD00)
    scene = Scene("plx_sector_reverse", seed, cells=256, scan=scan)
    scene.add(Target(60, 0x0180, 24.0, extent=2),
              Target(160, 0xF100, 24.0, extent=3))
    return PlxScene("plx_sector_reverse", seed, scene.run(48), settings(GAP_AZ=3))


def plx_seq_wrap(seed=SEEDS["plx_seq_wrap"]):
    scene = Scene("plx_seq_wrap", seed, cells=128, seq=0xFFFA,
                  scan=CircularScan(0x1000, 64),
                  timebase=TimeBase(start=0xFFFF_FFFF_FFFE_0000))
    scene.add(Target(64, 0x1180, 24.0, extent=2))
    return PlxScene("plx_seq_wrap", seed, scene.run(16), settings())


def plx_overflow_merged(seed=SEEDS["plx_overflow_merged"]):
    """A sink stalled over six groups: detections dropped, summaries merged."""
    scene = Scene("plx_overflow_merged", seed, cells=128,
                  scan=CircularScan(0x3000, 64),
                  cfar=cfar_set(offset=2.0))
    scene.add(*[Target(10 + 12 * k, 0x3180, 24.0, extent=2) for k in range(9)])
    scene.stall = (2, 7)
    records = scene.run(14)
    flags = [r.flags for r in records if hasattr(r, "flags")]
    assert any(f & FLAG_MERGED for f in flags) and any(f & FLAG_OVERFLOW for f in flags)
    return PlxScene("plx_overflow_merged", seed, records, settings())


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


def plx_sticky_cut(seed=SEEDS["plx_sticky_cut"]):
    build = StreamBuilder(seq=40, azimuth=0x1000, cells=256)
    lead_in(build)
    build.sweep(boats(True)).advance(64)
    for _ in range(6):
        build.sweep(boats(False)).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("plx_sticky_cut", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0)))


def plx_cut_split(seed=SEEDS["plx_cut_split"]):
    """Boat A fades for one sweep and recovers, which splits it in azimuth."""
    build = StreamBuilder(seq=300, azimuth=0x5000, cells=256)
    lead_in(build)
    build.sweep(boats(True)).advance(64)
    for drop in (0.0, 0.0, 1.5, 1.5, 0.0, 0.0, 0.0):
        build.sweep(boats(False, a_drop=drop)).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("plx_cut_split", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0)))


def plx_cut_extent(seed=SEEDS["plx_cut_extent"]):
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
    return PlxScene("plx_cut_extent", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=q610(1.0), EXT_AZ=4))


def plx_merge_late(seed=SEEDS["plx_merge_late"]):
    """Two runs of one target for three sweeps, joined by the fourth."""
    build = StreamBuilder(seq=7, azimuth=0x0800, cells=512)
    lead_in(build)
    halves = cells(200, (3.0, 4.0, 4.5, 4.0)) + cells(207, (4.0, 5.0, 4.0, 3.0))
    whole = cells(200, (3.0, 4.0, 4.5, 4.0, 2.0, 1.5, 2.0, 4.0, 5.0, 4.0, 3.0))
    for sweep in range(6):
        build.sweep(halves if sweep < 3 else whole).advance(48)
    for _ in range(4):
        build.sweep([]).advance(48)
    return PlxScene("plx_merge_late", seed, build.records, settings(GAP_R=1))


def plx_band(seed=SEEDS["plx_band"], length=4096, sweeps=255):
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
    return PlxScene("plx_band", seed, build.records,
                    settings(GAP_R=0, EXT_R=255, EXT_AZ=sweeps))


def plx_flush_full(seed=SEEDS["plx_flush_full"], plot_max=PLOT_MAX, length=4096):
    """PLOT_MAX plots open, FLUSH, then a dense sweep at the detector's fastest.

    The dense sweep's first records follow the summary by 85 cycles, the
    first sixteen back to back as a full report FIFO empties, then one per
    decision slot. The sink is stalled from the summary before the flush
    until well after the dense sweep, and the final summary waits for the
    queue to drain.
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
    release = build.records[-1].cycle + 1000
    build.advance(32).sweep([])
    build.records[-1].cycle = release + 2 * DRAIN_GAP + 10 * plot_max
    final = len(build.records) - 1
    events = [(start - 1, None, "SINK", 1),
              (start, "c%d" % (summary.cycle + 20), "CTRL",
               regs.CTRL_ENABLE | regs.CTRL_FLUSH),
              (final, None, "SINK", 0)]
    return PlxScene("plx_flush_full", seed, build.records,
                    settings(GAP_R=1, EXT_R=255), events=events,
                    plot_max=plot_max)


def plx_capacity(seed=SEEDS["plx_capacity"], plot_max=8, targets=12):
    """More separate targets than PLOT_MAX at a reduced PLOT_MAX."""
    build = StreamBuilder(seq=5, azimuth=0x0100, cells=256)
    lead_in(build)
    row = [(10 + 16 * k, level(3.0 + 0.25 * k), BASE) for k in range(targets)]
    for _ in range(4):
        build.sweep(row).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("plx_capacity", seed, build.records, settings(GAP_R=1),
                    plot_max=plot_max)


def plx_malformed(seed=SEEDS["plx_malformed"]):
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
    return PlxScene("plx_malformed", seed, build.records, settings())


def plx_err_level(seed=SEEDS["plx_err_level"]):
    """Detections whose level is not above their threshold, among good ones.

    Each bad record sits where it would change a plot if it were taken. The
    one at 61 comes before a good cell at 61, which would then be out of
    range order. The one that carries a later sequence number would open a
    sweep and age the open plot out. The last one also repeats the sequence
    number of the ended sweep and is counted once.
    """
    build = StreamBuilder(seq=150, azimuth=0x1500, cells=256)
    lead_in(build)
    target = cells(60, (3.0, 4.0, 3.0))
    build.sweep(target).advance(64)
    build.sweep([(60, level(3.0), BASE), (61, BASE, BASE), (61, level(4.0), BASE),
                 (62, BASE - q610(0.5), BASE), (62, level(3.0), BASE),
                 (64, 0, 0xFFFF)]).advance(64)
    build.detection(70, BASE, BASE, seq=build.seq + 3)
    build.sweep(target).advance(64)
    build.detection(80, BASE - 1, BASE, seq=build.seq - 1)
    build.sweep(target).advance(64)
    for _ in range(4):
        build.sweep([]).advance(64)
    return PlxScene("plx_err_level", seed, build.records, settings(GAP_AZ=1))


# -----------------------------------------------------------------------------
# Record fields and the plot sink
# -----------------------------------------------------------------------------
def record_stream():
    """Plots that set every flag and reach the far ends of the record fields.

    The scan reverses after the first sweep and then crosses azimuth 0, the
    sequence numbers wrap, the trigger times sit just below 2^64, and the
    weights differ from cell to cell.
    """
    build = StreamBuilder(seq=0xFFFC, azimuth=0x0070, cells=4096,
                          trigger_time=0xFFFF_FFFF_FFF0_0000)

    def far(peak):
        return [(4092 + k, level(v), BASE - 37 * k)
                for k, v in enumerate((2.0, peak, 3.0, 2.5))]

    def fade(peak):
        return cells(10, (2.0, peak, 2.5))

    lead_in(build)
    tie = cells(900, (4.0, 3.5, 4.0))

    def sweep(detections, **fields):
        build.sweep(sorted(detections), **fields)
        return build

    sweep(far(5.0) + fade(6.0) + cells(500, (3.0,) * 20)
                + cells(700, (3.0, 4.0)) + cells(704, (4.0, 3.0)) + tie,
                flags=FLAG_OVERFLOW).advance(-0x30)
    sweep(far(6.5) + fade(5.5) + cells(500, (3.0,) * 20)
                + cells(700, (3.0, 4.0, 4.5, 3.5, 4.0, 3.0)) + tie).advance(-0x30)
    sweep(fade(4.5) + tie).advance(-0x30)
    sweep(fade(6.0) + cells(900, (3.5, 3.0, 4.0))).advance(-0x30)
    sweep(fade(5.0) + tie)
    return build, settings(GAP_R=1, GAP_AZ=1, SPLIT_DROP=q610(1.0), EXT_R=8)


def plx_record(seed=SEEDS["plx_record"]):
    build, fields = record_stream()
    empties(build, 1)
    return PlxScene("plx_record", seed, build.records, fields)


def plx_record_stall(seed=SEEDS["plx_record_stall"]):
    """The record scene with a sink stalled over four sweeps, then at 40 %."""
    build, fields = record_stream()
    empties(build, 4)
    records = pace(build.records, gap=DRAIN_GAP)
    starts = sweep_starts(records)
    events = [(starts[2], None, "SINK", 1), (starts[6], None, "SINK", 0)]
    return PlxScene("plx_record_stall", seed, records, fields, events=events,
                    ready_pct=40)


# -----------------------------------------------------------------------------
# Control during a sweep
# -----------------------------------------------------------------------------
def reset_stream():
    """Traffic that starts inside a sweep, with many closes before reset_at."""
    build = StreamBuilder(seq=700, azimuth=0x3000, cells=1024)
    build.sweep(cells(150, (4.0, 3.0, 2.0)) + spots([300])).advance(48)
    rows = [cells(100 + 40 * k, (3.0, 4.0, 3.0)) for k in range(12)]
    for _ in range(5):
        build.sweep([c for row in rows for c in row]).advance(48)
    build.sweep([]).advance(48)
    age_out = len(build.records) - 1
    for _ in range(3):
        build.sweep([c for row in rows[:6] for c in row]).advance(48)
    empties(build, 3, 48)
    records = pace(build.records)
    delay(records, age_out + 1, 30 - (records[age_out + 1].cycle - records[age_out].cycle))
    return records, age_out


def plx_reset_midsweep(seed=SEEDS["plx_reset_midsweep"]):
    """The stream begins inside sweep 700, so its plots lack their first cells.

    reset_at falls inside the sweep after a pass that closes twelve plots,
    while their records leave through a slow sink.
    """
    records, age_out = reset_stream()
    notes = ("reset test: the stream is replayed from its start after the reset,",
             "so plot_exp.txt and the end reads hold, with CNT_INPUT_ERR one higher",
             "reset_at lies inside a sweep while plot records are being sent")
    return PlxScene("plx_reset_midsweep", seed, records, settings(GAP_AZ=0),
                    ready_pct=30, params={"reset_at": age_out + 4}, notes=notes)


def plx_enable_midsweep(seed=SEEDS["plx_enable_midsweep"]):
    """ENABLE set, cleared, and cleared and set again inside sweeps."""
    build = StreamBuilder(seq=40, azimuth=0x4000, cells=512)
    for sweep in range(13):
        build.sweep(cells(200, (3.0, 4.0, 4.5, 3.5)) + spots([400])).advance(32)
    records = pace(build.records)
    starts = sweep_starts(records)
    enable = regs.CTRL_ENABLE
    events = [write_between(records, starts[1] + 2, "CTRL", enable),
              write_between(records, starts[5] + 2, "CTRL", 0),
              write_between(records, starts[8] + 2, "CTRL", enable),
              write_between(records, starts[10] + 1, "CTRL", 0),
              write_between(records, starts[10] + 3, "CTRL", enable)]
    return PlxScene("plx_enable_midsweep", seed, records, settings(),
                    events=events, enable=False)


def plx_flush_midsweep(seed=SEEDS["plx_flush_midsweep"]):
    """FLUSH inside a sweep, then FLUSH while no sweep is in progress."""
    build = StreamBuilder(seq=60, azimuth=0x5000, cells=512)
    lead_in(build)
    for _ in range(8):
        build.sweep(cells(100, (3.0, 4.0, 3.0)) + cells(300, (4.0, 3.5))).advance(32)
    records = pace(build.records)
    starts = sweep_starts(records)
    flush = regs.CTRL_ENABLE | regs.CTRL_FLUSH
    events = [write_between(records, starts[3] + 2, "CTRL", flush),
              (starts[6], "r%d" % starts[6], "CTRL", flush)]
    return PlxScene("plx_flush_midsweep", seed, records, settings(), events=events)


def plx_config_midsweep(seed=SEEDS["plx_config_midsweep"]):
    """Configuration written between sweeps and inside them.

    MIN_CELLS rises before the sweep in whose pass a five-cell plot ages
    out, so the plot is rejected. GAP_R rises inside a sweep that holds two
    runs three cells apart, which stay apart and merge one sweep later.
    MIN_SWEEPS rises inside the sweep in whose pass a two-sweep plot closes,
    which is still reported.
    """
    build = StreamBuilder(seq=80, azimuth=0x6000, cells=512)
    lead_in(build)
    build.sweep(cells(50, (3.0,) * 5)).advance(32)
    build.sweep([]).advance(32)
    build.sweep([]).advance(32)
    pair = spots([300, 301, 304, 305])
    build.sweep(pair).advance(32)
    build.sweep(pair + spots([400])).advance(32)
    build.sweep(spots([400])).advance(32)
    build.sweep([]).advance(32)
    build.sweep(spots([450])).advance(32)
    empties(build, 3, 32)
    records = pace(build.records)
    starts = sweep_starts(records)
    events = [(starts[3], "r%d" % starts[3], "MIN_CELLS", 10),
              write_between(records, starts[4] + 2, "GAP_R", 3),
              (starts[6], "r%d" % starts[6], "MIN_CELLS", 1),
              write_between(records, starts[8] + 1, "MIN_SWEEPS", 3)]
    return PlxScene("plx_config_midsweep", seed, records,
                    settings(GAP_R=1, GAP_AZ=1), events=events)


def plx_same_cycle(seed=SEEDS["plx_same_cycle"], plot_max=8, writes=48):
    """Trains of FLUSH writes over every cycle in which a flush can end.

    Writes are two cycles apart, so the second train starts one cycle later
    than the first to meet the other parity.
    """
    build = StreamBuilder(seq=90, azimuth=0x7000, cells=512)
    lead_in(build)
    row = spots([40 + 60 * k for k in range(6)])
    for _ in range(2):
        build.sweep(row).advance(32)
    first = len(build.records)
    for _ in range(2):
        build.sweep(row).advance(32)
    second = len(build.records)
    build.sweep(row).advance(32)
    empties(build, 2, 32)
    records = pace(build.records)
    delay(records, first, 4 * writes)
    delay(records, second, 4 * writes)
    flush = regs.CTRL_ENABLE | regs.CTRL_FLUSH
    events = []
    for position, parity in ((first, 0), (second, 1)):
        start = records[position - 1].cycle + SWEEP_GAP // 2 + parity
        events += [(position, "c%d" % (start + 2 * k), "CTRL", flush)
                   for k in range(writes)]
    notes = ("whether a write met the end of a flush is not visible in the",
             "records or counters; plots, FLUSH reading 0 and FLUSH_DONE are checked")
    return PlxScene("plx_same_cycle", seed, records, settings(GAP_AZ=3),
                    events=events, plot_max=plot_max, notes=notes)


# -----------------------------------------------------------------------------
# Review cases
# -----------------------------------------------------------------------------
def plx_gap_r_raise(seed=SEEDS["plx_gap_r_raise"]):
    """GAP_R raised from 1 to 3 between plots four cells apart.

    The pair at 100 merges a sweep late. The lower plot of the pair at 300
    gets no second run and closes alone.
    """
    build = StreamBuilder(seq=120, azimuth=0x0800, cells=512)
    lead_in(build)
    build.sweep(spots(range(100, 104)) + spots(range(106, 111))
                + spots(range(300, 304)) + spots(range(306, 311))).advance(16)
    raised = len(build.records)
    build.sweep(spots(range(107, 113)) + spots(range(307, 313))).advance(16)
    build.sweep(spots(range(100, 113), 4.0) + spots(range(308, 314))).advance(16)
    build.sweep(spots(range(100, 113), 4.0)).advance(16)
    empties(build, 3, 16)
    events = [(raised, "r%d" % raised, "GAP_R", 3)]
    return PlxScene("plx_gap_r_raise", seed, build.records,
                    settings(GAP_R=1, GAP_AZ=1), events=events)


def plx_extent_merge(seed=SEEDS["plx_extent_merge"]):
    """Plot A reaches EXT_AZ in the sweep whose run first joins it to B.

    B then ages out, so TRUNCATED on it comes from A's close alone.
    """
    build = StreamBuilder(seq=9, azimuth=0x0900, cells=512)
    lead_in(build)
    a = spots(range(100, 106))
    b = spots(range(108, 111), 4.0)
    build.sweep(a).advance(16)
    build.sweep(a).advance(16)
    build.sweep(a + b).advance(16)
    build.sweep(a + b).advance(16)
    for _ in range(2):
        build.sweep(spots(range(100, 111), 3.5)).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_extent_merge", seed, build.records,
                    settings(GAP_R=1, GAP_AZ=2, EXT_AZ=4))


def plx_extent_first(seed=SEEDS["plx_extent_first"]):
    """A plot at EXT_AZ sweeps leads its component, and a higher run joins it.

    The plot's key is below the run's, so the extent test waits for the run.
    The plot closes with TRUNCATED and the run starts a new plot, which
    carries TRUNCATED too. The pair at 300 is the same with the run first.
    """
    build = StreamBuilder(seq=40, azimuth=0x0A80, cells=512)
    lead_in(build)
    low = spots(range(100, 106))
    pair = spots(range(300, 306))
    for _ in range(4):
        build.sweep(low + pair).advance(16)
    build.sweep(spots(range(103, 110), 3.5) + spots(range(298, 304), 3.5)).advance(16)
    for _ in range(2):
        build.sweep(spots(range(103, 110)) + spots(range(298, 304))).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_extent_first", seed, build.records,
                    settings(GAP_R=1, GAP_AZ=1, EXT_AZ=4))


def plx_cut_middle_close(seed=SEEDS["plx_cut_middle_close"]):
    """Two valleys make three plots, and the middle one closes first."""
    build = StreamBuilder(seq=9, azimuth=0x0A00, cells=512)
    lead_in(build)
    build.sweep(cells(100, (9.0, 8.0, 6.5, 9.0, 6.5, 9.0, 8.0))).advance(16)
    for _ in range(3):
        build.sweep(cells(100, (9.0, 8.0, 8.0)) + cells(105, (9.0, 8.0))).advance(16)
    for _ in range(3):
        build.sweep(cells(100, (8.0, 8.5, 8.0, 7.5, 7.5, 8.0, 8.0))).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_cut_middle_close", seed, build.records,
                    settings(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2))


def queue_sweeps(build, count, first_cell, width=1, step=8):
    """`count` sweeps of one short target each, every one closing a sweep later."""
    for k in range(count):
        build.sweep(spots(range(first_cell + step * k, first_cell + step * k + width))).advance(16)
    return build


def plx_close_queue_full(seed=SEEDS["plx_close_queue_full"], plot_max=8):
    """One close per sweep into a stalled sink until the queue overflows.

    While the sink is stalled the report path holds two plots and the queue
    PLOT_MAX, so the later closes are dropped and the first close after the
    release carries their count.
    """
    build = StreamBuilder(seq=1, azimuth=0x0B00, cells=1024)
    lead_in(build)
    queue_sweeps(build, 2, 20)
    stall = len(build.records)
    queue_sweeps(build, plot_max + REPORT_HELD + 4, 100)
    release = len(build.records)
    queue_sweeps(build, 3, 600)
    empties(build, 3, 16)
    records = pace(build.records, gap=DRAIN_GAP)
    events = [(stall, None, "SINK", 1), (release, None, "SINK", 0)]
    return PlxScene("plx_close_queue_full", seed, records, settings(GAP_AZ=0),
                    events=events, plot_max=plot_max,
                    params={"report_held": REPORT_HELD})


def plx_lost_rejected(seed=SEEDS["plx_lost_rejected"], plot_max=8):
    """A drop at a full queue, then a rejected close, then a reported one."""
    build = StreamBuilder(seq=1, azimuth=0x0C00, cells=1024)
    lead_in(build)
    stall = len(build.records)
    queue_sweeps(build, plot_max + REPORT_HELD + 1, 100, width=2)
    queue_sweeps(build, 1, 600)
    release = len(build.records)
    queue_sweeps(build, 2, 700, width=2)
    empties(build, 3, 16)
    records = pace(build.records, gap=DRAIN_GAP)
    events = [(stall, None, "SINK", 1), (release, None, "SINK", 0)]
    return PlxScene("plx_lost_rejected", seed, records,
                    settings(GAP_AZ=0, MIN_CELLS=2), events=events,
                    plot_max=plot_max, params={"report_held": REPORT_HELD})


def plx_id_churn(seed=SEEDS["plx_id_churn"], plot_max=8, rounds=8):
    """Merges and drops that each free an id, many times over 2 PLOT_MAX ids.

    Each round opens six plots as three split pairs, merges every pair and
    closes the three. The middle rounds run with the sink stalled and the
    queue full, so their closes are dropped.
    """
    build = StreamBuilder(seq=500, azimuth=0x0D00, cells=1024)
    lead_in(build)
    halves = [c for k in range(3) for c in spots([100 * (k + 1), 100 * (k + 1) + 1,
                                                   100 * (k + 1) + 4, 100 * (k + 1) + 5])]
    whole = [c for k in range(3) for c in spots(range(100 * (k + 1), 100 * (k + 1) + 6), 4.0)]

    def churn(count):
        for _ in range(count):
            build.sweep(halves).advance(16)
            build.sweep(whole).advance(16)
            build.sweep([]).advance(16)

    churn(rounds)
    stall = len(build.records)
    churn(rounds)
    release = len(build.records)
    churn(rounds)
    empties(build, 2, 16)
    records = pace(build.records, gap=DRAIN_GAP)
    events = [(stall, None, "SINK", 1), (release, None, "SINK", 0)]
    return PlxScene("plx_id_churn", seed, records, settings(GAP_R=1, GAP_AZ=0),
                    events=events, plot_max=plot_max,
                    params={"report_held": REPORT_HELD})


def fillers(count=200, first=1000):
    """Single-cell targets three cells apart, to lengthen a pass."""
    return spots(range(first, first + 3 * count, 3), 2.0)


def plx_cut_first_cell(seed=SEEDS["plx_cut_first_cell"]):
    """The first two detections of a sweep lie on either side of a live cut.

    Two hundred plots above the pair age in the pass after the sweep's
    summary, so the next sweep's records wait in the input FIFO and reach
    the run builder back to back.
    """
    build = StreamBuilder(seq=30, azimuth=0x0E00, cells=2048)
    lead_in(build)
    build.sweep(cells(98, (9.0, 6.5, 9.0, 8.0)) + fillers()).advance(16)
    build.sweep(cells(98, (8.0, 7.5, 8.0, 8.0))).advance(16)
    build.sweep(cells(99, (7.5, 8.0, 8.0))).advance(16)
    build.sweep(cells(99, (7.5, 8.0, 8.0))).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_cut_first_cell", seed, build.records,
                    settings(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2))


def plx_back_to_back(seed=SEEDS["plx_back_to_back"]):
    """A clean sweep after an OVERFLOW one, its successor queued behind its pass."""
    build = StreamBuilder(seq=64, azimuth=0x0F00, cells=2048)
    lead_in(build)
    build.sweep(cells(100, (3.0, 4.0, 3.0)) + fillers(), flags=FLAG_OVERFLOW).advance(16)
    build.sweep(cells(100, (3.0, 4.0, 3.0)) + cells(300, (4.0, 4.5, 4.0))).advance(16)
    for _ in range(3):
        build.sweep(cells(300, (4.0, 4.5, 4.0))).advance(16)
    empties(build, 5, 16)
    return PlxScene("plx_back_to_back", seed, build.records, settings(GAP_AZ=3))


def plx_cfar_reset(seed=SEEDS["plx_cfar_reset"]):
    """The detector is reset inside a sweep, twice.

    The first time the radar stops and FLUSH is written after the open
    sweep has stalled, which ends it without a summary. A late record of
    that sweep is then an input error. The second time no flush is due, so
    the sweep stays open through the pause and ends when group 0 arrives.
    """
    build = StreamBuilder(seq=496, azimuth=0x1100, cells=512)
    lead_in(build)
    target = cells(300, (3.0, 4.0, 4.5, 3.5))
    for _ in range(3):
        build.sweep(target).advance(16)
    build.sweep(target[:2], summary=False)
    first_pause = len(build.records)
    build.detection(302, level(4.5), BASE, seq=500)
    build.seq = 0
    for _ in range(3):
        build.sweep(target).advance(16)
    build.sweep(target[:3], summary=False)
    second_pause = len(build.records)
    build.seq = 0
    for _ in range(2):
        build.sweep(target).advance(16)
    empties(build, 3, 16)
    records = pace(build.records)
    delay(records, first_pause, STALL_IDLE)
    delay(records, second_pause, STALL_IDLE)
    flush_at = records[first_pause - 1].cycle + STALL_IDLE - 1000
    events = [(first_pause, None, "IDLE", 0),
              (first_pause, "c%d" % flush_at, "CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH),
              (second_pause, None, "IDLE", 0)]
    return PlxScene("plx_cfar_reset", seed, records, settings(), events=events,
                    params={"watchdog": 2 * STALL_IDLE})


# -----------------------------------------------------------------------------
# Interrupt
# -----------------------------------------------------------------------------
IRQ_EVENTS = regs.IRQ_PLOT_FULL | regs.IRQ_DROPPED | regs.IRQ_INPUT_ERR | regs.IRQ_FLUSH_DONE


def irq_check(position):
    """Read IRQ_STATUS without PLOT, whose timing follows the sink, then the pin."""
    anchor = "r%d" % position
    return [(position, anchor, "READ", ("IRQ_STATUS", IRQ_EVENTS)),
            (position, anchor, "IRQ", None)]


def irq_clear(position, bits):
    anchor = "r%d" % position
    return [(position, anchor, "IRQ_STATUS", bits),
            (position, anchor, "READ", ("IRQ_STATUS", IRQ_EVENTS)),
            (position, anchor, "IRQ", None)]


def plx_irq(seed=SEEDS["plx_irq"], plot_max=8):
    """Every interrupt source, masked and unmasked, at a reduced PLOT_MAX.

    PLOT stays masked while records flow, because its bit is set when the
    sink takes a record and not at a point that the input marks. It is
    enabled at the end, when every record has left.
    """
    build = StreamBuilder(seq=600, azimuth=0x1600, cells=1024)
    lead_in(build)
    build.sweep([]).advance(16)
    opened = len(build.records)
    build.sweep(spots(range(20, 20 + 10 * (plot_max + 1), 10))).advance(16)
    full = len(build.records)
    build.sweep([]).advance(16)
    build.detection(50, BASE, BASE)
    erred = len(build.records)
    build.sweep(spots([50, 51])).advance(16)
    flushed = len(build.records)
    build.sweep([]).advance(16)
    stall = len(build.records)
    queue_sweeps(build, plot_max + REPORT_HELD + 3, 200)
    release = len(build.records)
    build.sweep([]).advance(16)
    dropped = len(build.records)
    build.sweep(spots([700])).advance(16)
    empties(build, 2, 16)
    records = pace(build.records, gap=DRAIN_GAP)

    every = IRQ_EVENTS | regs.IRQ_PLOT
    events = [(opened, "r%d" % opened, "READ", ("PARAM", 0xFFFFFFFF)),
              (opened, "r%d" % opened, "READ", ("IRQ_ENABLE", 0xFFFFFFFF)),
              (opened, "r%d" % opened, "IRQ_ENABLE", IRQ_EVENTS),
              (opened, "r%d" % opened, "READ", ("IRQ_ENABLE", 0xFFFFFFFF))]
    events += irq_check(opened)
    events += irq_check(full)
    events += irq_clear(full, regs.IRQ_PLOT_FULL)
    events += irq_check(erred)
    events += [(erred, "r%d" % erred, "IRQ_ENABLE", IRQ_EVENTS & ~regs.IRQ_INPUT_ERR),
               (erred, "r%d" % erred, "IRQ", None),
               (erred, "r%d" % erred, "IRQ_ENABLE", IRQ_EVENTS)]
    events += irq_check(erred)
    events += irq_clear(erred, regs.IRQ_INPUT_ERR)
    events += [(flushed, "r%d" % flushed, "CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)]
    events += irq_check(flushed + 1)
    events += irq_clear(flushed + 1, regs.IRQ_FLUSH_DONE)
    events += [(stall, None, "SINK", 1), (release, None, "SINK", 0)]
    events += irq_check(dropped)
    events += irq_clear(dropped, regs.IRQ_DROPPED | regs.IRQ_PLOT_FULL)
    closing = [("READ", ("IRQ_STATUS", 0xFFFFFFFF)),
               ("IRQ", None),
               ("IRQ_ENABLE", every),
               ("IRQ", None),
               ("IRQ_STATUS", regs.IRQ_FLUSH_DONE),
               ("READ", ("IRQ_STATUS", 0xFFFFFFFF)),
               ("IRQ", None),
               ("IRQ_STATUS", every),
               ("READ", ("IRQ_STATUS", 0xFFFFFFFF)),
               ("IRQ", None),
               ("IRQ_ENABLE", 0xFFFFFFE0),
               ("READ", ("IRQ_ENABLE", 0xFFFFFFFF)),
               ("READ", ("PARAM", 0xFFFFFFFF))]
    return PlxScene("plx_irq", seed, records, settings(GAP_AZ=0), events=events,
                    plot_max=plot_max, params={"report_held": REPORT_HELD},
                    closing=closing)


# -----------------------------------------------------------------------------
# Configuration limits
# -----------------------------------------------------------------------------
def plx_gap_r_limits(seed=SEEDS["plx_gap_r_limits"]):
    """Gaps and touching at GAP_R 0, then at GAP_R 3."""
    build = StreamBuilder(seq=10, azimuth=0x1200, cells=512)
    lead_in(build)
    build.sweep(spots([100, 101, 103, 200, 201, 202])).advance(16)
    build.sweep(spots([102, 103, 203, 204])).advance(16)
    build.sweep(spots([204, 206])).advance(16)
    empties(build, 2, 16)
    raised = len(build.records)
    build.sweep(spots([100, 104, 300, 305])).advance(16)
    build.sweep(spots([108, 109, 310])).advance(16)
    build.sweep(spots([113, 116, 300])).advance(16)
    empties(build, 2, 16)
    events = [(raised, "r%d" % raised, "GAP_R", 3)]
    return PlxScene("plx_gap_r_limits", seed, build.records,
                    settings(GAP_R=0, GAP_AZ=0), events=events)


def plx_gap_az_limits(seed=SEEDS["plx_gap_az_limits"]):
    """Misses and skipped sequence numbers at GAP_AZ 0, then at GAP_AZ 15."""
    build = StreamBuilder(seq=20, azimuth=0x1300, cells=512)
    lead_in(build)
    target = cells(100, (3.0, 4.0))
    build.sweep(target).sweep(target).sweep([]).sweep(target)
    build.sweep(target, skip=1).sweep(target)
    empties(build, 2, 0)
    raised = len(build.records)
    build.sweep(target)
    empties(build, 15, 0)
    build.sweep(target)
    empties(build, 16, 0)
    build.sweep(target).sweep(target, skip=15).sweep(target, skip=16)
    build.sweep(target).sweep(target, skip=14).sweep([], skip=15)
    empties(build, 2, 0)
    events = [(raised, "r%d" % raised, "GAP_AZ", 15)]
    return PlxScene("plx_gap_az_limits", seed, build.records,
                    settings(GAP_AZ=0), events=events)


def plx_split_drop(seed=SEEDS["plx_split_drop"]):
    """The same returns at SPLIT_DROP 0 and at 1.0, with valleys at the limit."""
    build = StreamBuilder(seq=40, azimuth=0x1400, cells=512)

    def phase():
        lead = len(build.records)
        build.sweep(boats(True)
                    + cells(200, (6.0, 5.0, 6.0))
                    + cells(300, (6.0, 5.0 + 1 / 1024, 6.0))).advance(16)
        for drop in (0.0, 1.0, 1.0, 0.0):
            build.sweep(boats(False, a_drop=drop)).advance(16)
        empties(build, 3, 16)
        return lead

    lead_in(build)
    phase()
    raised = phase()
    events = [(raised, "r%d" % raised, "SPLIT_DROP", q610(1.0))]
    return PlxScene("plx_split_drop", seed, build.records,
                    settings(GAP_R=0, SPLIT_DROP=0), events=events)


# -----------------------------------------------------------------------------
# Writes raced against a sweep start
# -----------------------------------------------------------------------------
RACE_OFFSETS = (-1, 0, 1)

# The APB host puts a c<n> write in its setup phase in cycle n, so its access
# cycle is n + 1.
ACCESS_LAG = 1


def start_write(records, opening, offset, name, value):
    """A write whose access cycle lies `offset` cycles from a sweep start.

    The sweep is the one opened by record `opening`, which must find the
    extractor idle. A write that ends before the start cycle is in force for
    that sweep, and one in or after the start cycle only for the next.
    """
    at = records[opening].cycle + SWEEP_START_LAG + offset - ACCESS_LAG
    position = opening if offset < 0 else opening + 1
    return (position, RaceAnchor("c%d" % at), name, value)


def start_race_rows(name, first):
    """Sweeps before, at and after the raced start, and the old and new values.

    Each row is a list of detections. The middle sweep is the raced one, and
    the two values give different plots whichever sweep takes the new one.
    """
    if name == "GAP_R":
        pair = spots([first, first + 1, first + 3, first + 4])
        return [[], pair, pair], 0, 2
    if name == "SPLIT_DROP":
        valley = cells(first, (4.0, 2.5, 4.0))
        return [[], valley, valley], 0, q610(1.0)
    if name == "MIN_CELLS":
        return [cells(first, (3.0, 3.0, 3.0)), [], []], 1, 5
    if name == "EXT_AZ":
        return [spots([first, first + 1]), spots([first, first + 1]), []], 255, 1
    if name == "GAP_AZ":
        return [spots([first]), [], spots([first])], 0, 2
    raise ValueError(name)


START_RACED = ("GAP_R", "SPLIT_DROP", "MIN_CELLS", "EXT_AZ", "GAP_AZ")


def plx_start_write(seed=SEEDS["plx_start_write"], raced=START_RACED):
    """Configuration writes one cycle before, in and one cycle after a sweep start.

    Every register is raced at each offset in a block of its own, which
    ends with three empty sweeps so that no plot outlives it. The raced
    register gets its old value back before the next block.
    """
    build = StreamBuilder(seq=300, azimuth=0x7800, cells=512)
    lead_in(build)
    blocks = []
    for index, (name, offset) in enumerate((n, o) for n in raced for o in RACE_OFFSETS):
        rows, old, new = start_race_rows(name, 32 + 16 * index)
        begin = len(build.records)
        build.sweep(rows[0]).advance(16)
        opening = len(build.records)
        for row in rows[1:]:
            build.sweep(row).advance(16)
        empties(build, 3, 16)
        blocks.append((name, offset, old, new, begin, opening))
    records = pace(build.records)

    events = []
    previous = None
    for name, offset, old, new, begin, opening in blocks:
        if previous:
            events.append(write_between(records, begin, *previous))
        events.append(start_write(records, opening, offset, name, new))
        previous = (name, old)
    races = {offset: len(raced) for offset in RACE_OFFSETS}
    params = {"start_cfg_before": races[-1], "start_cfg_at": races[0],
              "start_cfg_after": races[1], "start_enable_at": 0}
    values = {name: start_race_rows(name, 0)[1] for name in raced}
    return PlxScene("plx_start_write", seed, records, settings(**values),
                    events=events, params=params)


def plx_start_enable(seed=SEEDS["plx_start_enable"]):
    """ENABLE cleared and set again, each write in the cycle a sweep starts.

    The sweep that starts with the clear is still processed and the flush
    follows its pass. The sweep that starts with the set is consumed, and
    the next one starts enabled and incomplete. The pair is made twice.
    """
    build = StreamBuilder(seq=0xFFF0, azimuth=0x0200, cells=512)
    lead_in(build)
    target = cells(120, (3.0, 4.0, 3.5)) + spots([260])
    openings = []
    for _ in range(2):
        for _ in range(2):
            build.sweep(target).advance(16)
        openings.append(len(build.records))
        build.sweep(target).advance(16)
        disabled = len(build.records)
        for _ in range(2):
            build.sweep(target).advance(16)
        openings.append(len(build.records))
        for _ in range(3):
            build.sweep(target).advance(16)
    empties(build, 2, 16)
    records = pace(build.records)

    # FLUSH alone while the list is empty and ENABLE is clear
    flush = write_between(records, disabled, "CTRL", regs.CTRL_FLUSH)
    values = [0, regs.CTRL_ENABLE] * 2
    events = [start_write(records, opening, 0, "CTRL", value)
              for opening, value in zip(openings, values)]
    params = {"start_cfg_before": 0, "start_cfg_at": 0, "start_cfg_after": 0,
              "start_enable_at": len(events)}
    events.append(flush)
    return PlxScene("plx_start_enable", seed, records, settings(),
                    events=events, params=params)


def plx_start_flush(seed=SEEDS["plx_start_flush"]):
    """FLUSH written one cycle before, in and one cycle after a sweep start from idle.

    A target opens a plot in the sweep before the raced one and returns in
    it. A write before the start flushes that plot alone, and the raced
    sweep starts a new plot that later ages out. A write in or after the
    start lets the raced sweep extend the plot, which the flush after its
    pass closes with two sweeps. Each offset gets a block of its own.
    The testbench counts the writes in and after a start. The write before
    holds the start back, so it is counted as the one flush that starts
    with a sweep waiting.
    """
    build = StreamBuilder(seq=0x5A00, azimuth=0x4400, cells=512)
    lead_in(build)
    openings = []
    for index, _ in enumerate(RACE_OFFSETS):
        target = cells(60 + 40 * index, (3.0, 4.5, 3.5))
        build.sweep(target).advance(16)
        openings.append(len(build.records))
        build.sweep(target).advance(16)
        empties(build, 3, 16)
    records = pace(build.records)

    flush = regs.CTRL_ENABLE | regs.CTRL_FLUSH
    events = [start_write(records, opening, offset, "CTRL", flush)
              for opening, offset in zip(openings, RACE_OFFSETS)]
    params = {"start_cfg_before": 0, "start_cfg_at": 0, "start_cfg_after": 0,
              "start_enable_at": 0, "start_flush_at": 1, "start_flush_after": 1,
              "flush_sweep_waiting": 1}
    return PlxScene("plx_start_flush", seed, records, settings(),
                    events=events, params=params)


def plx_flush_pass_end(seed=SEEDS["plx_flush_pass_end"], offsets=range(1, 49),
                       name="plx_flush_pass_end", meets=1):
    """FLUSH written at every cycle over the end of a pass, one write per sweep.

    Each raced sweep holds two targets, and the next sweep, an empty one,
    follows its summary at once, so that it waits at the end of the pass.
    The write moves one cycle later from pair to pair, and the testbench
    counts the write that meets the end of the pass. The model places every
    flush before the waiting sweep, as the specification does for a write at
    or before the end of the pass. A flush after the empty sweep would close
    the same plots with the same records, so the records do not show which
    write met the end of the pass, and the testbench asserts the order.
    """
    build = StreamBuilder(seq=0x2200, azimuth=0x1000, cells=512)
    lead_in(build)
    target = cells(80, (3.0, 4.0, 3.0)) + spots([300])
    waiting = []
    for _ in offsets:
        build.sweep(target).advance(16)
        waiting.append(len(build.records))
        build.sweep([]).advance(16)
    empties(build, 1, 16)
    records = pace(build.records)
    for position in waiting:
        records[position].cycle = records[position - 1].cycle + BEATS
    flush = regs.CTRL_ENABLE | regs.CTRL_FLUSH
    events = []
    for position, offset in zip(waiting, offsets):
        at = records[position - 1].cycle + SWEEP_START_LAG + offset - ACCESS_LAG
        events.append((position, RaceAnchor("c%d" % at), "CTRL", flush))
    return PlxScene(name, seed, records, settings(GAP_AZ=15),
                    events=events, params={"flush_pass_end_min": meets})


def plx_flush_waiting(seed=SEEDS["plx_flush_waiting"]):
    """FLUSH written early in the pass, so that the flush and the next sweep both wait."""
    return plx_flush_pass_end(seed, offsets=range(1, 6), name="plx_flush_waiting", meets=0)


def plx_stall_beat(seed=SEEDS["plx_stall_beat"]):
    """A beat offered in the cycle the open sweep would stall, with a flush due.

    The sweep's records stop inside the sweep, FLUSH is written during the
    pause, and the next record of the sweep comes after exactly the idle
    count of a stall. The sweep does not stall, so it ends at its summary
    and the flush follows its pass.
    """
    build = StreamBuilder(seq=610, azimuth=0x2400, cells=512)
    lead_in(build)
    target = cells(300, (3.0, 4.0, 4.5, 3.5))
    for _ in range(2):
        build.sweep(target).advance(16)
    pause = len(build.records) + 2
    for _ in range(3):
        build.sweep(target).advance(16)
    empties(build, 3, 16)
    records = pace(build.records)
    last_beat = records[pause - 1].cycle + BEATS - 1
    delay(records, pause, last_beat + casefile.STALL_IDLE + 1 - records[pause].cycle)
    flush_at = last_beat + casefile.STALL_IDLE // 2
    events = [(pause, "c%d" % flush_at, "CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)]
    return PlxScene("plx_stall_beat", seed, records, settings(), events=events,
                    params={"watchdog": 2 * casefile.STALL_IDLE})


def plx_irq_clear_flush(seed=SEEDS["plx_irq_clear_flush"], writes=16):
    """FLUSH_DONE cleared at every cycle around the end of a flush.

    Each of three flushes of six plots is followed by a train of clears.
    The APB host needs three cycles per access, so the trains start one
    cycle apart and together meet every cycle. The last clears come after
    the flush, so FLUSH_DONE ends clear in the model and in the block, and
    the testbench asserts that a clear that met the event left the bit set.
    """
    build = StreamBuilder(seq=420, azimuth=0x3300, cells=512)
    lead_in(build)
    row = spots([40 + 60 * k for k in range(6)])
    flushed = []
    for _ in range(3):
        for _ in range(2):
            build.sweep(row).advance(16)
        flushed.append(len(build.records))
    build.sweep(row).advance(16)
    empties(build, 2, 16)
    records = pace(build.records)
    for position in flushed:
        delay(records, position, 4 * writes)
    flush = regs.CTRL_ENABLE | regs.CTRL_FLUSH
    events = []
    for phase, position in enumerate(flushed):
        start = records[position - 1].cycle + SWEEP_GAP // 2
        events.append((position, "c%d" % start, "CTRL", flush))
        events += [(position, "c%d" % (start + 3 + phase + 3 * k), "IRQ_STATUS",
                    regs.IRQ_FLUSH_DONE) for k in range(writes)]
    return PlxScene("plx_irq_clear_flush", seed, records, settings(GAP_AZ=3),
                    events=events, params={"flush_end_clear_min": 1})


# -----------------------------------------------------------------------------
# Counter reads and queue frees raced against their events
# -----------------------------------------------------------------------------
def count_read(records, position, offset, register):
    """A read whose setup cycle lies `offset` cycles from the increment of record `position`.

    The increment falls COUNT_LAG cycles after the tlast beat. A read in or
    before that cycle returns the value before the record.
    """
    at = records[position].cycle + BEATS - 1 + COUNT_LAG + offset
    return (position + (offset > 0), RaceAnchor("c%d" % at), "READ", (register, 0xFFFFFFFF))


def plx_count_read(seed=SEEDS["plx_count_read"]):
    """Counter reads one cycle before, in and one cycle after their increments.

    Each raced sweep holds two good detections, one whose level is not above
    its threshold and its summary. CNT_RECORDS is raced at the second
    detection, CNT_INPUT_ERR at the bad one and CNT_SWEEPS at the summary,
    all at the sweep's offset. The plot then closes into a stalled sink,
    which is released so that a read of CNT_REPORTED meets the tlast beat of
    its record, and a read three cycles later sees the new count.
    """
    build = StreamBuilder(seq=0x6100, azimuth=0x5000, cells=512)
    lead_in(build)
    raced = []
    for _ in RACE_OFFSETS:
        raced.append(len(build.records))
        build.sweep(cells(200, (3.0, 4.0)) + [(230, BASE, BASE)]).advance(16)
    stall = len(build.records)
    empties(build, 3, 16)
    release = len(build.records)
    empties(build, 2, 16)
    records = pace(build.records)

    events = [(stall, None, "SINK", 1)]
    for opening, offset in zip(raced, RACE_OFFSETS):
        events += [count_read(records, opening + 1, offset, "CNT_RECORDS"),
                   count_read(records, opening + 2, offset, "CNT_INPUT_ERR"),
                   count_read(records, opening + 3, offset, "CNT_SWEEPS")]
    until = records[release - 1].cycle + SWEEP_GAP // 2
    last_beat = until + PLOT_BEATS
    events += [(release, RaceAnchor("c%d" % last_beat), "READ", ("CNT_REPORTED", 0xFFFFFFFF)),
               (release, RaceAnchor("c%d" % until), "SINK", 0),
               (release, RaceAnchor("c%d" % (last_beat + 3)), "READ", ("CNT_REPORTED", 0xFFFFFFFF))]
    params = {"count_read_before": 3, "count_read_at": 4, "count_read_after": 3}
    return PlxScene("plx_count_read", seed, records, settings(), events=events,
                    params=params)


def close_free(name, seed, offset, plot_max=8, opened=1):
    """Flushed closes from `offset` cycles after the cycle in which a queue entry is freed.

    With the sink stalled, PLOT_MAX + REPORT_HELD closes fill the report
    path and the close queue while `opened` targets stay open. The sink is
    then released, so the held record leaves and its tlast beat frees the
    head entry at the end of cycle QUEUE_FREE_LAG. FLUSH is written so that
    the flush closes its first plot at the free plus `offset`. The model
    places the closes against the free, and a later target closes at the
    end and carries the drops after the last queued close in its lost count.
    """
    build = StreamBuilder(seq=0x6200, azimuth=0x5800, cells=1024)
    lead_in(build)
    stall = len(build.records)
    queue_sweeps(build, plot_max + REPORT_HELD, 100)
    build.sweep(spots(range(600, 600 + 10 * opened, 10))).advance(16)
    flush = len(build.records)
    build.sweep(spots([700])).advance(16)
    records = pace(build.records, gap=DRAIN_GAP)

    until = records[flush - 1].cycle + DRAIN_GAP // 2
    last_beat = until + PLOT_BEATS
    write = last_beat + QUEUE_FREE_LAG + offset - FLUSH_CLOSE_LAG
    events = [(stall, None, "SINK", 1),
              (flush, None, "SENT", QUEUE_FREE_LAG + offset)]
    events += [(flush, RaceAnchor("c%d" % (write - ACCESS_LAG)), "CTRL",
                regs.CTRL_ENABLE | regs.CTRL_FLUSH),
               (flush, RaceAnchor("c%d" % until), "SINK", 0)]
    params = {"report_held": REPORT_HELD, "flush_tlast_gap": write - last_beat}
    return PlxScene(name, seed, records, settings(GAP_AZ=0), events=events,
                    plot_max=plot_max, params=params)


def plx_close_before_free(seed=SEEDS["plx_close_before_free"]):
    return close_free("plx_close_before_free", seed, -1)


def plx_close_at_free(seed=SEEDS["plx_close_at_free"]):
    return close_free("plx_close_at_free", seed, 0)


def plx_close_after_free(seed=SEEDS["plx_close_after_free"]):
    return close_free("plx_close_after_free", seed, 1)


def plx_flush_many_at_free(seed=SEEDS["plx_flush_many_at_free"]):
    """Four plots flushed from the cycle in which a full queue frees its head.

    The closes fall in cycles 3 to 6 after the tlast beat, so the first is
    dropped, the second takes the freed entry and the last two are dropped.
    """
    return close_free("plx_flush_many_at_free", seed, 0, opened=4)


def plx_flush_many_before_free(seed=SEEDS["plx_flush_many_before_free"]):
    """Four plots flushed from cycle 2 after the tlast beat.

    The head entry is still freed at the end of cycle 3, so the close in
    cycle 4 takes it and the other three are dropped.
    """
    return close_free("plx_flush_many_before_free", seed, -1, opened=4)


def plx_flush_many_early(seed=SEEDS["plx_flush_many_early"]):
    """Four plots flushed in cycles 1 to 4 after the tlast beat, so all four are dropped.

    The FLUSH write has its access cycle one cycle before the tlast beat.
    """
    return close_free("plx_flush_many_early", seed, -2, opened=4)

# -----------------------------------------------------------------------------
# Plots taken with their live boundary
# -----------------------------------------------------------------------------
SPLIT_PAIR = (9.0, 8.0, 6.5, 9.0, 9.0, 8.0, 8.0)


def plx_seal_ageout(seed=SEEDS["plx_seal_ageout"]):
    """A plot that ages out with its live boundary ends the component below it.

    Valleys split two runs into pairs of plots with a boundary between each
    pair, and a plot with no boundary lies below each pair. The lower plot of
    each pair misses a sweep, and three sweeps later it ages out on arrival
    while its boundary ends the component below. That component closes by
    ageing at 100 and by azimuth split at 300, and both closes follow the
    age-out close.
    """
    build = StreamBuilder(seq=0x3100, azimuth=0x2800, cells=512)
    lead_in(build)
    pair_low = cells(100, SPLIT_PAIR) + cells(300, SPLIT_PAIR)
    upper = cells(103, SPLIT_PAIR[3:]) + cells(303, SPLIT_PAIR[3:])
    build.sweep(sorted(cells(50, (3.0, 3.0)) + cells(250, (9.0, 9.0)) + pair_low)).advance(16)
    build.sweep(sorted(cells(50, (3.0, 3.0)) + cells(250, (6.5, 6.5)) + upper)).advance(16)
    build.sweep(sorted(cells(250, (9.0, 9.0)) + upper), skip=2).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_seal_ageout", seed, build.records,
                    settings(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2))


def plx_seal_pass_end(seed=SEEDS["plx_seal_pass_end"]):
    """A component taken with its boundary ends the pass, then two flushes.

    The upper plot of a split pair ages out behind the lower one, which is
    extended and taken with its boundary, so the pass ends on both. The
    boundary has no plot above it any more, so a shallow run over both
    cells is not cut in the next sweep. FLUSH is then written during a pass
    that writes a list of one plot, and during a pass that empties the list.
    """
    build = StreamBuilder(seq=0x3200, azimuth=0x2900, cells=512)
    lead_in(build)
    build.sweep(cells(100, SPLIT_PAIR)).advance(16)
    build.sweep(cells(100, (9.0, 9.0, 9.0))).advance(16)
    build.sweep(cells(100, (9.0, 9.0, 9.0)), skip=2).advance(16)
    build.sweep(cells(100, (9.0, 8.0, 8.0, 9.0, 9.0))).advance(16)
    one_plot = len(build.records) + 3
    build.sweep(cells(100, (9.0, 9.0, 9.0))).advance(16)
    build.sweep(spots([200])).advance(16)
    emptied = len(build.records)
    build.sweep([], skip=3).advance(16)
    after = len(build.records)
    build.sweep(spots([200])).advance(16)
    empties(build, 4, 16)
    records = pace(build.records)
    flush = regs.CTRL_ENABLE | regs.CTRL_FLUSH
    events = [write_between(records, one_plot, "CTRL", flush)]
    at = records[emptied].cycle + SWEEP_START_LAG + 1 - ACCESS_LAG
    events.append((after, RaceAnchor("c%d" % at), "CTRL", flush))
    return PlxScene("plx_seal_pass_end", seed, records,
                    settings(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2), events=events)


def plx_seal_walk(seed=SEEDS["plx_seal_walk"]):
    """Eight split plots whose boundaries are taken with them, ageing apart.

    The plots meet the pass as a chain of items with boundaries, in which
    some age out on arrival behind a sealed component, some close by ageing
    at their finish and some are extended. The boundary between the two
    survivors stays live and cuts a flat run over both, and a flush follows
    a pass over the two.
    """
    build = StreamBuilder(seq=0x3300, azimuth=0x2A00, cells=512)
    lead_in(build)
    profile = (3.0, 6.0, 6.0, 3.0)

    def plots(which):
        return [cell for k in which for cell in cells(100 + 4 * k, profile)]

    build.sweep(plots(range(8))).advance(16)
    build.sweep(plots((0, 2, 4, 6))).advance(16)
    build.sweep(plots((0, 4))).advance(16)
    build.sweep(plots((4,)), skip=1).advance(16)
    following = len(build.records)
    build.sweep(cells(100, (6.0,) * 20)).advance(16)
    flushed = len(build.records) + 20
    build.sweep(cells(100, (6.0,) * 20)).advance(16)
    empties(build, 4, 16)
    records = pace(build.records)

    # The next sweep follows the walk's summary back to back, so that the
    # reset of the reset runs, at its fifth record, falls in the pass.
    for position in range(following, flushed):
        records[position].cycle = records[position - 1].cycle + BEATS
    events = [write_between(records, flushed, "CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)]
    return PlxScene("plx_seal_walk", seed, records,
                    settings(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2), events=events,
                    params={"reset_at": following + 4})


def plx_seal_new_cut(seed=SEEDS["plx_seal_new_cut"]):
    """A new valley cut between a plot and its live boundary.

    The run that starts below the plot is cut at a valley inside the plot's
    interval, and the next run ends at the plot's boundary. The plot joins
    the lower run before the new cut ends its component, so it is not taken
    with its boundary, and the run between the cuts starts a plot of its own.
    """
    build = StreamBuilder(seq=0x3400, azimuth=0x2B00, cells=512)
    lead_in(build)
    build.sweep(cells(102, (9.0, 9.0, 8.0, 7.0, 6.5, 9.0, 9.0, 8.0, 8.0))).advance(16)
    build.sweep(cells(100, (9.0, 8.0, 7.0, 6.5, 9.0, 9.0, 8.0, 9.0, 9.0, 8.0, 8.0))).advance(16)
    build.sweep(cells(100, (9.0, 9.0, 9.0, 9.0))).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_seal_new_cut", seed, build.records,
                    settings(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2))


# Named cases that fail on the RTL run in test-plx alone until they pass,
# because coverage-plx fails on any failing run.
FAILING = ("plx_flush_many_before_free",)

SCENES = {name: globals()[name] for name in SEEDS}
