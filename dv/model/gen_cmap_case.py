#!/usr/bin/env python3
# =============================================================================
# gen_cmap_case.py : clutter map scenes for the chained testbench
# =============================================================================
import argparse
import os
import sys

import numpy as np

from cmapmodel import regs as cregs
from cmapmodel.casefile import Items
from pkmodel import regs
from pkmodel.case import Case, FrontEnd, Instances
from pkmodel.cases import offsets, q610
from pkmodel.stimulus import quantize

# The detector model stores DET_CFG through this mask, so CMAP_MODE must
# pass it for the groups to carry their mode.
regs.DET_CFG_MASK |= 0xC0000000

NOISE = 2.0e6
LENGTH = 64
BASE = 0x0010_0000


def db(value):
    return 10.0 ** (value / 10.0)


# -----------------------------------------------------------------------------
# Scenes
# -----------------------------------------------------------------------------
class Scene:
    """Returns that stay from scan to scan, and targets that move."""

    def __init__(self, rng, length=LENGTH):
        self.rng = rng
        self.length = length
        self.patches = []           # (bin range, cell range, dB over noise)
        self.targets = []           # (bin, first cell, cells per scan, dB)

    def land(self, bins, cells, level):
        self.patches.append((bins, cells, level))
        return self

    def point(self, bin_index, cell, level):
        self.patches.append(((bin_index, bin_index + 1), (cell, cell + 1), level))
        return self

    def target(self, bin_index, cell, speed, level):
        self.targets.append((bin_index, cell, speed, level))
        return self

    def sweep(self, bin_index, scan, length=None):
        length = length or self.length
        rng = self.rng
        z = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) * np.sqrt(NOISE / 2)
        for (b0, b1), (c0, c1), level in self.patches:
            if b0 <= bin_index < b1:
                stop = min(c1, length)
                phase = np.exp(2j * np.pi * rng.random(max(stop - c0, 0)))
                z[c0:stop] = np.sqrt(NOISE * db(level)) * phase
        for b, cell, speed, level in self.targets:
            r = cell + speed * scan
            if b == bin_index and 0 <= r < length:
                z[r] += np.sqrt(NOISE * db(level)) * np.exp(2j * np.pi * rng.random())
        return quantize(z)


