# =============================================================================
# test_detector.py : hand-checked window, censoring and threshold cases
# =============================================================================
import pytest

from pkmodel import regs
from pkmodel.arith import mean
from pkmodel.detector import DetectorSet, detect_sweep


def make_set(mode, n=8, p=4, kos=6, g=0, direction=regs.FORWARD, scalars=None,
             cen=None, thr=None, cen_edge=None, thr_edge=None):
    shadow = regs.reset_shadow()
    shadow[regs.DET_CFG] = regs.det_cfg(mode, direction, g, n, p, kos)
    shadow.update(scalars or {})
    for k, v in (cen or {}).items():
        shadow[regs.cen_full(k)] = v
    for d, v in (thr or {}).items():
        shadow[regs.thr_full(d)] = v
    for k, v in (cen_edge or {}).items():
        shadow[regs.cen_edge(k)] = v
    for d, v in (thr_edge or {}).items():
        shadow[regs.thr_edge(d)] = v
    return DetectorSet(shadow)


@pytest.mark.parametrize("mode", [regs.ACOSD, regs.ACCAD])
@pytest.mark.parametrize("direction", [regs.FORWARD, regs.BACKWARD])
def test_equal_samples_censor_nothing(mode, direction):
    dset = make_set(mode, n=16, p=8, g=1, direction=direction,
                    cen={k: 0 for k in range(1, 16)}, thr={d: 4096 for d in range(1, 17)},
                    cen_edge={k: 0 for k in range(1, 8)}, thr_edge={d: 4096 for d in range(1, 9)})
    out = detect_sweep([20000] * 64, dset)
    for r, (hit, x0, thr, depth) in enumerate(out):
        full = 9 <= r <= 54
        assert depth == (16 if full else 8)
        assert hit == 0


def test_edge_rows_and_window_sizes():
    dset = make_set(regs.CA, n=8, p=4, g=1, scalars={regs.OFF_CA_FULL: 100,
                                                      regs.OFF_CA_FULL + regs.EDGE_DELTA: 7})
    levels = list(range(1000, 1064))
    out = detect_sweep(levels, dset)
    # r = 0: lagging cells 2..5 only
    assert out[0][3] == 4
    assert out[0][2] == mean(sum(levels[2:6]), 4) + 7
    # r = 5: leading 0..3 and lagging 7..10
    assert out[5][3] == 8
    assert out[5][2] == mean(sum(levels[0:4]) + sum(levels[7:11]), 8) + 100
    # r = 63: leading 58..61 only
    assert out[63][2] == mean(sum(levels[58:62]), 4) + 7


def test_go_so_and_os():
    levels = [1000] * 20 + [5000] * 20 + [1000] * 24
    go = detect_sweep(levels, make_set(regs.GO, n=8, kos=6, g=0))
    so = detect_sweep(levels, make_set(regs.SO, n=8, kos=6, g=0))
    os_ = detect_sweep(levels, make_set(regs.OS, n=8, kos=6, g=0))
    # CUT 20: leading 16..19 at 1000, lagging 21..24 at 5000
    assert go[20][2] == 5000
    assert so[20][2] == 1000
    assert os_[20][2] == 5000     # X(6) of four 1000 and four 5000
    # edge: OS rank ceil(6/2) = 3 of the lagging subwindow
    assert os_[0][2] == 1000


def test_acosd_forward_and_backward():
    # full window of 8: six at 1000, one at 3000, one at 9000
    window_lead = [1000, 1000, 1000, 3000]
    window_lag = [1000, 1000, 1000, 9000]
    levels = [1000] * 4 + window_lead + [1234] + window_lag + [1000] * 51
    cen = {k: 512 for k in range(1, 8)}
    thr = {d: 8192 for d in range(1, 9)}
    fwd = detect_sweep(levels, make_set(regs.ACOSD, n=8, p=4, g=0, cen=cen, thr=thr))
    bwd = detect_sweep(levels, make_set(regs.ACOSD, n=8, p=4, g=0, cen=cen, thr=thr,
                                        direction=regs.BACKWARD))
    # ranked: 1000 x6, 3000, 9000. t_4, t_5 clear, t_6 set, t_7 set
    assert fwd[8][3] == 6
    assert bwd[8][3] == 6
    assert fwd[8][2] == 1000
    # ranked 1000 x4, 2000, 2100, 9000, 9100
    levels2 = [1000] * 4 + [1000, 1000, 1000, 2000] + [1234] + [2100, 9000, 9100, 1000] + [1000] * 51
    fwd2 = detect_sweep(levels2, make_set(regs.ACOSD, n=8, p=4, g=0, cen=cen, thr=thr))
    bwd2 = detect_sweep(levels2, make_set(regs.ACOSD, n=8, p=4, g=0, cen=cen, thr=thr,
                                          direction=regs.BACKWARD))
    # forward t_4 set against X(4)
    assert fwd2[8][3] == 4
    # backward: all four above X(4) + 512, so every test is set
    assert bwd2[8][3] == 4


def interferer_sweep(seed, count, n=36, g=2, length=80, cut=40):
    """Ramp clutter with count interferers of nearly equal level in random cells."""
    import numpy as np
    rng = np.random.default_rng(seed)
    half = n // 2
    cells = list(range(cut - g - half, cut - g)) + list(range(cut + g + 1, cut + g + half + 1))
    levels = [20000] * length
    order = rng.permutation(len(cells))
    for rank, index in enumerate(order):
        levels[cells[index]] = 20000 + 10 * rank
    for rank, index in enumerate(order[len(cells) - count:]):
        levels[cells[index]] = 36000 + 10 * rank
    return levels


