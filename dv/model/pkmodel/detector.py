# =============================================================================
# detector.py : window, censoring, thresholds and decisions
# =============================================================================
from . import regs
from .arith import isqrt, mean, sat


class DetectorSet:
    """Constants of one active set, read by the detector."""

    def __init__(self, shadow):
        self.regs = dict(shadow)
        f = regs.cfg_fields(self.regs[regs.DET_CFG])
        self.mode = f["mode"]
        self.direction = f["dir"]
        self.g = f["g"]
        self.n = f["n"]
        self.p = f["p"]
        self.kos = f["kos"]
        self.cmap = f["cmap"]
        self.m = self.regs[regs.INTEG]

    def scalar(self, full_addr, edge):
        return self.regs[full_addr + (regs.EDGE_DELTA if edge else 0)]

    def cen(self, k, edge):
        return self.regs[regs.cen_edge(k) if edge else regs.cen_full(k)]

    def thr(self, d, edge):
        return self.regs[regs.thr_edge(d) if edge else regs.thr_full(d)]


def censor_reference(k, p_e, direction):
    """Count j of the lowest levels that test t_k takes its reference from."""
    return k if direction == regs.FORWARD else p_e


def censor_depth(ranked, prefix1, prefix2, n, p_e, dset, edge):
    tests = []
    for k in range(p_e, n):
        entry = dset.cen(k, edge)
        nxt = ranked[k]
        j = censor_reference(k, p_e, dset.direction)
        if dset.mode == regs.ACOSD:
            tests.append(nxt > ranked[j - 1] + (entry & 0xFFFF))
        else:
            s1 = prefix1[j]
            diff = j * nxt - s1
            spread = j * prefix2[j] - s1 * s1
            tests.append(diff > 0 and diff * diff * 4096 > entry * spread)
    if dset.direction == regs.FORWARD:
        for k, hit in zip(range(p_e, n), tests):
            if hit:
                return k
        return n
    clear = [k for k, hit in zip(range(p_e, n), tests) if not hit]
    return clear[-1] + 1 if clear else p_e


def detect_sweep(cell_levels, dset, trace=None):
    """Return (hit, level, threshold, depth) for every cell of one sweep.

    In excision mode a given trace list receives, for every cell, the tuple
    (disabled, wholly excised, B, kept counts, kept sums, V after the cell),
    with one count and sum per in-use subwindow, leading first.
    """
    length = len(cell_levels)
    half = dset.n // 2
    g = dset.g
    out = []
    exc_value = 0
    exc_thr = 0
    exc_disabled = True
    for r in range(length):
        lead_use = r - g - half >= 0
        lag_use = r + g + half <= length - 1
        assert lead_use or lag_use, "sweep shorter than the window"
        edge = not (lead_use and lag_use)
        lead = cell_levels[r - g - half:r - g] if lead_use else []
        lag = cell_levels[r + g + 1:r + g + half + 1] if lag_use else []
        window = list(lead) + list(lag)
        n = len(window)
        ranked = sorted(window)
        prefix1 = [0]
        prefix2 = [0]
        for x in ranked:
            prefix1.append(prefix1[-1] + x)
            prefix2.append(prefix2[-1] + x * x)
        p_e = (dset.p + 1) // 2 if edge else dset.p
        k_e = (dset.kos + 1) // 2 if edge else dset.kos
        mode = dset.mode
        depth = n

        if mode == regs.CA:
            thr = sat(mean(prefix1[n], n) + dset.scalar(regs.OFF_CA_FULL, edge))
        elif mode in (regs.GO, regs.SO):
            means = [mean(sum(w), half) for w in (lead, lag) if len(w)]
            pick = max(means) if mode == regs.GO else min(means)
            off = regs.OFF_GO_FULL if mode == regs.GO else regs.OFF_SO_FULL
            thr = sat(pick + dset.scalar(off, edge))
        elif mode == regs.OS:
            thr = sat(ranked[k_e - 1] + dset.scalar(regs.OFF_OS_FULL, edge))
        elif mode == regs.ACOSD:
            depth = censor_depth(ranked, prefix1, prefix2, n, p_e, dset, edge)
            x1 = ranked[0]
            gain = dset.thr(depth, edge)
            thr = sat(x1 + ((gain * (ranked[depth - 1] - x1) + 2048) >> 12))
        elif mode == regs.ACCAD:
            depth = censor_depth(ranked, prefix1, prefix2, n, p_e, dset, edge)
            s1 = prefix1[depth]
            spread = depth * prefix2[depth] - s1 * s1
            gain = dset.thr(depth, edge)
            thr = sat(mean(s1 + ((gain * isqrt(spread) + 2048) >> 12), depth))
        elif mode == regs.EXC:
            bound = exc_value + dset.scalar(regs.EXC_C0_FULL, edge)
            kept = []
            for w in (lead, lag):
                if len(w):
                    cells = list(w) if exc_disabled else [x for x in w if x <= bound]
                    kept.append(cells)
            depth = sum(len(c) for c in kept)
            wholly = any(len(c) == 0 for c in kept)
            entry = (exc_disabled, wholly, bound, [len(c) for c in kept], [sum(c) for c in kept])
            if wholly:
                exc_disabled = True
            else:
                exc_value = max(mean(sum(c), len(c)) for c in kept)
                exc_thr = sat(exc_value + dset.scalar(regs.EXC_GAM_FULL, edge))
                exc_disabled = False
            if trace is not None:
                trace.append(entry + (exc_value,))
            thr = exc_thr
        else:
            raise ValueError("mode %d" % mode)

        x0 = cell_levels[r]
        out.append((int(x0 > thr), x0, thr, depth))
    return out


def combine_map(decisions, cmap, returns):
    """Apply the clutter map return to one sweep's CFAR decisions.

    returns holds (valid, threshold) per cell, or is None when no map is
    attached. Each result is (hit, level, threshold, depth, from_map).
    """
    out = []
    for r, (hit, x0, thr, depth) in enumerate(decisions):
        valid, map_thr = returns[r] if returns is not None else (0, 0)
        use = bool(valid) and (cmap == regs.CMAP_MAP
                               or (cmap == regs.CMAP_MAX and map_thr > thr))
        if use:
            out.append((int(x0 > map_thr), x0, map_thr, depth, 1))
        else:
            out.append((hit, x0, thr, depth, 0))
    return out