class MapCase:
    """One detector case with its clutter map items."""

    def __init__(self, name, seed, length=LENGTH, m=1, cmap_mode=1, n=16,
                 rs=0, ab=4, k=1, learn=2, offset=2.0, base=BASE, memory=(4, 40, 100),
                 case=None):
        self.name = name
        self.case = case or Case(name, seed, sink_ready_pct=100, watchdog=400000)
        self.rng = self.case.rng
        self.items = Items()
        self.expected = []
        self.length = length
        self.m = m
        self.n = n
        self.ab = ab
        self.scene = Scene(self.rng, length)
        self.items.memory(memory[0], memory[1], memory[2], memory[3] if len(memory) > 3 else seed)
        self.detector(cmap_mode, m, length)
        self.map_write(cregs.BASE, base)
        self.map_write(cregs.GEOM, cregs.geom(rs, ab))
        self.map_write(cregs.UPDATE, cregs.update(k, learn))
        self.map_write(cregs.OFFSET, q610(offset))
        self.map_write(cregs.IRQ_ENABLE, cregs.IRQ_MASK)
        self.map_write(cregs.CTRL, cregs.CTRL_ENABLE)
        self.label = self.case.sync("m")

    def detector(self, cmap_mode, m=None, length=None):
        word = regs.det_cfg(regs.CA, regs.FORWARD, 2, self.n) | (cmap_mode << 30)
        c = self.case
        if hasattr(self, "label"):
            self.sync()
        c.model.poll_commit_done()
        assert c.model.write(regs.DET_CFG, word) == 0
        for addr, value in sorted(offsets().items()):
            assert c.model.write(addr, value) == 0
        if m is not None:
            assert c.model.write(regs.INTEG, m) == 0
            self.m = m
        if length is not None:
            assert c.model.write(regs.SWEEP_LEN, length) == 0
            self.length = length
        c.ctrl(enable=1, commit=True)

    def map_write(self, addr, data, label=None):
        self.items.write(label if label is not None else getattr(self, "label", "0"), addr, data)

    def sync(self):
        self.label = self.case.sync("m")
        return self.label

    def after(self, seq):
        """A label reached once group seq has been decided."""
        self.case.wait_both(seq)
        return self.sync()

    @property
    def seq(self):
        return len(self.case.model.completed) + (self.case.model.group is not None)

    def azim(self, bin_index):
        return (bin_index << (16 - self.ab)) & 0xFFFF

    def group(self, bin_index, scan, short=None, no_trig=False, length=None):
        sweeps = []
        for sweep in range(self.m):
            i, q = self.scene.sweep(bin_index, scan, length or self.length)
            if short is not None and sweep == 0:
                i, q = i[:short], q[:short]
            sweeps.append((i, q))
        trig = None if no_trig else "pulse"
        self.case.group(sweeps, azim=self.azim(bin_index), trig=trig)

    def rotate(self, scans, bins, step=1, first_scan=0):
        for scan in range(first_scan, first_scan + scans):
            for b in range(0, bins, step):
                self.group(b % (1 << self.ab), scan)

    def expect_accumulated(self, seq):
        """Group seq must be accumulated, by the timing of the case."""
        self.expected.append("ACCUMULATED %d" % seq)

    def expect_mapped(self, seq, mapped=True):
        """Group seq must be mapped, or never, by the timing of the case."""
        self.expected.append("%s %d" % ("MAPPED" if mapped else "UNMAPPED", seq))

    def toggle(self):
        """ENABLE cleared and set after the last group, which ends its visit."""
        label = self.after(self.seq - 1)
        self.map_write(cregs.CTRL, 0, label)
        self.map_write(cregs.CTRL, cregs.CTRL_ENABLE, label)
        return label

    def save(self, folder):
        self.case.write(folder)
        self.items.save(os.path.join(folder, "cmap.txt"))
        write_groups(self.case, os.path.join(folder, "cmap_groups.txt"))
        if self.expected:
            with open(os.path.join(folder, "cmap_exp.txt"), "w") as f:
                f.write("\n".join(self.expected) + "\n")


def write_groups(case, path):
    with open(path, "w") as f:
        for g in case.model.completed:
            dset = g.tag.snapshot if g.tag is not None else g.dset.regs
            mode = (dset[regs.DET_CFG] >> 30) & 3
            short = int(bool(g.flags & regs.FLAG_SHORT))
            lost = int(bool(g.flags & (regs.FLAG_NO_TRIG | regs.FLAG_OVERRUN)))
            f.write("%d %d %d %04x %d %d %d\n" % (g.seq, g.length, g.m, g.azim, short, lost, mode))


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def land_scene(c):
    c.scene.land((2, 6), (20, 40), 30).point(9, 50, 35).land((14, 16), (0, 12), 25)
    return c


def cmap_land_point(seed):
    c = land_scene(MapCase("cmap_land_point", seed, cmap_mode=1))
    c.rotate(6, 16)
    return c


def cmap_moving_targets(seed):
    c = land_scene(MapCase("cmap_moving_targets", seed, cmap_mode=2))
    c.scene.target(3, 8, 5, 28).target(7, 60, -6, 25).target(12, 30, 3, 22)
    c.rotate(6, 16)
    return c


def cmap_buoy_rs2(seed):
    c = MapCase("cmap_buoy_rs2", seed, cmap_mode=1, rs=2)
    c.scene.point(5, 50, 30).point(6, 50, 30).target(5, 53, 4, 25).target(6, 45, -4, 25)
    c.rotate(6, 16)
    return c


def sector(c, scans, lo, hi):
    for scan in range(scans):
        bins = list(range(lo, hi + 1))
        for b in (bins if scan % 2 == 0 else bins[::-1]):
            c.group(b, scan)


def cmap_sector_scan(seed):
    c = land_scene(MapCase("cmap_sector_scan", seed))
    sector(c, 8, 1, 6)
    return c


def cmap_sector_slow(seed):
    c = land_scene(MapCase("cmap_sector_slow", seed, memory=(800, 3000, 60)))
    sector(c, 8, 1, 6)
    return c


