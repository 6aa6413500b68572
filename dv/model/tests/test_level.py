# =============================================================================
# test_level.py : log2 converter against double precision
# =============================================================================
import math

import numpy as np

from pkmodel.arith import LOG_TABLE, RECIP, level, levels, mean


def test_table_ends():
    assert LOG_TABLE[0] == 0
    assert LOG_TABLE[64] == 16384
    assert len(LOG_TABLE) == 65


def test_reciprocals():
    assert RECIP[1] == 1 << 20
    assert RECIP[3] == 349525
    assert RECIP[48] == 21845
    for j in range(1, 49):
        assert abs(RECIP[j] - (1 << 20) / j) <= 0.5


def test_floor_and_extremes():
    assert level(0) == 0
    assert level(1) == 0
    assert level(2) == 1024
    assert level(1 << 35) == 35 * 1024
    assert level((1 << 36) - 1) == 36864


def test_error_over_whole_range():
    rng = np.random.default_rng(7)
    samples = []
    for e in range(36):
        low = 1 << e
        samples.append(low)
        samples.append(2 * low - 1)
        samples.extend(int(v) for v in rng.integers(low, 2 * low, 400, dtype=np.int64))
    samples.extend(int(v) for v in rng.integers(1, 1 << 36, 20000, dtype=np.int64))
    worst = 0.0
    for p in samples:
        err = abs(level(p) / 1024.0 - math.log2(p))
        worst = max(worst, err)
    assert worst <= 0.002
    assert worst <= 0.0007


def test_vector_matches_scalar():
    rng = np.random.default_rng(3)
    powers = np.concatenate([rng.integers(0, 1 << 36, 50000, dtype=np.int64),
                             np.array([0, 1, 2, 3, (1 << 36) - 1, 1 << 35, (1 << 35) - 1])])
    fast = levels(powers)
    assert all(int(a) == level(int(p)) for a, p in zip(fast, powers))


def test_dense_segment_boundaries():
    # every segment start and the codes either side, at two exponents
    for e in (20, 35):
        for s in range(64):
            base = (1 << e) + (s << (e - 6))
            for p in (base - 1, base, base + 1):
                assert abs(level(p) / 1024.0 - math.log2(p)) <= 0.002


def test_mean_of_equal_values_close():
    for j in range(1, 49):
        for v in (0, 1, 1000, 20000, 36864):
            assert abs(mean(v * j, j) - v) <= 1
