# =============================================================================
# records.py : CFAR report records and the record-stream builder
# =============================================================================
"""Records of the CFAR report port, as the plot extractor receives them.

A record is three 64-bit beats with tlast on the third (detector interface
specification, Section 5.1). A beat is held as a (word, tlast) pair. Each
record may carry the cycle at which the CFAR offers it (``cycle``), which
the case writer turns into idle gaps. A record without a cycle follows the
previous one at once.
"""
from dataclasses import dataclass, field
from typing import List, Optional, Tuple

from pkmodel import regs

TYPE_DETECTION = 1
TYPE_SUMMARY = 2
BEATS = 3

FLAG_OVERFLOW = regs.FLAG_OVERFLOW
FLAG_SHORT = regs.FLAG_SHORT
FLAG_LONG = regs.FLAG_LONG
FLAG_NO_TRIG = regs.FLAG_NO_TRIG
FLAG_OVERRUN = regs.FLAG_OVERRUN
FLAG_SATURATED = regs.FLAG_SATURATED
FLAG_MERGED = regs.FLAG_MERGED
FLAG_COMMIT = regs.FLAG_COMMIT

MASK16 = 0xFFFF
MASK64 = (1 << 64) - 1

Beat = Tuple[int, int]


# -----------------------------------------------------------------------------
# Record types
# -----------------------------------------------------------------------------
@dataclass
class Detection:
    range: int
    level: int
    threshold: int
    trigger_time: int
    seq: int
    azimuth: int
    mode: int = regs.CA
    depth: int = 0
    cycle: Optional[int] = None

    @property
    def weight(self):
        return self.level - self.threshold

    def beats(self) -> List[Beat]:
        word0 = (TYPE_DETECTION << 60 | (self.mode & 0xF) << 56
                 | (self.range & 0xFFF) << 44 | (self.depth & 0x3F) << 38
                 | (self.level & MASK16) << 16 | (self.threshold & MASK16))
        word2 = (self.seq & MASK16) << 48 | (self.azimuth & MASK16) << 32
        return [(word0, 0), (self.trigger_time & MASK64, 0), (word2, 1)]


@dataclass
class Summary:
    seq: int
    azimuth: int
    trigger_time: int
    flags: int = 0
    lost: int = 0
    dropped: int = 0
    detections: int = 0
    cells: int = 0
    cycle: Optional[int] = None

    def beats(self) -> List[Beat]:
        word0 = (TYPE_SUMMARY << 60 | min(self.lost, 255) << 48
                 | (self.flags & 0xFF) << 32 | min(self.dropped, MASK16) << 16)
        word2 = ((self.seq & MASK16) << 48 | (self.azimuth & MASK16) << 32
                 | (self.detections & 0x1FFF) << 16 | (self.cells & 0x1FFF))
        return [(word0, 0), (self.trigger_time & MASK64, 0), (word2, 1)]


@dataclass
class Raw:
    """Beats that need not form a legal record."""
    words: List[Beat] = field(default_factory=list)
    cycle: Optional[int] = None

    def beats(self) -> List[Beat]:
        return list(self.words)


def unpack(words):
    """Record from three beats, or Raw when they break the format."""
    if len(words) != BEATS or [t for _, t in words] != [0, 0, 1]:
        return Raw(list(words))
    word0, time, word2 = (w for w, _ in words)
    kind = word0 >> 60
    seq = word2 >> 48 & MASK16
    azimuth = word2 >> 32 & MASK16
    if kind == TYPE_DETECTION:
        return Detection(range=word0 >> 44 & 0xFFF, level=word0 >> 16 & MASK16,
                         threshold=word0 & MASK16, trigger_time=time, seq=seq,
                         azimuth=azimuth, mode=word0 >> 56 & 0xF,
                         depth=word0 >> 38 & 0x3F)
    if kind == TYPE_SUMMARY:
        return Summary(seq=seq, azimuth=azimuth, trigger_time=time,
                       flags=word0 >> 32 & 0xFF, lost=word0 >> 48 & 0xFF,
                       dropped=word0 >> 16 & MASK16,
                       detections=word2 >> 16 & 0x1FFF, cells=word2 & 0x1FFF)
    return Raw(list(words))