def cmap_staring(seed):
    c = land_scene(MapCase("cmap_staring", seed, k=3, learn=2))
    c.rotate(1, 16)
    for group in range(300):
        c.group(3, 1 + group // 50)
    c.rotate(2, 16, first_scan=8)
    return c


def cmap_enable_toggle(seed):
    c = land_scene(MapCase("cmap_enable_toggle", seed))
    c.rotate(2, 16)
    for repeat in range(3):
        c.group(4, 2)
        label = c.after(c.seq - 1)
        c.map_write(cregs.CTRL, 0, label)
        c.map_write(cregs.CTRL, cregs.CTRL_ENABLE, label)
        c.group(4, 2)
        c.group(4, 2)
    c.rotate(2, 16, first_scan=3)
    return c


def cmap_stagger(seed):
    c = land_scene(MapCase("cmap_stagger", seed))
    front = FrontEnd(c.case, [1300, 1700, 1500, 2100], 40)
    for scan in range(5):
        for b in range(16):
            i, q = c.scene.sweep(b, scan)
            front.sweep(i, q, c.azim(b))
    return c


def cmap_clear_geom(seed):
    c = land_scene(MapCase("cmap_clear_geom", seed))
    c.rotate(3, 16)
    for b in range(8):
        c.group(b, 3)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.rotate(1, 16, first_scan=4)
    for b in range(5):
        c.group(b, 5)
    c.map_write(cregs.GEOM, cregs.geom(1, 4), c.sync())
    for b in range(5, 16):
        c.group(b, 5)
    c.rotate(2, 16, first_scan=6)
    c.map_write(cregs.BASE, BASE + 0x40000, c.sync())
    c.rotate(2, 16, first_scan=8)
    return c


def cmap_change_m(seed):
    c = land_scene(MapCase("cmap_change_m", seed, cmap_mode=2))
    c.rotate(3, 16)
    for b in range(7):
        c.group(b, 3)
    c.detector(2, m=2)
    c.sync()
    c.rotate(3, 16, first_scan=4)
    return c


def cmap_change_l(seed):
    c = land_scene(MapCase("cmap_change_l", seed))
    c.rotate(3, 16)
    for b in range(9):
        c.group(b, 3)
    c.detector(1, length=72)
    c.sync()
    c.scene.length = 72
    c.rotate(3, 16, first_scan=4)
    return c


def cmap_short_sweeps(seed):
    c = land_scene(MapCase("cmap_short_sweeps", seed, cmap_mode=2, m=2))
    c.rotate(3, 16)
    for scan in range(3, 6):
        for b in range(16):
            c.group(b, scan, short=30 if b in (3, 4) else None, no_trig=(b == 9 and scan == 4))
    return c


def cmap_oversize(seed):
    c = MapCase("cmap_oversize", seed)
    c.scene.land((0, 4), (10, 30), 30)
    c.rotate(2, 4)
    c.detector(1, length=1032)
    c.sync()
    c.scene.length = 1032
    c.group(1, 2)
    c.group(2, 2)
    c.detector(1, length=LENGTH)
    c.sync()
    c.scene.length = LENGTH
    c.rotate(3, 4, first_scan=3)
    return c


def cmap_read_error(seed):
    c = land_scene(MapCase("cmap_read_error", seed))
    c.items.read_error(3, 2)
    c.items.read_error(9, 3, beat=0)
    c.rotate(7, 16)
    return c


def cmap_read_error_slow(seed):
    c = land_scene(MapCase("cmap_read_error_slow", seed, memory=(1500, 3000, 50)))
    c.items.read_error(6, 2, beat=0)
    c.items.read_error(9, 1, beat=0)
    c.items.read_error(1, 1, beat=3)
    c.rotate(6, 16)
    return c


def cmap_write_error(seed):
    c = land_scene(MapCase("cmap_write_error", seed))
    c.items.write_error(4, 1)
    c.items.write_error(9, 2, burst=0)
    c.rotate(6, 16)
    return c


def cmap_learn_k7(seed):
    c = land_scene(MapCase("cmap_learn_k7", seed, k=7, learn=12, cmap_mode=2))
    c.rotate(20, 16, step=4)
    return c


def cmap_mode0(seed):
    c = land_scene(MapCase("cmap_mode0", seed, cmap_mode=0))
    c.scene.target(3, 8, 5, 28)
    c.rotate(5, 16)
    return c


def cmap_ab10(seed):
    c = MapCase("cmap_ab10", seed, ab=10, rs=2, learn=1)
    c.scene.land((100, 140), (10, 30), 30).point(1020, 40, 30)
    for scan in range(3):
        for b in list(range(96, 144, 3)) + [1017, 1020, 1023, 2, 5]:
            c.group(b, scan)
    return c


def cmap_k0(seed):
    c = land_scene(MapCase("cmap_k0", seed, k=0, learn=1))
    c.scene.target(4, 10, 4, 25)
    c.rotate(5, 16)
    return c


def cmap_wrap(seed):
    c = land_scene(MapCase("cmap_wrap", seed))
    for scan in range(6):
        for b in (12, 13, 14, 15, 0, 1, 2, 3):
            c.group(b, scan)
    return c


def cmap_step2(seed):
    c = land_scene(MapCase("cmap_step2", seed))
    c.rotate(6, 16, step=2)
    return c


def cmap_offset_max(seed):
    c = land_scene(MapCase("cmap_offset_max", seed, offset=60.0))
    c.rotate(5, 16)
    return c


def cmap_count_max(seed):
    c = land_scene(MapCase("cmap_count_max", seed, learn=1))
    for scan in range(258):
        for b in (2, 3):
            c.group(b, scan)
    return c


def cmap_slow_memory(seed):
    c = land_scene(MapCase("cmap_slow_memory", seed, memory=(1000, 4000, 30)))
    c.rotate(5, 16)
    return c


def cmap_reset_burst(seed, name="cmap_reset_burst", memory=(4, 40, 100), at_return=False):
    c = land_scene(MapCase(name, seed, memory=memory))
    c.rotate(2, 16)
    for b in range(6):
        c.group(b, 2)
    label = c.after(c.seq - 2)
    if at_return:
        c.items.reset(label, 3, at_return=True)
    else:
        c.items.reset(label, 3, beats=5)
    c.map_write(cregs.GEOM, cregs.geom(0, 4), label)
    c.map_write(cregs.UPDATE, cregs.update(1, 2), label)
    c.map_write(cregs.OFFSET, q610(2.0), label)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE, label)
    for b in range(6, 16):
        c.group(b, 2)
    c.rotate(3, 16, first_scan=3)
    return c


