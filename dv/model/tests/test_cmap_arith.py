# =============================================================================
# test_cmap_arith.py : clutter map update arithmetic and geometry
# =============================================================================
import numpy as np
import pytest

from cmapmodel import arith, regs


# -----------------------------------------------------------------------------
# Scan sample and gain
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("total, groups, expected", [
    (3, 2, 2), (1, 2, 1), (5, 4, 1), (6, 4, 2), (0, 1, 0),
    (255 * 65535, 255, 65535), (255 * 65535 - 127, 255, 65535),
    (255 * 65535 - 128, 255, 65534),
])
def test_scan_sample_rounds_half_up(total, groups, expected):
    assert arith.scan_sample(total, groups) == expected


def test_sum_fits_its_width():
    assert 255 * 65535 < 2 ** arith.SUM_W


@pytest.mark.parametrize("count, k7, k3", [
    (0, 0, 0), (1, 1, 1), (2, 1, 1), (3, 2, 2), (6, 2, 2), (7, 3, 3),
    (14, 3, 3), (15, 4, 3), (127, 7, 3), (254, 7, 3), (255, 7, 3),
])
def test_gain_grows_with_the_count(count, k7, k3):
    assert arith.gain_shift(7, count) == k7
    assert arith.gain_shift(3, count) == k3
    assert arith.gain_shift(0, count) == 0


# -----------------------------------------------------------------------------
# Entry update at K 0 and 7
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("old, sample, shift, expected", [
    (100, 101, 1, 101), (101, 100, 1, 101), (102, 100, 1, 101),
    (0, 64, 7, 1), (0, 63, 7, 0), (64, 0, 7, 64), (65, 0, 7, 64),
    (65535, 0, 7, 65023), (0, 65535, 7, 512), (500, 9, 0, 9), (9, 500, 0, 500),
])
def test_update_entry(old, sample, shift, expected):
    assert arith.update_entry(old, sample, shift) == expected


def test_update_entry_lies_between_old_and_sample():
    rng = np.random.default_rng(7)
    old = rng.integers(0, 65536, 20000)
    sample = rng.integers(0, 65536, 20000)
    for shift in range(8):
        new = arith.update_entry(old, sample, shift)
        assert np.all(new >= np.minimum(old, sample))
        assert np.all(new <= np.maximum(old, sample))


def test_update_at_k0_takes_the_sample():
    old = np.array([7, 100, 65535, 0], dtype=np.int64)
    row = arith.update_row(old, np.array([3, 2 * 300, 0, 2 * 65535]), 2, 0, 9, 4)
    assert list(row) == [2, 300, 0, 65535]


def test_new_row_takes_the_sample_and_pads_with_zero():
    row = arith.update_row(None, np.array([10, 20, 31, 40, 51]), 1, 7, 0, 5)
    assert list(row) == [10, 20, 31, 40, 51, 0, 0, 0]


def test_learned_row_keeps_its_padding():
    old = np.arange(1000, 1008)
    row = arith.update_row(old, np.full(5, 1000), 1, 1, 4, 5)
    assert list(row[5:]) == [1005, 1006, 1007]
    assert list(row[:5]) == [1000, 1001, 1001, 1002, 1002]


# -----------------------------------------------------------------------------
# Growing memory from a cleared map (C7)
# -----------------------------------------------------------------------------
def first_visit_weight(k_reg, visits):
    weight = 1.0
    for count in range(1, visits):
        weight *= 1 - 2.0 ** -arith.gain_shift(k_reg, count)
    return weight


def test_growing_memory_at_k7_forgets_the_first_visit():
    entry, count = None, 0
    for visit in range(15):
        sample = np.array([40000 if visit == 0 else 0])
        entry = arith.update_row(entry, sample, 1, 7, count, 1)
        count = arith.new_count(count, False)
    assert count == 15
    expected = 40000 * first_visit_weight(7, 15)
    assert expected < 0.03 * 40000
    assert abs(int(entry[0]) - expected) <= 16


