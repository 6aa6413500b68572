# =============================================================================
# plot.py : plot record fields and beats
# =============================================================================
from dataclasses import dataclass

TYPE_PLOT = 3
BEATS = 5

MERGED = 1 << 0
SPLIT = 1 << 1
TRUNCATED = 1 << 2
INCOMPLETE = 1 << 3
FLUSHED = 1 << 4

FLAG_NAMES = ((MERGED, "M"), (SPLIT, "S"), (TRUNCATED, "T"),
              (INCOMPLETE, "I"), (FLUSHED, "F"))


@dataclass
class PlotRecord:
    flags: int
    pseq: int
    lost: int
    cells: int
    range_centroid: int
    azimuth_centroid: int
    range_min: int
    range_max: int
    azimuth_first: int
    azimuth_last: int
    peak: int
    peak_range: int
    peak_azimuth: int
    sweeps: int
    sum_w: int
    peak_time: int

    def beats(self):
        word0 = (TYPE_PLOT << 60 | (self.flags & 0xFF) << 52
                 | (self.pseq & 0xFFFF) << 36 | (self.lost & 0xFFFF) << 20
                 | (self.cells & 0xFFFFF))
        word1 = ((self.range_centroid & 0xFFFF) << 48
                 | (self.azimuth_centroid & 0xFFFFF) << 28
                 | (self.range_min & 0xFFF) << 16 | (self.range_max & 0xFFF))
        word2 = ((self.azimuth_first & 0xFFFF) << 48
                 | (self.azimuth_last & 0xFFFF) << 32
                 | (self.peak & 0xFFFF) << 16 | (self.peak_range & 0xFFF))
        word3 = ((self.peak_azimuth & 0xFFFF) << 48 | (self.sweeps & 0xFF) << 40
                 | (self.sum_w & 0xFFFFFFFFF))
        word4 = self.peak_time & ((1 << 64) - 1)
        return [(word0, 0), (word1, 0), (word2, 0), (word3, 0), (word4, 1)]

    def describe(self):
        flags = "".join(name for bit, name in FLAG_NAMES if self.flags & bit) or "-"
        return ("pseq %d flags %s lost %d cells %d sweeps %d r %d..%d rc %d.%04d "
                "az %04x..%04x ac %05x peak %04x at %d/%04x sum_w %d time %x" % (
                    self.pseq, flags, self.lost, self.cells, self.sweeps,
                    self.range_min, self.range_max, self.range_centroid >> 4,
                    (self.range_centroid & 15) * 625, self.azimuth_first,
                    self.azimuth_last, self.azimuth_centroid, self.peak,
                    self.peak_range, self.peak_azimuth, self.sum_w, self.peak_time))


def unpack(beats):
    words = [w for w, _ in beats]
    assert len(words) == BEATS and [t for _, t in beats] == [0, 0, 0, 0, 1]
    assert words[0] >> 60 == TYPE_PLOT
    return PlotRecord(flags=words[0] >> 52 & 0xFF, pseq=words[0] >> 36 & 0xFFFF,
                      lost=words[0] >> 20 & 0xFFFF, cells=words[0] & 0xFFFFF,
                      range_centroid=words[1] >> 48 & 0xFFFF,
                      azimuth_centroid=words[1] >> 28 & 0xFFFFF,
                      range_min=words[1] >> 16 & 0xFFF, range_max=words[1] & 0xFFF,
                      azimuth_first=words[2] >> 48 & 0xFFFF,
                      azimuth_last=words[2] >> 32 & 0xFFFF,
                      peak=words[2] >> 16 & 0xFFFF, peak_range=words[2] & 0xFFF,
                      peak_azimuth=words[3] >> 48 & 0xFFFF,
                      sweeps=words[3] >> 40 & 0xFF, sum_w=words[3] & 0xFFFFFFFFF,
                      peak_time=words[4])