def cmap_reset_slow(seed):
    return cmap_reset_burst(seed, "cmap_reset_slow", memory=(200, 900, 50, 7))


def cmap_reset_return(seed):
    return cmap_reset_burst(seed, "cmap_reset_return", at_return=True)


def cmap_random_init(seed):
    c = land_scene(MapCase("cmap_random_init", seed))
    c.items.lines.append("OPT random_init 1")
    c.rotate(4, 16)
    return c


def cmap_two_instances(seed):
    lanes = []
    for index, (rs, ab, k, mode) in enumerate(((0, 4, 1, 1), (2, 5, 3, 2))):
        lane = Case("cmap_two_instances", seed + index, sink_ready_pct=100, watchdog=400000)
        c = land_scene(MapCase("cmap_two_instances", seed + index, cmap_mode=mode, rs=rs,
                               ab=ab, k=k, base=BASE + 0x80000 * index, case=lane))
        lanes.append(c)
    a, b = lanes
    a.rotate(2, 16)
    b.rotate(2, 32, step=2)
    for bin_index in range(6):
        a.group(bin_index, 2)
    label = a.after(a.seq - 2)
    a.items.reset(label, 4, beats=0)
    a.map_write(cregs.GEOM, cregs.geom(0, 4), label)
    a.map_write(cregs.UPDATE, cregs.update(1, 2), label)
    a.map_write(cregs.OFFSET, q610(2.0), label)
    a.map_write(cregs.CTRL, cregs.CTRL_ENABLE, label)
    for bin_index in range(6, 16):
        a.group(bin_index, 2)
    a.rotate(2, 16, first_scan=3)
    b.rotate(3, 32, step=2, first_scan=2)
    return Pair("cmap_two_instances", lanes)


