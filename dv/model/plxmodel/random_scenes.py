# =============================================================================
# random_scenes.py : constrained random scenes for the plot extractor
# =============================================================================
import random
from dataclasses import dataclass

from . import regs
from .casefile import STALL_IDLE, offer_cycles
from .model import REPORT_HELD, Extractor
from .records import (FLAG_COMMIT, FLAG_LONG, FLAG_MERGED, FLAG_NO_TRIG,
                      FLAG_OVERFLOW, FLAG_OVERRUN, FLAG_SATURATED, FLAG_SHORT,
                      MASK16, Detection, Raw, Summary)
from .scenes import DEFAULTS, PlxScene

# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
SEEDS = {
    "plx_random_dense":    7201,
    "plx_random_extended": 7202,
    "plx_random_capacity": 7203,
    "plx_random_config":   7204,
    "plx_random_errors":   7205,
    "plx_random_stall":    7206,
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# Records follow the detector's slots, one cell every 8 cycles after the
# first decision, so the input never outruns what pk_cfar can send.
Q610 = 1024
SLOT = 8
FIRST_DECISION = 85
EMPTY_SWEEP = 120
START_CYCLE = 400
ROOM = 64
ANCHOR_ROOM = 400
IDLE_PAUSE = STALL_IDLE + 4000
IGNORED_FLAGS = (FLAG_SHORT | FLAG_LONG | FLAG_NO_TRIG | FLAG_OVERRUN
                 | FLAG_SATURATED | FLAG_COMMIT)

READ_COUNTERS = ("CNT_RECORDS", "CNT_SWEEPS", "CNT_INPUT_ERR", "CNT_PLOT_FULL",
                 "CNT_DROPPED")
IRQ_SETTLED = (regs.IRQ_PLOT_FULL | regs.IRQ_DROPPED | regs.IRQ_INPUT_ERR
               | regs.IRQ_FLUSH_DONE)


def pass_tail(plot_max):
    """Cycles after a sweep's last record for its pass and a flush to end."""
    return 3 * plot_max + 32 + 128


def record_cycles(ready_pct):
    """Generous sink time per plot record at a ready percentage."""
    return 2 * max(SLOT, (5 * 100 + ready_pct - 1) // ready_pct) + SLOT


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
@dataclass
class Track:
    """A target over a span of sweeps, moving in range, beam-shaped in azimuth.

    shape holds one level offset (log2 units) per cell of the extent. A dip
    lowers the target for a few sweeps, which can split it in azimuth.
    """
    cell: float
    speed: float
    shape: list
    first: int
    last: int
    peak: float
    detect: float = 1.0
    dip: tuple = None

    def cells(self, rng, sweep):
        if not self.first <= sweep <= self.last:
            return []
        span = max(self.last - self.first, 1)
        x = 2.0 * (sweep - self.first) / span - 1.0
        level = self.peak - 2.0 * x * x
        if self.dip and abs(sweep - self.dip[0]) <= self.dip[2]:
            level -= self.dip[1]
        start = int(round(self.cell + self.speed * (sweep - self.first)))
        out = []
        for k, offset in enumerate(self.shape):
            if rng.random() < self.detect:
                out.append((start + k, level + offset + rng.uniform(-0.2, 0.2)))
        return out


def shape(rng, extent, humps=1):
    """Level offsets over an extent, with `humps` peaks and valleys between."""
    if extent == 1:
        return [0.0]
    centres = sorted(rng.uniform(0, extent - 1) for _ in range(humps))
    width = max(extent / (2.0 * humps), 1.0)
    depth = rng.uniform(1.5, 4.0)
    return [-depth * (min(abs(k - c) for c in centres) / width) ** 2 for k in range(extent)]


def track(rng, cells, sweeps, extent, span, peak, humps=1, detect=(0.8, 1.0),
          speed=0.4, dip=0.15):
    length = rng.randint(*span)
    first = rng.randint(-length // 2, sweeps - 2)
    drift = rng.uniform(-speed, speed)
    width = rng.randint(*extent)
    cell = rng.uniform(-width / 2, cells - width / 2)
    dipped = None
    if rng.random() < dip and length >= 5:
        dipped = (rng.randint(first + 2, first + length - 3), rng.uniform(1.0, 4.0),
                  rng.randint(0, 2))
    return Track(cell, drift, shape(rng, width, humps), first, first + length - 1,
                 rng.uniform(*peak), rng.uniform(*detect), dipped)


# -----------------------------------------------------------------------------
# Azimuth, thresholds and record fields
# -----------------------------------------------------------------------------
def circular(rng, count):
    start = rng.choice((rng.randrange(1 << 16), 0xFFFF - rng.randrange(1024)))
    step = rng.choice((1, 7, 16, 48, 64, 200))
    return [(start + k * step) & MASK16 for k in range(count)]


def sector(rng, count):
    """A sector scan about tag 0 that reverses at random edges."""
    tag = rng.randrange(-2000, 2000)
    step = rng.choice((16, 32, 64, 96))
    direction = rng.choice((1, -1))
    out = []
    for _ in range(count):
        out.append(tag & MASK16)
        if rng.random() < 0.08 or abs(tag + direction * step) > 3000:
            direction = -direction
        tag += direction * step
    return out


def weight(rng, offset, threshold):
    w = max(1, int(offset * Q610))
    return min(w, 0xFFFF - threshold)


# -----------------------------------------------------------------------------
# Stream
# -----------------------------------------------------------------------------
class Stream:
    """Record stream of a random scene, with its events before stamping.

    Each record gets a natural cycle from the detector's slot timing. Events
    are kept as (position, kind, name, value): kind 'r' is issued once the
    records before position are in and every pass has ended, 'c' at a cycle
    between records position - 1 and position, and 'sink' and 'idle' as the
    case folder takes them. stamp() turns them into a scene.
    """

    def __init__(self, rng, cells, seq, tags, time=None, plot_max=256, ready_pct=100):
        self.rng = rng
        self.cells = cells
        self.seq = seq & MASK16
        self.tags = tags
        self.time = time if time is not None else rng.randrange(1 << 64)
        self.interval = rng.choice((40000, 41000, 39000))
        self.plot_max = plot_max
        self.ready_pct = ready_pct
        self.records = []
        self.events = []
        self.room = set()
        self.pauses = set()
        self.sweep_count = 0
        self.cycle = START_CYCLE
        self.ended = None

    # -------------------------------------------------------------------------
    # Records
    # -------------------------------------------------------------------------
    def _add(self, record, cycle):
        record.cycle = cycle
        self.records.append(record)
        return len(self.records) - 1

    def detection(self, cell, level, threshold, cycle, seq=None, azimuth=None):
        record = Detection(range=cell, level=level, threshold=threshold,
                           trigger_time=self.time & ((1 << 64) - 1),
                           seq=self.seq if seq is None else seq & MASK16,
                           azimuth=self.azimuth if azimuth is None else azimuth,
                           mode=self.rng.randrange(16), depth=self.rng.randrange(64))
        return self._add(record, cycle)

    def summary(self, count, cycle, flags=0, seq=None):
        flags |= self.rng.randrange(256) & IGNORED_FLAGS
        record = Summary(seq=self.seq if seq is None else seq & MASK16,
                         azimuth=self.rng.randrange(1 << 16),
                         trigger_time=self.rng.randrange(1 << 64), flags=flags,
                         lost=self.rng.randrange(256), dropped=self.rng.randrange(1 << 16),
                         detections=count, cells=self.cells)
        return self._add(record, cycle)

    def raw(self, words, cycle):
        return self._add(Raw(list(words)), cycle)

    @property
    def azimuth(self):
        return self.tags[self.sweep_count % len(self.tags)]

    def levels(self, detections):
        """(cell, level, threshold) from (cell, offset) pairs, strongest per cell."""
        best = {}
        for cell, offset in detections:
            if 0 <= cell < self.cells and offset > 0:
                best[cell] = max(best.get(cell, 0.0), offset)
        out = []
        for cell in sorted(best):
            threshold = self.threshold()
            w = weight(self.rng, best[cell], threshold)
            out.append((cell, threshold + w, threshold))
        return out

    def threshold(self):
        pick = self.rng.random()
        if pick < 0.01:
            return 0
        if pick < 0.02:
            return 0xFFFE
        return self.rng.randint(6 * Q610, 30 * Q610)

    # -------------------------------------------------------------------------
    # Sweeps
    # -------------------------------------------------------------------------
    def sweep(self, cells, flags=0, summary=True, skip=0, inject=None):
        """One sweep of (cell, level, threshold) in range order.

        inject(stream, index, cycle) may add records after detection index
        (-1 before the first) and returns nothing.
        """
        self.seq = (self.seq + skip) & MASK16
        self.time += skip * self.interval
        start = self.cycle
        last = start
        if inject:
            inject(self, -1, start + FIRST_DECISION - SLOT // 2)
        for index, (cell, level, threshold) in enumerate(cells):
            last = start + FIRST_DECISION + SLOT * cell
            self.detection(cell, level, threshold, last)
            if inject:
                inject(self, index, last + SLOT // 2)
        if cells:
            end = start + FIRST_DECISION + SLOT * self.cells
        else:
            end = start + EMPTY_SWEEP
        if summary:
            self.summary(len(cells), end, flags)
            self.ended = self.seq
        self.seq = (self.seq + 1) & MASK16
        self.time += self.interval
        self.sweep_count += 1
        self.cycle = end + pass_tail(self.plot_max) + 200

    def empties(self, count):
        for _ in range(count):
            self.sweep([])

    # -------------------------------------------------------------------------
    # Events
    # -------------------------------------------------------------------------
    def between_sweeps(self, name, value):
        """A write issued once every pass has ended, before the next record."""
        self.events.append((len(self.records), "r", name, value))

    def read(self, register, mask=0xFFFFFFFF):
        self.events.append((len(self.records), "r", "READ", (register, mask)))

    def at_cycle(self, name, value):
        """A write between the last record so far and the next one."""
        position = len(self.records)
        if self.records and isinstance(self.records[-1], Summary):
            self.cycle = max(self.cycle, self.records[-1].cycle + pass_tail(self.plot_max) + 200)
        self.room.add(position)
        self.events.append((position, "c", name, value))

    def sink(self, stalled):
        self.events.append((len(self.records), "sink", "SINK", int(stalled)))

    def pause(self):
        """The input stops long enough for an open sweep to stall."""
        self.pauses.add(len(self.records))
        self.events.append((len(self.records), "idle", "IDLE", 0))


# -----------------------------------------------------------------------------
# Model runs before stamping
# -----------------------------------------------------------------------------
def trial(stream, fields, plot_max, enable=True):
    """Closes caused at each record and whether the input is settled after it.

    The sink is taken as open, and READ events are skipped.
    """
    model = Extractor(plot_max)
    for name, value in fields.items():
        model.write(name, value)
    if enable:
        model.write("CTRL", regs.CTRL_ENABLE)
    events = sorted(stream.events, key=lambda event: event[0])
    closes = []
    settled = []
    opened = []
    for index, record in enumerate(stream.records):
        before = len(model.closes)
        while events and events[0][0] == index:
            _, kind, name, value = events.pop(0)
            if kind == "idle":
                model.stall_input()
            elif kind in ("r", "c") and name != "READ":
                model.write(name, value)
        model.beats(record.beats())
        closes.append(len(model.closes) - before)
        settled.append(model.sweep is None and not model.pending_beats)
        opened.append(len(model.open))
    return closes, settled, opened


def place_anchors(stream, settled):
    """Move each 'r' event to the first position at which the input is settled."""
    moved = []
    for position, kind, name, value in stream.events:
        if kind == "r":
            while 0 < position < len(stream.records) and not settled[position - 1]:
                position += 1
        moved.append((position, kind, name, value))
    stream.events = sorted(moved, key=lambda event: event[0])


# -----------------------------------------------------------------------------
# Stamping
# -----------------------------------------------------------------------------
def stamp(stream, closes):
    """Final cycles of every record.

    A record whose processing closes plots waits until the sink has taken
    every earlier plot, so the close queue never fills while the sink is
    open and the model's reading of an open sink holds. Before a sink stall
    the queue is drained, and after its release it gets time to empty.
    """
    tail = pass_tail(stream.plot_max)
    per_plot = record_cycles(stream.ready_pct)
    sinks = {position: value for position, kind, _, value in stream.events if kind == "sink"}
    anchors = {position for position, kind, _, _ in stream.events if kind == "r"}
    shift = 0
    busy = 0
    stalled = False
    previous = None
    for index, record in enumerate(stream.records):
        cycle = record.cycle + shift
        if previous is not None:
            floor = previous[0] + len(previous[1].beats())
            if index in stream.room:
                floor = max(floor, previous[0] + ROOM)
            if index in anchors:
                floor = max(floor, previous[0] + ANCHOR_ROOM)
            if index in stream.pauses:
                floor = max(floor, previous[0] + IDLE_PAUSE)
            if index in sinks and sinks[index]:
                floor = max(floor, 2 * busy - previous[0] + 2)
            cycle = max(cycle, floor)
        if closes[index] and not stalled:
            cycle = max(cycle, busy)
        if index in sinks:
            edge = (previous[0] + cycle) // 2
            stalled = bool(sinks[index])
            if not stalled:
                busy = max(busy, edge) + (stream.plot_max + REPORT_HELD + 2) * per_plot
        shift = cycle - record.cycle
        record.cycle = cycle
        if closes[index] and not stalled:
            busy = max(busy, cycle + tail) + closes[index] * per_plot
        previous = (cycle, record)


def scene_events(stream):
    """Case folder events, with record-count anchors and write cycles."""
    offered = offer_cycles(stream.records)
    tlasts = [0]
    for record in stream.records:
        tlasts.append(tlasts[-1] + sum(last for _, last in record.beats()))
    tail = pass_tail(stream.plot_max)
    out = []
    for position, kind, name, value in stream.events:
        if kind == "r":
            out.append((position, "r%d" % tlasts[position], name, value))
        elif kind == "c":
            low, high = offered[position - 1], offered[position]
            if isinstance(stream.records[position - 1], Summary):
                cycle = low + tail
            else:
                cycle = (low + high) // 2
            assert low + 16 <= cycle <= high - 16, "no room for a write at %d" % position
            out.append((position, "c%d" % cycle, name, value))
        else:
            out.append((position, None, name, value))
    return out


def finish(stream, name, seed, fields, notes=(), params=None, enable=True, trailing=None):
    """Close every plot with empty sweeps, check the model's premises, and stamp."""
    gap_az = max([fields["GAP_AZ"]] + [v for _, k, n, v in stream.events
                                       if n == "GAP_AZ" and isinstance(v, int) and v <= 15])
    stream.empties(trailing if trailing is not None else gap_az + 2)
    closes, settled, _ = trial(stream, fields, stream.plot_max, enable)
    place_anchors(stream, settled)
    closes, settled, opened = trial(stream, fields, stream.plot_max, enable)
    assert all(settled[position - 1] for position, kind, _, _ in stream.events
               if kind == "r" and position > 0), "anchor inside a sweep"
    stamp(stream, closes)
    events = scene_events(stream)
    extra = dict(params or {})
    if stream.pauses:
        extra["watchdog"] = 2 * STALL_IDLE
    if any(kind == "sink" for _, kind, _, _ in stream.events):
        extra["report_held"] = REPORT_HELD
    notes = tuple(notes) + ("random scene, seed %d, peak of %d open plots" % (seed, max(opened)),)
    return PlxScene(name, seed, stream.records, fields, events=events,
                    plot_max=stream.plot_max, enable=enable, ready_pct=stream.ready_pct,
                    params=extra, notes=notes)


# -----------------------------------------------------------------------------
# Scene helpers
# -----------------------------------------------------------------------------
def clutter(rng, cells, rate):
    count = min(cells, int(rng.expovariate(1.0 / rate))) if rate else 0
    return [(rng.randrange(cells), rng.uniform(0.02, 1.5)) for _ in range(count)]


def band(rng, cells, length):
    start = rng.randrange(max(cells - length, 1))
    return [(start + k, rng.uniform(1.0, 1.4)) for k in range(length) if rng.random() < 0.95]


def field_sweep(stream, tracks, sweep, rate, extra=()):
    rng = stream.rng
    found = [c for t in tracks for c in t.cells(rng, sweep)]
    found += clutter(rng, stream.cells, rate)
    found += list(extra)
    return stream.levels(found)


def random_fields(rng, **fixed):
    fields = dict(DEFAULTS)
    fields.update(
        GAP_R=rng.randint(0, 3),
        GAP_AZ=rng.choice((0, 1, 1, 2, 2, 3, 4)),
        SPLIT_DROP=rng.choice((0, int(rng.uniform(0.5, 3.0) * Q610),
                               int(rng.uniform(0.5, 3.0) * Q610))),
        EXT_R=rng.choice((rng.randint(8, 64), 255)),
        EXT_AZ=rng.choice((rng.randint(4, 32), 255)),
        MIN_CELLS=rng.choice((1, 1, 2, 3)),
        MIN_SWEEPS=rng.choice((1, 1, 2)))
    fields.update(fixed)
    return fields


def status_reads(stream):
    stream.read("STATUS", regs.STATUS_MASK)
    for name in READ_COUNTERS:
        stream.read(name)
    stream.read("IRQ_STATUS", IRQ_SETTLED)


# -----------------------------------------------------------------------------
# Themes
# -----------------------------------------------------------------------------
def plx_random_dense(seed=SEEDS["plx_random_dense"]):
    """Crowded small targets and clutter, close enough to merge and split."""
    rng = random.Random(seed)
    sweeps = rng.randint(60, 80)
    cells = rng.choice((384, 512))
    stream = Stream(rng, cells, rng.randrange(1 << 16), circular(rng, sweeps + 32))
    fields = random_fields(rng)
    tracks = [track(rng, cells, sweeps, (1, 8), (2, 16), (0.5, 6.0),
                    humps=rng.choice((1, 1, 2)), speed=0.6)
              for _ in range(rng.randint(25, 40))]
    rate = rng.uniform(2, 8)
    stream.sweep([])
    for sweep in range(sweeps):
        stream.sweep(field_sweep(stream, tracks, sweep, rate))
        if rng.random() < 0.1:
            status_reads(stream)
    return finish(stream, "plx_random_dense", seed, fields)


def plx_random_extended(seed=SEEDS["plx_random_extended"]):
    """Long targets and bands, cut by EXT_R, EXT_AZ and valleys."""
    rng = random.Random(seed)
    sweeps = rng.randint(40, 55)
    cells = 1024
    stream = Stream(rng, cells, rng.randrange(1 << 16), circular(rng, sweeps + 32))
    fields = random_fields(rng, EXT_R=rng.randint(6, 48), EXT_AZ=rng.randint(3, 20),
                           SPLIT_DROP=int(rng.uniform(0.5, 2.5) * Q610))
    tracks = [track(rng, cells, sweeps, (10, 120), (6, 40), (2.0, 8.0),
                  humps=rng.randint(1, 4), detect=(0.9, 1.0), speed=0.3, dip=0.5)
              for _ in range(rng.randint(4, 8))]
    bands = [(rng.randrange(sweeps), rng.randint(2, 8), rng.randint(40, 200))
             for _ in range(rng.randint(1, 3))]
    stream.sweep([])
    for sweep in range(sweeps):
        extra = []
        for first, count, length in bands:
            if first <= sweep < first + count:
                extra += band(rng, cells, length)
        stream.sweep(field_sweep(stream, tracks, sweep, 1.0, extra))
        if rng.random() < 0.1:
            status_reads(stream)
    return finish(stream, "plx_random_extended", seed, fields)


def plx_random_capacity(seed=SEEDS["plx_random_capacity"], plot_max=8):
    """More targets than PLOT_MAX, so runs are lost and ids churn."""
    rng = random.Random(seed)
    sweeps = rng.randint(50, 70)
    cells = 512
    stream = Stream(rng, cells, rng.randrange(1 << 16), circular(rng, sweeps + 32),
                    plot_max=plot_max)
    fields = random_fields(rng, GAP_AZ=rng.randint(0, 3))
    tracks = [track(rng, cells, sweeps, (1, 6), (2, 20), (0.5, 5.0), speed=0.5)
              for _ in range(rng.randint(12, 24))]
    rate = rng.uniform(3, 10)
    stream.sweep([])
    for sweep in range(sweeps):
        stream.sweep(field_sweep(stream, tracks, sweep, rate))
        if rng.random() < 0.15:
            status_reads(stream)
    return finish(stream, "plx_random_capacity", seed, fields)


CONFIG_RANGES = {
    "GAP_R":      lambda rng: rng.randint(0, 3),
    "GAP_AZ":     lambda rng: rng.choice((rng.randint(0, 4), rng.randint(0, 15))),
    "SPLIT_DROP": lambda rng: rng.choice((0, rng.randint(256, 4096), rng.randrange(1 << 16))),
    "EXT_R":      lambda rng: rng.choice((rng.randint(1, 16), rng.randint(16, 255))),
    "EXT_AZ":     lambda rng: rng.choice((rng.randint(1, 8), rng.randint(8, 255))),
    "MIN_CELLS":  lambda rng: rng.choice((1, rng.randint(1, 8), rng.randint(1, 255))),
    "MIN_SWEEPS": lambda rng: rng.choice((1, rng.randint(1, 4), rng.randint(1, 16))),
}


def illegal(rng, name):
    _, mask, low, high, _ = regs.FIELDS[name]
    choices = [high + 1 + rng.randrange(4), mask + 1, 1 << rng.randint(16, 31)]
    if low:
        choices.append(0)
    return rng.choice([value for value in choices if value & ~0xFFFFFFFF == 0
                       and (value & ~mask or not low <= value <= high)])


def plx_random_config(seed=SEEDS["plx_random_config"]):
    """Legal and refused configuration writes between and inside sweeps."""
    rng = random.Random(seed)
    sweeps = rng.randint(60, 80)
    cells = 512
    stream = Stream(rng, cells, rng.randrange(1 << 16), circular(rng, sweeps + 32))
    fields = random_fields(rng)
    tracks = [track(rng, cells, sweeps, (1, 12), (2, 24), (0.5, 6.0),
                    humps=rng.choice((1, 2)), speed=0.5, dip=0.3)
              for _ in range(rng.randint(15, 25))]
    stream.sweep([])
    for sweep in range(sweeps):
        pick = rng.random()
        if pick < 0.4:
            for name in rng.sample(sorted(CONFIG_RANGES), rng.randint(1, 3)):
                value = illegal(rng, name) if rng.random() < 0.1 else CONFIG_RANGES[name](rng)
                stream.between_sweeps(name, value)
        found = field_sweep(stream, tracks, sweep, 3.0)
        if pick > 0.85 and len(found) >= 2:
            name = rng.choice(sorted(CONFIG_RANGES))
            split = rng.randint(1, len(found) - 1)
            stream.sweep(found, inject=lambda s, index, cycle, split=split, name=name:
                         s.at_cycle(name, CONFIG_RANGES[name](s.rng))
                         if index == split - 1 else None)
        else:
            stream.sweep(found)
        if rng.random() < 0.1:
            status_reads(stream)
    return finish(stream, "plx_random_config", seed, fields)


# -----------------------------------------------------------------------------
# Errors, sequence and azimuth
# -----------------------------------------------------------------------------
def word0(kind, rest=0):
    return (kind & 0xF) << 60 | rest


def malformed(stream, cycle):
    """One record that breaks the format, of a random kind."""
    rng = stream.rng
    beats = Detection(range=rng.randrange(stream.cells), level=0x9000, threshold=0x8000,
                      trigger_time=stream.time, seq=stream.seq,
                      azimuth=stream.azimuth).beats()
    kind = rng.randrange(5)
    if kind == 0:
        bad = rng.choice((0, 3, 4, 7, 15))
        stream.raw([(word0(bad, rng.randrange(1 << 60)), 0), beats[1], beats[2]], cycle)
    elif kind == 1:
        stream.raw([(beats[0][0], 1)], cycle)
    elif kind == 2:
        stream.raw([beats[0], (beats[1][0], 1)], cycle)
    elif kind == 3:
        stream.raw([beats[0], beats[1], (beats[2][0], 0)]
                   + [(rng.randrange(1 << 64), 0)] * rng.randint(0, 2) + [(0, 1)], cycle)
    else:
        stream.raw([(word0(rng.choice((0, 5)), 0), 1)], cycle)


def bad_detection(stream, cycle, previous):
    """A detection that fails the level, range or sequence check."""
    rng = stream.rng
    kind = rng.randrange(3)
    threshold = rng.randint(0x1000, 0xF000)
    if kind == 0 or (kind == 1 and previous is None):
        level = threshold - rng.randint(0, 0x400)
        stream.detection(rng.randrange(stream.cells), level, threshold, cycle)
    elif kind == 1:
        cell = max(previous - rng.randint(0, 3), 0)
        stream.detection(cell, threshold + 0x800, threshold, cycle)
    elif stream.ended is not None:
        stream.detection(rng.randrange(stream.cells), threshold + 0x800, threshold, cycle,
                         seq=stream.ended)


def plx_random_errors(seed=SEEDS["plx_random_errors"]):
    """Malformed records, sequence gaps and wraps, flags, FLUSH and ENABLE.

    The scan reverses and crosses tag 0, the sequence numbers start near the
    wrap, and the detector may stop for good inside a sweep while a flush
    is due, so that the open sweep stalls.
    """
    rng = random.Random(seed)
    sweeps = rng.randint(60, 80)
    cells = 512
    seq = rng.choice((0x10000 - rng.randint(5, 40), rng.randrange(1 << 16)))
    stream = Stream(rng, cells, seq, sector(rng, sweeps + 64),
                    time=(1 << 64) - rng.randint(1, 40) * 40000)
    fields = random_fields(rng, GAP_AZ=rng.randint(1, 4))
    tracks = [track(rng, cells, sweeps, (1, 10), (3, 24), (0.5, 6.0),
                    humps=rng.choice((1, 2)), speed=0.5)
              for _ in range(rng.randint(10, 20))]
    enabled = True
    stop = rng.randint(sweeps // 3, 2 * sweeps // 3) if rng.random() < 0.5 else None
    stream.sweep([])
    for sweep in range(sweeps):
        found = field_sweep(stream, tracks, sweep, 3.0)
        rate = rng.choice((0.0, 0.05, 0.15))
        write = None
        if rng.random() < 0.15:
            flush = rng.random() < 0.6
            enabled = not enabled if rng.random() < 0.5 else enabled
            write = (regs.CTRL_ENABLE if enabled else 0) | (regs.CTRL_FLUSH if flush else 0)
        where = rng.randint(1, len(found)) if found else 0

        def inject(s, index, cycle, found=found, rate=rate, write=write, where=where):
            if write is not None and 0 <= index == where - 1 < len(found) - 1:
                s.at_cycle("CTRL", write)
            if rng.random() < rate:
                malformed(s, cycle)
            elif rng.random() < rate:
                bad_detection(s, cycle, found[index][0] if index >= 0 else None)

        pick = rng.random()
        flags = 0
        if pick < 0.08:
            flags = FLAG_OVERFLOW
        elif pick < 0.14:
            flags = FLAG_MERGED
        elif pick < 0.18:
            flags = FLAG_OVERFLOW | FLAG_MERGED
        skip = 0
        if rng.random() < 0.1:
            skip = rng.choice((1, 2, rng.randint(1, 20), rng.randrange(1 << 16)))
        summary = rng.random() > 0.08
        if sweep == stop:
            stream.sweep(found[:len(found) // 2], summary=False, skip=skip, inject=inject)
            stream.pause()
            stream.at_cycle("CTRL", (regs.CTRL_ENABLE if enabled else 0) | regs.CTRL_FLUSH)
            stream.detection(rng.randrange(cells), 0x9000, 0x8000, stream.cycle,
                             seq=(stream.seq - 1) & MASK16)
            stream.seq = rng.choice((0, rng.randrange(1 << 16)))
            continue
        stream.sweep(found, flags=flags, summary=summary, skip=skip, inject=inject)
        if write is not None and where >= len(found):
            stream.at_cycle("CTRL", write)
        if rng.random() < 0.05 and stream.ended is not None:
            stream.summary(0, stream.cycle - 100, seq=stream.ended)
        if summary and rng.random() < 0.1:
            status_reads(stream)
    if not enabled:
        stream.at_cycle("CTRL", regs.CTRL_ENABLE)
    return finish(stream, "plx_random_errors", seed, fields)


# -----------------------------------------------------------------------------
# Sink backpressure
# -----------------------------------------------------------------------------
def plx_random_stall(seed=SEEDS["plx_random_stall"], plot_max=8, qualify_all=False):
    """A random sink ready percentage and one full stall that fills the queue.

    MIN_CELLS and MIN_SWEEPS are drawn as in the other themes, so rejected
    plots meet the report path both while it holds fewer than two plots and
    while it holds two. qualify_all keeps both at 1, as the seeds kept
    before that draw were run.
    """
    rng = random.Random(seed)
    sweeps = rng.randint(50, 70)
    cells = 256
    ready = rng.choice((10, 25, 40, 60, 80, 95))
    stream = Stream(rng, cells, rng.randrange(1 << 16), circular(rng, sweeps + 32),
                    plot_max=plot_max, ready_pct=ready)
    fixed = {"MIN_CELLS": 1, "MIN_SWEEPS": 1} if qualify_all else {}
    fields = random_fields(rng, GAP_AZ=rng.randint(0, 2), **fixed)
    tracks = [track(rng, cells, sweeps, (1, 5), (1, 10), (0.5, 5.0), speed=0.5)
              for _ in range(rng.randint(8, 16))]
    first = rng.randint(5, sweeps // 2)
    last = first + rng.randint(8, 20)
    stream.sweep([])
    for sweep in range(sweeps):
        if sweep == first:
            stream.sink(True)
        if sweep == last:
            stream.sink(False)
        stream.sweep(field_sweep(stream, tracks, sweep, rng.uniform(1.5, 5.0)))
    if last >= sweeps:
        stream.sink(False)
    return finish(stream, "plx_random_stall", seed, fields,
                  notes=("sink ready %d %%, stalled from sweep %d to %d" % (ready, first, last),))


# -----------------------------------------------------------------------------
# Seeds kept from soak runs
# -----------------------------------------------------------------------------
# Each seed failed in make plx-soak and is kept as a case of its own.
KEPT = {
    "plx_random_capacity_s15": ("plx_random_capacity", 15),
    "plx_random_capacity_s16": ("plx_random_capacity", 16),
    "plx_random_config_s4":    ("plx_random_config", 4),
    "plx_random_config_s12":   ("plx_random_config", 12),
    "plx_random_config_s17":   ("plx_random_config", 17),
    "plx_random_errors_s8":    ("plx_random_errors", 8),
    "plx_random_errors_s11":   ("plx_random_errors", 11),
    "plx_random_extended_s11": ("plx_random_extended", 11),
    "plx_random_extended_s25": ("plx_random_extended", 25),
    "plx_random_extended_s27": ("plx_random_extended", 27),
    "plx_random_extended_s32": ("plx_random_extended", 32),
    "plx_random_extended_s33": ("plx_random_extended", 33),
    "plx_random_extended_s35": ("plx_random_extended", 35),
    "plx_random_extended_s38": ("plx_random_extended", 38),
    "plx_random_capacity_s32": ("plx_random_capacity", 32),
    "plx_random_config_s35":   ("plx_random_config", 35),
    "plx_random_errors_s23":   ("plx_random_errors", 23),
    "plx_random_stall_s22":    ("plx_random_stall", 22, {"qualify_all": True}),
    "plx_random_stall_s32":    ("plx_random_stall", 32, {"qualify_all": True}),
    "plx_random_stall_s36":    ("plx_random_stall", 36, {"qualify_all": True}),
    "plx_random_stall_s39":    ("plx_random_stall", 39, {"qualify_all": True}),
    "plx_random_stall_s42":    ("plx_random_stall", 42),
    "plx_random_stall_s47":    ("plx_random_stall", 47),
}


def kept(name, theme, seed, options=None):
    def scene(seed=seed):
        out = globals()[theme](seed, **(options or {}))
        out.name = name
        return out
    return scene


THEMES = tuple(SEEDS)
SCENES = {name: globals()[name] for name in SEEDS}
SCENES.update({name: kept(name, *entry) for name, entry in KEPT.items()})