@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("count", [4, 6, 10])
@pytest.mark.parametrize("mode,entry", [(regs.ACOSD, 1024), (regs.ACCAD, 9 * 4096)])
def test_backward_depth_with_strong_interferers(seed, count, mode, entry):
    # Interferers 10 codes apart do not censor one another, so each backward
    # test must find them against the 24 lowest levels and give d = 36 - count.
    levels = interferer_sweep(seed, count)
    cen = {k: entry for k in range(1, 36)}
    thr = {d: 4096 for d in range(1, 37)}
    for direction in (regs.FORWARD, regs.BACKWARD):
        out = detect_sweep(levels, make_set(mode, n=36, p=24, kos=27, g=2, cen=cen, thr=thr,
                                            direction=direction))
        assert out[40][3] == 36 - count, (direction, out[40][3])


def test_backward_reference_is_p_lowest():
    # ACCAD at n = 8, p = 4: ranked 100, 110, 120, 130, 200, 4000, 4010, 4020.
    # Against the 4 lowest, X(5) = 200 is 7.6 deviations out and is censored
    # at c_k = 9 (3 deviations), so backward every test is set and d = 4.
    # Forward t_4 is the same test and gives d = 4 as well.
    levels = [100] * 64
    cells = {0: 4010, 1: 120, 2: 200, 3: 100, 5: 110, 6: 4000, 7: 4020, 8: 130}
    for cell, value in cells.items():
        levels[cell] = value
    cen = {k: 9 * 4096 for k in range(1, 8)}
    thr = {d: 4096 for d in range(1, 9)}
    for direction in (regs.FORWARD, regs.BACKWARD):
        out = detect_sweep(levels, make_set(regs.ACCAD, n=8, p=4, g=0, cen=cen, thr=thr,
                                            direction=direction))
        assert out[4][3] == 4


def test_accad_threshold_arithmetic():
    levels = [1000, 1010, 990, 1005] * 16
    dset = make_set(regs.ACCAD, n=8, p=4, g=0, cen={k: 1 << 30 for k in range(1, 8)},
                    thr={d: 2 * 4096 for d in range(1, 9)})
    out = detect_sweep(levels, dset)
    r = 10
    window = sorted(levels[6:10] + levels[11:15])
    s1 = sum(window)
    s2 = sum(x * x for x in window)
    import math
    expect = mean(s1 + ((2 * 4096 * math.isqrt(8 * s2 - s1 * s1) + 2048) >> 12), 8)
    assert out[r][3] == 8
    assert out[r][2] == expect


def test_excision_wholly_excised_subwindow():
    # C0 = 1.0, gamma_D = 0.5, N = 8, G = 0
    dset = make_set(regs.EXC, n=8, g=0, scalars={
        regs.EXC_C0_FULL: 1024, regs.EXC_GAM_FULL: 512,
        regs.EXC_C0_FULL + regs.EDGE_DELTA: 1024, regs.EXC_GAM_FULL + regs.EDGE_DELTA: 512})
    levels = [10000] * 30 + [20000] * 4 + [10000] * 30
    out = detect_sweep(levels, dset)
    # first CUT: no excision, lagging 1..4 kept
    assert out[0][3] == 4 and out[0][2] == 10000 + 512
    # CUT 29: lagging 30..33 are all 20000 > 10000 + 1024, wholly excised
    assert out[29][3] == 4
    assert out[29][2] == out[28][2]
    # CUT 30: excision disabled, every cell kept
    assert out[30][3] == 8


def test_sweep_end_cells_use_complete_subwindow_only():
    # a low cell planted in the incomplete leading subwindow must not matter
    base = [30000] * 64
    planted = list(base)
    planted[1] = 100
    dset = make_set(regs.OS, n=8, kos=4, g=0)
    a = detect_sweep(base, dset)
    b = detect_sweep(planted, dset)
    # CUT 3: leading needs cells -1..2 so only lagging 4..7 is in use
    assert a[3] == b[3]


@pytest.mark.parametrize("mode", [regs.GO, regs.EXC])
@pytest.mark.parametrize("n,g", [(8, 0), (20, 0), (16, 3)])
def test_batch_matches_sweep(mode, n, g):
    import numpy as np
    from pkmodel.batch import detect_batch
    rng = np.random.default_rng(n + g)
    levels = rng.integers(20000, 24000, size=(12, 70))
    levels[:, 30:40] += 6000                       # strong block, excised
    levels[3, 5:20] = 0                            # floor code
    levels[4, :] = 21000                           # equal samples
    scalars = {regs.OFF_GO_FULL: 900, regs.OFF_GO_FULL + regs.EDGE_DELTA: 1300,
               regs.EXC_C0_FULL: 1196, regs.EXC_C0_FULL + regs.EDGE_DELTA: 1100,
               regs.EXC_GAM_FULL: 1500, regs.EXC_GAM_FULL + regs.EDGE_DELTA: 2100}
    dset = make_set(mode, n=n, p=n // 2, kos=n // 2, g=g, scalars=scalars)
    hit, thr, depth = detect_batch(levels, dset)
    for row in range(levels.shape[0]):
        expect = detect_sweep([int(v) for v in levels[row]], dset)
        assert [h for h, _, _, _ in expect] == list(hit[row])
        assert [t for _, _, t, _ in expect] == list(thr[row])
        assert [d for _, _, _, d in expect] == list(depth[row])