def cmap_zero_after_read(seed):
    # The memory takes 1,400 cycles for every read and write, so the visit
    # in bin 4 waits that long for its row, and the count-0 visit in bin 7
    # that follows it ends while the row engine reads for the next visit.
    # The update of bin 7 must follow that of bin 4 at once, which frees its
    # accumulator for the group in bin 10.
    c = MapCase("cmap_zero_after_read", seed, rs=2, ab=6, k=1, learn=1,
                memory=(1400, 1400, 100))
    c.scene.land((0, 64), (10, 30), 28)
    for b in (0, 4, 10, 15, 20):
        c.group(b, 0)
    label = c.after(c.seq - 1)
    c.map_write(cregs.CTRL, 0, label)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE, label)
    c.case.model.gap(20000)
    for b in (4, 7, 0):
        c.group(b, 1)
    c.expect_accumulated(c.seq)
    for b in (10, 15):
        c.group(b, 1)
    return c


def cmap_zero_clear(seed):
    # Every bin has count 0 and the memory answers each row write 5,000
    # cycles late. The visit in bin 4 ends without a buffer while the rows
    # of bins 1 and 2 wait for their writes and bin 3 for the update. It is
    # updated after the clear, and the groups after the memory drains find
    # every count at 0.
    c = MapCase("cmap_zero_clear", seed, rs=2, ab=6, k=1, learn=1,
                memory=(5000, 5000, 100))
    c.scene.land((0, 64), (10, 30), 28)
    for b in (1, 2, 3, 4):
        c.group(b, 0)
    label = c.after(c.seq - 1)
    c.map_write(cregs.CTRL, 0, label)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, label)
    c.case.model.gap(40000)
    for b in (1, 2, 3, 4, 5):
        c.group(b, 1)
    return c


def cmap_pending_reversal(seed):
    # Every read and write takes 3,000 cycles. The visit in bin 5 reads its
    # row on demand and ends after one group, bin 6 follows, and the antenna
    # turns back into bin 5 while the read is still in flight. That visit
    # must wait for the update of the first and take its row and count 2.
    # The same runs again in bin 12 with an error on the read, after which
    # the visit takes count 1 and is mapped. Bins 0 and 8 have count 0, so
    # no other read delays that of the first visit.
    c = MapCase("cmap_pending_reversal", seed, rs=2, ab=4, k=1, learn=2,
                memory=(3000, 3000, 100))
    c.scene.land((0, 16), (8, 40), 28)
    c.items.read_error(12, 0)
    for b in (5, 6, 12, 13):
        c.group(b, 0)
    c.toggle()
    c.case.model.gap(20000)
    for b in (0, 5, 6):
        c.group(b, 1)
    for scan in range(2, 10):
        c.group(5, scan)
    c.expect_mapped(c.seq - 1)
    c.toggle()
    c.case.model.gap(20000)
    c.map_write(cregs.UPDATE, cregs.update(1, 1), c.sync())
    for b in (8, 12, 13):
        c.group(b, 10)
    for scan in range(11, 19):
        c.group(12, scan)
    c.expect_mapped(c.seq - 1)
    c.toggle()
    c.case.model.gap(20000)
    c.rotate(1, 16, first_scan=19)
    return c