def split_beats(beats):
    """Group a beat list into records at each tlast."""
    out = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat[1]:
            out.append(unpack(current))
            current = []
    if current:
        out.append(Raw(current))
    return out


def stream_beats(records):
    out = []
    for record in records:
        out.extend(record.beats())
    return out


# -----------------------------------------------------------------------------
# Record-stream builder
# -----------------------------------------------------------------------------
class StreamBuilder:
    """Writes a CFAR record stream directly, sweep by sweep.

    Used where the CFAR model is too slow or cannot produce a feature
    (merged summaries at will, bands over thousands of cells, malformed
    records). Sequence numbers wrap at 2^16 and trigger times advance by
    one repetition interval per sweep.
    """

    def __init__(self, seq=0, azimuth=0, trigger_time=0, interval=40000,
                 cells=1024, mode=regs.CA):
        self.seq = seq & MASK16
        self.azimuth = azimuth & MASK16
        self.trigger_time = trigger_time
        self.interval = interval
        self.cells = cells
        self.mode = mode
        self.records = []
        self.cycle = None

    def detection(self, cell, level, threshold, seq=None, azimuth=None, depth=0):
        record = Detection(range=cell, level=level, threshold=threshold,
                           trigger_time=self.trigger_time,
                           seq=self.seq if seq is None else seq,
                           azimuth=self.azimuth if azimuth is None else azimuth,
                           mode=self.mode, depth=depth)
        self.records.append(record)
        return record

    def summary(self, detections, flags=0, lost=0, dropped=0, cells=None):
        record = Summary(seq=self.seq, azimuth=self.azimuth,
                         trigger_time=self.trigger_time, flags=flags, lost=lost,
                         dropped=dropped, detections=detections,
                         cells=self.cells if cells is None else cells)
        self.records.append(record)
        return record

    def sweep(self, cells, flags=0, lost=0, dropped=0, summary=True,
              azimuth=None, skip=0):
        """One sweep from (range, level, threshold) triples in range order.

        skip advances the sequence number past sweeps that left no record.
        The summary counts every listed detection plus the dropped ones.
        """
        self.seq = (self.seq + skip) & MASK16
        if azimuth is not None:
            self.azimuth = azimuth & MASK16
        self.trigger_time += skip * self.interval
        for cell, level, threshold in cells:
            self.detection(cell, level, threshold)
        if summary:
            self.summary(len(cells) + dropped, flags, lost, dropped)
        self.seq = (self.seq + 1) & MASK16
        self.trigger_time += self.interval
        return self

    def advance(self, azimuth_step):
        self.azimuth = (self.azimuth + azimuth_step) & MASK16
        return self

    # malformed records
    def raw(self, words):
        self.records.append(Raw(list(words)))

    def unknown_type(self, kind=0xF):
        word0 = (kind & 0xF) << 60
        self.raw([(word0, 0), (self.trigger_time & MASK64, 0),
                  ((self.seq & MASK16) << 48, 1)])

    def tlast_early(self, cell, level, threshold):
        """A detection whose tlast comes with its second beat."""
        beats = self._detection_beats(cell, level, threshold)
        self.raw([beats[0], (beats[1][0], 1)])

    def tlast_late(self, cell, level, threshold):
        """A detection with a fourth beat carrying tlast."""
        beats = self._detection_beats(cell, level, threshold)
        self.raw([beats[0], beats[1], (beats[2][0], 0), (0, 1)])

    def tlast_missing_summary(self, detections):
        """A summary without tlast, so the next record's beats join it."""
        beats = Summary(seq=self.seq, azimuth=self.azimuth,
                        trigger_time=self.trigger_time,
                        detections=detections, cells=self.cells).beats()
        self.raw([beats[0], beats[1], (beats[2][0], 0)])

    def _detection_beats(self, cell, level, threshold):
        return Detection(range=cell, level=level, threshold=threshold,
                         trigger_time=self.trigger_time, seq=self.seq,
                         azimuth=self.azimuth, mode=self.mode).beats()
