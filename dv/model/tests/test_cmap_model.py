# =============================================================================
# test_cmap_model.py : clutter map model, visits and rows
# =============================================================================
import numpy as np

from cmapmodel import regs
from cmapmodel.model import CmapModel, Group

OFFSET = 0x400


class Driver:
    """Groups of L cells, one beat every 8 cycles, in order."""

    def __init__(self, rs=0, ab=4, k=1, learn=2):
        self.model = CmapModel()
        self.t = 100
        self.seq = 0
        self.write(regs.GEOM, regs.geom(rs, ab))
        self.write(regs.UPDATE, regs.update(k, learn))
        self.write(regs.OFFSET, OFFSET)
        self.write(regs.CTRL, regs.CTRL_ENABLE)

    def write(self, addr, data):
        self.t += 1
        return self.model.write(self.t, addr, data)

    def group(self, azim, levels, mapped=1, acc=1, short=0, lost=0, m=1):
        self.t += 20
        g = Group(self.seq, self.t, len(levels), m, azim, short, lost)
        g.levels = list(levels)
        g.last = self.t + 8 * (len(levels) - 1)
        g.probe = (self.t + 2, None, mapped, None, acc)
        self.model.group(g)
        self.t = g.last + 1
        self.seq += 1
        return g

    def visit(self, bin_index, groups, read_error=0):
        self.t += 1
        self.model.visit_probe(self.t, bin_index, groups, read_error)


def flat(value, length=8):
    return [value] * length


def test_rows_learn_scan_to_scan():
    d = Driver()
    scans = []
    for scan in range(3):
        a = d.group(0x0000, flat(1000 + 100 * scan))
        if scan:
            d.visit(1, 1)
        b = d.group(0x1000, flat(3000))
        d.visit(0, 1)
        scans.append((a, b))
    assert d.model.finish() == []
    assert not scans[1][0].valid
    assert scans[2][0].valid
    assert list(scans[2][0].thresholds) == [1050 + OFFSET] * 8
    assert scans[2][1].valid and scans[2][1].thresholds[0] == 3000 + OFFSET
    assert d.model.counters["CNT_VISITS"] == 5


def test_read_error_restarts_the_count():
    d = Driver(learn=1)
    d.group(0x0000, flat(1000))
    d.group(0x1000, flat(2000))
    d.visit(0, 1)
    d.group(0x0000, flat(1000), mapped=0)
    d.visit(1, 1)
    d.group(0x1000, flat(5000))
    d.visit(0, 1, read_error=1)
    g = d.group(0x0000, flat(1000))
    d.visit(1, 1)
    assert d.model.finish() == []
    assert g.valid and g.visit.count == 1
    assert g.thresholds[0] == 1000 + OFFSET


def test_mapped_from_an_erroneous_row_fails():
    d = Driver()
    d.group(0x0000, flat(1000))
    d.group(0x1000, flat(2000))
    d.visit(0, 1, read_error=1)
    assert any("error" in e for e in d.model.finish())


def test_write_error_clears_the_count_for_later_visits():
    d = Driver(learn=1)
    d.group(0x0000, flat(1000))
    d.group(0x1000, flat(2000))
    d.visit(0, 1)
    d.t += 50
    d.model.write_error(d.t, 0)
    g = d.group(0x0000, flat(1500))
    d.visit(1, 1)
    assert d.model.finish() == []
    assert g.visit.count == 0 and not g.valid
    assert d.model.counters["CNT_WRITE_ERR"] == 1


def test_clear_with_a_group_open_drops_its_visit():
    d = Driver(learn=1)
    d.group(0x0000, flat(1000))
    d.group(0x1000, flat(2000))
    d.visit(0, 1)
    g = d.group(0x0000, flat(1000))
    d.visit(1, 1)
    d.model.write(g.first, regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_CLEAR)
    later = d.group(0x1000, flat(2000))
    d.group(0x2000, flat(2000))
    d.visit(1, 1)
    assert d.model.finish() == []
    assert g.valid and g.visit.end == "drop"
    assert later.visit.count == 0


def test_enable_cleared_between_groups_ends_the_visit():
    d = Driver(learn=1)
    d.group(0x0000, flat(1000))
    d.write(regs.CTRL, 0)
    d.visit(0, 1)
    d.write(regs.CTRL, regs.CTRL_ENABLE)
    g = d.group(0x0000, flat(3000), mapped=0)
    h = d.group(0x0000, flat(3000))
    assert d.model.finish() == []
    assert g.visit is h.visit and h.valid and h.thresholds[0] == 1000 + OFFSET


def test_enable_cleared_and_set_within_a_group_has_no_effect():
    d = Driver()
    g = d.group(0x0000, flat(1000))
    d.model.write(g.first + 8, regs.CTRL, 0)
    d.model.write(g.first + 16, regs.CTRL, regs.CTRL_ENABLE)
    h = d.group(0x0000, flat(1000))
    assert d.model.finish() == []
    assert g.visit is h.visit


def test_change_of_m_clears_the_map():
    d = Driver(learn=1)
    d.group(0x0000, flat(1000))
    d.group(0x1000, flat(2000))
    d.visit(0, 1)
    g = d.group(0x0000, flat(1000), m=4)
    assert d.model.finish() == []
    assert g.visit.count == 0
    assert d.model.visits[1].end == "drop"


def test_flagged_and_oversize_groups():
    d = Driver(rs=0)
    d.group(0x0000, flat(1000), acc=0, short=1)
    big = d.group(0x0000, flat(1000, 1025), mapped=0, acc=0)
    assert d.model.finish() == []
    c = d.model.counters
    assert big.oversize
    assert (c["CNT_FLAGGED"], c["CNT_OVERSIZE"], c["CNT_NOT_ACC"], c["CNT_ACC_HELD"]) == (1, 1, 2, 0)
    assert c["CNT_UNMAPPED"] == 1 and c["CNT_MAPPED"] == 1


def test_visit_max_starts_a_new_visit_in_the_same_bin():
    d = Driver()
    groups = [d.group(0x0000, flat(1000, 1)) for _ in range(256)]
    assert groups[254].visit is groups[0].visit
    assert groups[255].visit is not groups[0].visit
    d.visit(0, 255)
    assert d.model.finish() == []


def test_largest_level_at_rs2():
    d = Driver(rs=2, learn=1)
    levels = [1000] * 8
    levels[5] = 9000
    d.group(0x0000, levels)
    d.group(0x1000, flat(2000))
    d.visit(0, 1)
    g = d.group(0x0000, flat(1000))
    d.visit(1, 1)
    assert d.model.finish() == []
    assert list(g.thresholds) == [1000 + OFFSET] * 4 + [9000 + OFFSET] * 4


def test_memory_image_and_reset_cut():
    d = Driver(learn=1)
    d.group(0x0000, flat(1000))
    d.group(0x1000, flat(2000))
    d.visit(0, 1)
    d.model.reset(d.t + 5, 10)
    assert d.model.finish() == []
    memory = d.model.memory()
    word = 1000 * 0x0001000100010001
    assert memory[0] == {None, word} and memory[8] == {None, word}
    assert d.model.counters["CNT_VISITS"] == 0


def test_stats_of_a_steady_scene_match_the_update():
    d = Driver(k=3, learn=1)
    rng = np.random.default_rng(3)
    last = None
    for scan in range(12):
        d.group(0x0000, list(rng.integers(9000, 11000, 8)))
        if scan:
            d.visit(1, 1)
        last = d.group(0x1000, flat(2000))
        d.visit(0, 1)
    assert d.model.finish() == []
    assert last.visit.count == 11