def cmap_staring_zero(seed):
    # A staring antenna from reset: the 256th group in bin 3 starts a visit
    # in a row that is pending while the count table still reads 0, so its
    # first group is unmapped and the later ones take count 1.
    c = MapCase("cmap_staring_zero", seed, k=3, learn=1)
    c.scene.land((0, 16), (8, 40), 28)
    for group in range(262):
        c.group(3, group // 50)
    c.expect_mapped(c.seq - 1)
    c.rotate(1, 16, first_scan=6)
    return c


def cmap_toggle_long(seed):
    # ENABLE cleared and set within bin 6 at 1,024 map cells. Every burst
    # takes 20,000 cycles, so the update of the visit that the toggle ends
    # waits behind two rows, and the next visit in bin 6 finds the count
    # table at 0 with its row pending.
    c = MapCase("cmap_toggle_long", seed, rs=2, ab=4, k=1, learn=1, length=4096,
                memory=(20000, 20000, 100))
    c.scene.land((0, 16), (100, 900), 28)
    for b in (4, 5, 6):
        c.group(b, 0)
    c.toggle()
    for scan in range(1, 4):
        c.group(6, scan)
    c.expect_mapped(c.seq - 1)
    c.group(7, 1)
    c.toggle()
    c.case.model.gap(200000)
    return c


def cmap_clear_disable(seed):
    # One CTRL write clears ENABLE and sets CLEAR while a visit of count 0
    # with one group is open and no group is open. The visit is dropped, so
    # its row is not written and bin 4 still has count 0 afterwards.
    c = land_scene(MapCase("cmap_clear_disable", seed, learn=1))
    c.rotate(2, 16)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.group(4, 2)
    c.map_write(cregs.CTRL, cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE, c.sync())
    for b in (4, 4, 5, 4):
        c.group(b, 3)
    c.rotate(2, 16, first_scan=4)
    return c


def cmap_prefetch_error(seed):
    # The prefetch of bin 9 is still in flight when the visit in bin 9 opens
    # and takes it, and it ends with an error. It is not issued again: the
    # visit is never mapped and its update writes count 1.
    c = MapCase("cmap_prefetch_error", seed, rs=2, ab=4, k=1, learn=1,
                memory=(1500, 1500, 100))
    c.scene.land((0, 16), (8, 40), 28)
    c.items.read_error(9, 0)
    c.group(9, 0)
    c.toggle()
    c.case.model.gap(10000)
    for b in (7, 8, 9):
        c.group(b, 1)
    first = c.seq - 1
    for scan in range(2, 5):
        c.group(9, scan)
    for seq in range(first, c.seq):
        c.expect_mapped(seq, False)
    c.group(10, 4)
    c.toggle()
    c.case.model.gap(10000)
    for scan in range(5, 9):
        c.group(9, scan)
    c.expect_mapped(c.seq - 1)
    return c


def cmap_zero_geom(seed):
    # Every read and write takes 20,000 cycles. After a change of L, the
    # visit in bin 4 takes count 0 and ends without a buffer, because the
    # rows of bins 1 and 2 hold one for their writes and bin 3 for its
    # update. The next group brings a change of RS, and the visit in bin 4
    # is still updated with its own n of 18, so the padding of its last word
    # is written as 0 although its buffer held a longer row of bin 1. A
    # second run ends the visit in bin 4 the same way before a CLEAR.
    c = MapCase("cmap_zero_geom", seed, rs=2, ab=6, k=1, learn=1, length=96,
                memory=(20000, 20000, 100))
    c.scene.land((0, 64), (0, 96), 28)
    for b in (1, 2):
        c.group(b, 0)
    c.toggle()
    c.detector(1, length=72)
    c.sync()
    c.scene.length = 72
    for b in (3, 4):
        c.group(b, 0)
    label = c.toggle()
    c.map_write(cregs.GEOM, cregs.geom(1, 6), label)
    c.group(5, 1)
    c.toggle()
    c.case.model.gap(120000)
    for b in (1, 2):
        c.group(b, 2)
    c.toggle()
    c.map_write(cregs.GEOM, cregs.geom(2, 6), c.sync())
    for b in (3, 4):
        c.group(b, 2)
    label = c.toggle()
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, label)
    c.case.model.gap(120000)
    for b in (1, 2, 3, 4, 5):
        c.group(b, 3)
    return c


class Pair:
    def __init__(self, name, lanes):
        self.name = name
        self.lanes = lanes

    def save(self, folder):
        Instances(self.name, [lane.case for lane in self.lanes]).write(folder)
        for index, lane in enumerate(self.lanes):
            lane.items.save(os.path.join(folder, "cmap%d.txt" % index))
            write_groups(lane.case, os.path.join(folder, "cmap_groups%d.txt" % index))


# -----------------------------------------------------------------------------
# Rows of count 0, shared rows and clears behind slow rows
# -----------------------------------------------------------------------------
def cmap_zero_behind_read(seed):
    c = MapCase("cmap_zero_behind_read", seed, rs=2, ab=6, k=1, learn=1, memory=(4, 40, 100))
    c.scene.land((0, 21), (8, 40), 28)
    for b in (0, 4, 10, 15, 20):
        c.group(b, 0)
    label = c.after(c.seq - 1)
    c.items.latency(label, 500, 500)
    c.items.delay("R", 4, 0, 1400)
    for b in (4, 7, 0, 10, 15, 30):
        c.group(b, 1)
    return c