def test_growing_memory_averages_the_first_visits_equally():
    entry, count = None, 0
    samples = [1000, 3000]
    for sample in samples:
        entry = arith.update_row(entry, np.array([sample]), 1, 7, count, 1)
        count = arith.new_count(count, False)
    assert int(entry[0]) == 2000


def test_count_saturates_and_read_error_restarts_it():
    assert arith.new_count(254, False) == 255
    assert arith.new_count(255, False) == 255
    assert arith.new_count(200, True) == 1


# -----------------------------------------------------------------------------
# Geometry, thresholds and words
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("length, rs, cells", [
    (64, 0, 64), (65, 2, 17), (4096, 2, 1024), (4096, 0, 4096), (1, 4, 1), (4096, 4, 256),
])
def test_map_cells(length, rs, cells):
    assert arith.map_cells(length, rs) == cells


def test_cell_maxima_take_the_largest_level():
    levels = [5, 9, 1, 2, 3, 4, 4, 7, 8, 0]
    assert list(arith.cell_maxima(levels, 2)) == [9, 7, 8]
    assert list(arith.cell_maxima(levels, 0)) == levels


def test_bin_and_address():
    assert arith.bin_of(0xFFFF, 10) == 1023
    assert arith.bin_of(0x1234, 4) == 1
    assert arith.row_address(0x10000, 3) == 0x10000 + 3 * 2048


def test_threshold_saturates():
    assert list(arith.threshold([0xF000, 0xFFFF, 5], 0x1000)) == [0xFFFF, 0xFFFF, 0x1005]


def test_words_round_trip():
    row = [1, 2, 3, 0xFFFF, 5, 6, 7, 8]
    words = arith.pack_words(row)
    assert words[0] == 0xFFFF_0003_0002_0001
    assert arith.unpack_words(words) == row


# -----------------------------------------------------------------------------
# Range checks
# -----------------------------------------------------------------------------
def test_reset_values_are_legal():
    values = dict(regs.RESET)
    for addr in (regs.BASE, regs.GEOM, regs.UPDATE, regs.OFFSET, regs.AXI_ATTR):
        assert regs.write_legal(addr, values[addr], values)


@pytest.mark.parametrize("addr, data, legal", [
    (regs.BASE, 0x1000, True), (regs.BASE, 0x1800, False),
    (regs.BASE, 0xFFF80000, True), (regs.BASE, 0xFFF81000, False),
    (regs.GEOM, regs.geom(4, 10), True), (regs.GEOM, regs.geom(5, 8), False),
    (regs.GEOM, regs.geom(0, 3), False), (regs.GEOM, regs.geom(0, 11), False),
    (regs.GEOM, regs.geom(2, 8) | 0x10000, False),
    (regs.UPDATE, regs.update(7, 255), True), (regs.UPDATE, regs.update(0, 0), False),
    (regs.UPDATE, regs.update(3, 4) | 8, False),
    (regs.OFFSET, 0xFFFF, True), (regs.OFFSET, 0x10000, False),
    (regs.AXI_ATTR, regs.axi_attr(0xF, 7), True), (regs.AXI_ATTR, regs.axi_attr(0x4, 0), False),
    (regs.AXI_ATTR, regs.axi_attr(0x1, 0), True), (regs.AXI_ATTR, 0x80, False),
])
def test_range_checks(addr, data, legal):
    values = dict(regs.RESET)
    assert regs.write_legal(addr, data, values) == legal


def test_base_and_geom_are_checked_together():
    values = dict(regs.RESET)
    values[regs.BASE] = 0xFFE00000
    assert regs.write_legal(regs.GEOM, regs.geom(2, 10), values)
    values[regs.BASE] = 0xFFE01000
    assert not regs.write_legal(regs.GEOM, regs.geom(2, 10), values)
