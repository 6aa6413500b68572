# =============================================================================
# batch.py : GO and excision decisions for many sweeps at once
# =============================================================================
# Same integer arithmetic as detector.detect_sweep, vectorized over sweeps so
# that false-alarm runs of many thousand sweeps take seconds. The model tests
# hold the two bit for bit equal.
import numpy as np

from . import regs
from .arith import LEVEL_MAX, RECIP

_RECIP = np.array(RECIP, dtype=np.int64)


def _mean(total, count):
    return (total * _RECIP[count] + (1 << 19)) >> 20


def detect_batch(cell_levels, dset):
    """Decisions for every row of a (sweeps, cells) level array.

    Returns hit, threshold and depth arrays of the same shape.
    """
    levels = np.asarray(cell_levels, dtype=np.int64)
    sweeps, length = levels.shape
    half = dset.n // 2
    g = dset.g
    hit = np.zeros(levels.shape, dtype=np.int64)
    thr = np.zeros(levels.shape, dtype=np.int64)
    depth = np.zeros(levels.shape, dtype=np.int64)

    value = np.zeros(sweeps, dtype=np.int64)
    last = np.zeros(sweeps, dtype=np.int64)
    disabled = np.ones(sweeps, dtype=bool)
    for r in range(length):
        lead_use = r - g - half >= 0
        lag_use = r + g + half <= length - 1
        edge = not (lead_use and lag_use)
        windows = []
        if lead_use:
            windows.append(levels[:, r - g - half:r - g])
        if lag_use:
            windows.append(levels[:, r + g + 1:r + g + half + 1])

        if dset.mode == regs.GO:
            means = [_mean(w.sum(axis=1), half) for w in windows]
            pick = np.maximum.reduce(means) if len(means) > 1 else means[0]
            t = np.minimum(pick + dset.scalar(regs.OFF_GO_FULL, edge), LEVEL_MAX)
            d = np.full(sweeps, len(windows) * half, dtype=np.int64)
        elif dset.mode == regs.EXC:
            bound = value + dset.scalar(regs.EXC_C0_FULL, edge)
            counts = []
            means = []
            for w in windows:
                keep = disabled[:, None] | (w <= bound[:, None])
                count = keep.sum(axis=1)
                counts.append(count)
                means.append(_mean((w * keep).sum(axis=1), count))
            wholly = np.logical_or.reduce([c == 0 for c in counts])
            fresh = np.maximum.reduce(means) if len(means) > 1 else means[0]
            value = np.where(wholly, value, fresh)
            fresh_thr = np.minimum(fresh + dset.scalar(regs.EXC_GAM_FULL, edge), LEVEL_MAX)
            last = np.where(wholly, last, fresh_thr)
            disabled = wholly
            t = last
            d = np.add.reduce(counts)
        else:
            raise ValueError("batch mode %d" % dset.mode)

        thr[:, r] = t
        depth[:, r] = d
        hit[:, r] = levels[:, r] > t
    return hit, thr, depth