def cmap_clear_zero_queue(seed):
    c = land_scene(MapCase("cmap_clear_zero_queue", seed, learn=1, memory=(4, 4, 100)))
    c.items.delay("W", 1, 0, 5000)
    for b in (1, 2, 3, 4, 5):
        c.group(b, 0)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.rotate(2, 16, first_scan=1)
    return c


def cmap_clear_zero_behind_read(seed):
    c = land_scene(MapCase("cmap_clear_zero_behind_read", seed, learn=1, memory=(4, 4, 100)))
    for b in range(8):
        c.group(b, 0)
    c.items.delay("R", 3, 0, 3000)
    for b in (3, 9, 12):
        c.group(b, 1)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.rotate(2, 16, first_scan=2)
    return c


def cmap_clear_cut_zero(seed):
    c = land_scene(MapCase("cmap_clear_cut_zero", seed, learn=1, memory=(4, 4, 100)))
    c.items.delay("W", 1, 0, 4000)
    c.items.delay("R", 12, 0, 4000)
    for b in (12, 1, 2, 12):
        c.group(b, 0)
    c.items.cut(c.seq - 1, 5)
    for b in (5, 6):
        c.group(b, 0)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.rotate(2, 16, first_scan=1)
    return c


def cmap_clear_stale_prefetch(seed):
    c = land_scene(MapCase("cmap_clear_stale_prefetch", seed, learn=1, memory=(4, 4, 100)))
    for b in (2, 3, 4, 5):
        c.group(b, 0)
    c.items.delay("R", 4, 0, 4000)
    for b in (2, 3):
        c.group(b, 1)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    for b in (4, 6):
        c.group(b, 1)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.rotate(2, 16, first_scan=2)
    return c


def cut_shared_row(name, seed, beats, read_latency, write_latency):
    c = MapCase(name, seed, learn=1, memory=(4, 4, 100))
    c.scene.land((3, 9), (0, LENGTH), 28)
    for b in (4, 6, 8):
        c.group(b, 0)
    c.items.delay("W", 8, 0, write_latency)
    c.items.delay("R", 6, 0, read_latency)
    c.items.cut(c.seq, beats)
    for b in (6, 6, 6, 4, 2):
        c.group(b, 1)
    c.expected.append("MAPPED %d" % (c.seq - 3))
    c.rotate(2, 16, first_scan=2)
    return c


def cmap_cut_shared_row(seed):
    return cut_shared_row("cmap_cut_shared_row", seed, 5, 558, 431)


def cmap_cut_shared_late(seed):
    return cut_shared_row("cmap_cut_shared_late", seed, 63, 558, 431)


def cmap_clear_read_wait(seed):
    c = land_scene(MapCase("cmap_clear_read_wait", seed, learn=1, memory=(4, 4, 100)))
    for b in range(8):
        c.group(b, 0)
    c.items.delay("R", 3, 0, 3000)
    for b in (3, 9):
        c.group(b, 1)
    c.map_write(cregs.CTRL, cregs.CTRL_ENABLE | cregs.CTRL_CLEAR, c.after(c.seq - 1))
    c.rotate(2, 16, first_scan=2)
    return c


def cmap_geom_read_wait(seed):
    c = land_scene(MapCase("cmap_geom_read_wait", seed, learn=1, memory=(4, 4, 100)))
    for b in range(8):
        c.group(b, 0)
    c.items.delay("R", 3, 0, 3000)
    for b in (3, 9):
        c.group(b, 1)
    c.map_write(cregs.GEOM, cregs.geom(1, 4), c.after(c.seq - 1))
    c.rotate(2, 16, first_scan=2)
    return c


def cmap_cut_free_buffer(seed):
    c = land_scene(MapCase("cmap_cut_free_buffer", seed, learn=1, memory=(4, 4, 100)))
    c.rotate(1, 16)

    # A cut by a group of the same bin while a row buffer is free. The new
    # visit must read its row on demand and not take the cut visit's buffer,
    # so the held read leaves its second group unmapped. The four bins meet
    # the buffer indices in different orders.
    for b in (3, 7, 11, 14):
        c.group(b - 2, 1)
        c.group(b - 1, 1)
        c.items.delay("R", b, 1, 3000)
        c.items.cut(c.seq, 5)
        for _ in range(9):
            c.group(b, 1)
        c.expect_mapped(c.seq - 7, False)
        c.expect_mapped(c.seq - 1)
    c.rotate(2, 16, first_scan=2)
    return c


CASES = {
    "cmap_land_point": (cmap_land_point, 101),
    "cmap_moving_targets": (cmap_moving_targets, 102),
    "cmap_buoy_rs2": (cmap_buoy_rs2, 103),
    "cmap_sector_scan": (cmap_sector_scan, 104),
    "cmap_sector_slow": (cmap_sector_slow, 105),
    "cmap_staring": (cmap_staring, 106),
    "cmap_enable_toggle": (cmap_enable_toggle, 107),
    "cmap_stagger": (cmap_stagger, 108),
    "cmap_clear_geom": (cmap_clear_geom, 109),
    "cmap_change_m": (cmap_change_m, 110),
    "cmap_change_l": (cmap_change_l, 111),
    "cmap_short_sweeps": (cmap_short_sweeps, 112),
    "cmap_oversize": (cmap_oversize, 113),
    "cmap_read_error": (cmap_read_error, 114),
    "cmap_write_error": (cmap_write_error, 115),
    "cmap_learn_k7": (cmap_learn_k7, 116),
    "cmap_mode0": (cmap_mode0, 117),
    "cmap_ab10": (cmap_ab10, 118),
    "cmap_k0": (cmap_k0, 119),
    "cmap_wrap": (cmap_wrap, 120),
    "cmap_step2": (cmap_step2, 121),
    "cmap_slow_memory": (cmap_slow_memory, 122),
    "cmap_reset_burst": (cmap_reset_burst, 123),
    "cmap_reset_slow": (cmap_reset_slow, 123),
    "cmap_reset_return": (cmap_reset_return, 123),
    "cmap_random_init": (cmap_random_init, 124),
    "cmap_two_instances": (cmap_two_instances, 125),
    "cmap_offset_max": (cmap_offset_max, 126),
    "cmap_count_max": (cmap_count_max, 127),
    "cmap_read_error_slow": (cmap_read_error_slow, 128),
    "cmap_zero_after_read": (cmap_zero_after_read, 129),
    "cmap_zero_clear": (cmap_zero_clear, 130),
    "cmap_zero_behind_read": (cmap_zero_behind_read, 131),
    "cmap_clear_zero_queue": (cmap_clear_zero_queue, 132),
    "cmap_clear_zero_behind_read": (cmap_clear_zero_behind_read, 133),
    "cmap_clear_cut_zero": (cmap_clear_cut_zero, 134),
    "cmap_clear_stale_prefetch": (cmap_clear_stale_prefetch, 135),
    "cmap_cut_shared_row": (cmap_cut_shared_row, 136),
    "cmap_cut_shared_late": (cmap_cut_shared_late, 137),
    "cmap_clear_read_wait": (cmap_clear_read_wait, 138),
    "cmap_geom_read_wait": (cmap_geom_read_wait, 139),
    "cmap_pending_reversal": (cmap_pending_reversal, 140),
    "cmap_staring_zero": (cmap_staring_zero, 141),
    "cmap_toggle_long": (cmap_toggle_long, 142),
    "cmap_clear_disable": (cmap_clear_disable, 143),
    "cmap_prefetch_error": (cmap_prefetch_error, 144),
    "cmap_zero_geom": (cmap_zero_geom, 145),
    "cmap_cut_free_buffer": (cmap_cut_free_buffer, 146),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write clutter map case folders.")
    parser.add_argument("cases", nargs="*", help="case names, all when none")
    parser.add_argument("--out", default="build/cmap_cases")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args(argv)
    if args.list:
        print("\n".join(CASES))
        return 0
    for name in args.cases or CASES:
        if name not in CASES:
            print("unknown case %s" % name, file=sys.stderr)
            return 1
        builder, seed = CASES[name]
        builder(seed).save(os.path.join(args.out, name))
    return 0


if __name__ == "__main__":
    sys.exit(main())
