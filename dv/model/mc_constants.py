#!/usr/bin/env python3
# =============================================================================
# mc_constants.py : censoring and detection constants by Monte Carlo
# =============================================================================
import argparse
import hashlib
import json
import math
import os
import sys
from multiprocessing import Pool

import numpy as np
from scipy import optimize, stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pkmodel import arith, detector, regs  # noqa: E402

PFA = 1.0e-3
PFC = 1.0e-2
WINDOWS = 1_000_000
CHUNK = 100_000
MIN_DEPTH_WINDOWS = 400
SEED_CALIBRATE = 1
GUARD = 2

CEN_MAX = {regs.ACOSD: (1 << 16) - 1, regs.ACCAD: (1 << 20) - 1}
GAIN_MAX = (1 << 20) - 1
ALWAYS_SET = 1 << 21

IQ_LIMIT = (1 << 17) - 1

# -----------------------------------------------------------------------------
# Clutter points
# -----------------------------------------------------------------------------
# Shape parameters belong to the amplitude A = |I + jQ|. The scale is the
# median amplitude (lognormal), the Weibull scale b, or the per-component
# deviation (gaussian), chosen to keep the 1e-10 upper amplitude quantile
# below 18-bit full scale.
CLUTTER = {
    "logn0355": ("lognormal", 0.355, 8192.0),
    "logn0700": ("lognormal", 0.700, 1024.0),
    "weib1500": ("weibull", 1.5, 12000.0),
    "weib3000": ("weibull", 3.0, 32768.0),
    "gauss":    ("gaussian", None, 16384.0),
}
CLUTTER_ORDER = list(CLUTTER)
CENSOR_CLUTTER = CLUTTER_ORDER[:4]
POINTS = ((24, 16), (36, 24))
MODE_TAG = {regs.ACOSD: "acosd", regs.ACCAD: "accad"}
DIR_TAG = {regs.FORWARD: "fwd", regs.BACKWARD: "bwd"}


def amplitude(rng, count, name):
    kind, shape, scale = CLUTTER[name]
    if kind == "lognormal":
        return scale * np.exp(shape * rng.standard_normal(count))
    if kind == "weibull":
        return scale * rng.weibull(shape, count)
    return scale * np.sqrt(rng.standard_exponential(count) * 2.0)


def amplitude_sf(a, name):
    kind, shape, scale = CLUTTER[name]
    a = np.asarray(a, dtype=np.float64)
    if kind == "lognormal":
        return stats.norm.sf(np.log(a / scale) / shape)
    if kind == "weibull":
        return np.exp(-(a / scale) ** shape)
    return np.exp(-0.5 * (a / scale) ** 2)


def iq_samples(rng, count, name):
    """Rounded, saturated 18-bit I and Q of homogeneous cells."""
    amp = amplitude(rng, count, name)
    phase = 2.0 * np.pi * rng.random(count)
    i = np.clip(np.rint(amp * np.cos(phase)), -IQ_LIMIT - 1, IQ_LIMIT).astype(np.int64)
    q = np.clip(np.rint(amp * np.sin(phase)), -IQ_LIMIT - 1, IQ_LIMIT).astype(np.int64)
    return i, q


def cell_levels(rng, count, name):
    i, q = iq_samples(rng, count, name)
    return arith.levels(i * i + q * q)


# -----------------------------------------------------------------------------
# Tail of the CUT level
# -----------------------------------------------------------------------------
def level_tail(name):
    """P(level(P0) > t) for t = 0 .. 65535, from the amplitude law.

    The smallest power whose level exceeds t is found by bisection over the
    exact converter, so only the I/Q rounding (below 1e-8 of the power at
    these scales) is left out.
    """
    t = np.arange(1 << 16, dtype=np.int64)
    lo = np.ones_like(t)
    hi = np.full_like(t, 1 << 36)
    for _ in range(37):
        mid = (lo + hi) // 2
        above = arith.levels(mid) > t
        hi = np.where(above, mid, hi)
        lo = np.where(above, lo, mid + 1)
    tail = amplitude_sf(np.sqrt(hi.astype(np.float64)), name)
    tail[hi >= (1 << 36)] = 0.0
    return tail


# -----------------------------------------------------------------------------
# Windows and their statistics
# -----------------------------------------------------------------------------
class Windows:
    """Sorted homogeneous windows with prefix sums, as the detector sees them."""

    def __init__(self, rng, count, n, name):
        rows = []
        for start in range(0, count, CHUNK):
            size = min(CHUNK, count - start)
            rows.append(np.sort(cell_levels(rng, size * n, name).reshape(size, n), axis=1))
        self.x = np.concatenate(rows).astype(np.int64)
        self.s1 = np.cumsum(self.x, axis=1)
        self.s2 = np.cumsum(self.x * self.x, axis=1)
        self.n = n
        self.count = count

    def ranked(self, j):
        """X(j), 1-based."""
        return self.x[:, j - 1]

    def prefix(self, j):
        return self.s1[:, j - 1], self.s2[:, j - 1]


def censor_scores(win, mode, p_e, direction):
    """Score q_k per window and depth k = p_e .. n-1; t_k is set when const_k < q_k."""
    cols = []
    for k in range(p_e, win.n):
        nxt = win.ranked(k + 1)
        j = detector.censor_reference(k, p_e, direction)
        if mode == regs.ACOSD:
            cols.append(nxt - win.ranked(j))
            continue
        s1, s2 = win.prefix(j)
        diff = j * nxt - s1
        spread = j * s2 - s1 * s1
        num = diff * diff * 4096
        safe = np.maximum(spread, 1)
        score = np.where(diff > 0, (num + safe - 1) // safe, 0)
        score = np.where((diff > 0) & (spread == 0), ALWAYS_SET, score)
        cols.append(score)
    return np.stack(cols, axis=1)


def pick_constant(score, mask, target, top):
    """Integer constant c whose count of (score > c) within mask is nearest target."""
    values = np.sort(score[mask])[::-1]
    target = int(max(0, min(target, len(values) - 1)))
    upper = int(values[target]) if len(values) else 0
    best = None
    for c in (upper - 1, upper):
        c = max(0, min(c, top))
        hits = int(np.count_nonzero(values > c))
        if best is None or abs(hits - target) < abs(best[1] - target):
            best = (c, hits)
    return best[0]


def calibrate_censor(scores, direction, mode, pfc):
    """Per-depth censoring constants in the order the priority visits the depths."""
    count, tests = scores.shape
    top = CEN_MAX[mode]
    consts = np.zeros(tests, dtype=np.int64)
    if direction == regs.FORWARD:
        alive = np.ones(count, dtype=bool)
        censored = 0
        for j in range(tests):
            goal = round(count * pfc * (j + 1) / tests) - censored
            consts[j] = pick_constant(scores[:, j], alive, goal, top)
            fired = alive & (scores[:, j] > consts[j])
            censored += int(np.count_nonzero(fired))
            alive &= ~fired
    else:
        everyone = np.ones(count, dtype=bool)
        for j in range(tests - 1, -1, -1):
            consts[j] = pick_constant(scores[:, j], everyone, round(count * pfc), top)
    return consts


def depths(scores, consts, direction, p_e, n):
    fired = scores > consts[None, :]
    if direction == regs.FORWARD:
        first = np.argmax(fired, axis=1)
        return np.where(fired.any(axis=1), p_e + first, n)
    clear = ~fired
    last = clear.shape[1] - 1 - np.argmax(clear[:, ::-1], axis=1)
    return np.where(clear.any(axis=1), p_e + last + 1, p_e)


# -----------------------------------------------------------------------------
# Thresholds
# -----------------------------------------------------------------------------
def isqrt_vec(v):
    r = np.floor(np.sqrt(v.astype(np.float64))).astype(np.int64)
    r -= (r * r > v).astype(np.int64)
    r += ((r + 1) * (r + 1) <= v).astype(np.int64)
    return r


def mean_vec(total, count):
    return (total * arith.RECIP[count] + (1 << 19)) >> 20


class ThresholdTerms:
    """Gain-independent parts of the threshold at depth d for a set of windows."""

    def __init__(self, win, mode, d, rows):
        self.mode = mode
        self.d = d
        if mode == regs.ACOSD:
            self.base = win.ranked(1)[rows]
            self.span = win.ranked(d)[rows] - self.base
        else:
            s1, s2 = win.prefix(d)
            s1 = s1[rows]
            self.base = s1
            self.span = isqrt_vec(d * s2[rows] - s1 * s1)

    def threshold(self, gain):
        lift = (gain * self.span + 2048) >> 12
        if self.mode == regs.ACOSD:
            value = self.base + lift
        else:
            value = mean_vec(self.base + lift, self.d)
        return np.minimum(value, 0xFFFF)


def pick_gain(terms, tail, pfa):
    """Integer gain whose mean hit probability is nearest pfa."""
    def rate(gain):
        return float(tail[terms.threshold(gain)].mean())

    lo, hi = 0, GAIN_MAX
    if rate(hi) > pfa:
        lo = hi
    while lo < hi:
        mid = (lo + hi) // 2
        if rate(mid) <= pfa:
            hi = mid
        else:
            lo = mid + 1
    best = lo
    if lo > 0 and abs(rate(lo - 1) - pfa) < abs(rate(lo) - pfa):
        best = lo - 1
    hits = tail[terms.threshold(best)]
    return best, float(hits.mean()), float(hits.std() / math.sqrt(len(hits)))


# -----------------------------------------------------------------------------
# One clutter point and row
# -----------------------------------------------------------------------------
def row_shape(n_full, p, edge):
    if edge:
        return n_full // 2, (p + 1) // 2
    return n_full, p


def seed_for(base, n_full, p, name, edge):
    key = (n_full, p, CLUTTER_ORDER.index(name), int(edge))
    return np.random.SeedSequence(base, spawn_key=key)


def censor_task(job):
    n_full, p, name, edge, count = job
    n, p_e = row_shape(n_full, p, edge)
    rng = np.random.default_rng(seed_for(SEED_CALIBRATE, n_full, p, name, edge))
    win = Windows(rng, count, n, name)
    tail = level_tail(name)
    everyone = np.arange(count)
    out = {"n_full": n_full, "p": p, "clutter": name, "edge": edge, "n": n,
           "p_e": p_e, "windows": count, "tables": {}}
    for mode in (regs.ACOSD, regs.ACCAD):
        for direction in (regs.FORWARD, regs.BACKWARD):
            scores = censor_scores(win, mode, p_e, direction)
            consts = calibrate_censor(scores, direction, mode, PFC)
            depth = depths(scores, consts, direction, p_e, n)
            gains = {}
            for d in range(p_e, n + 1):
                rows = np.flatnonzero(depth == d)
                conditional = len(rows) >= MIN_DEPTH_WINDOWS
                terms = ThresholdTerms(win, mode, d, rows if conditional else everyone)
                gain, rate, rate_se = pick_gain(terms, tail, PFA)
                gains[d] = {"gain": int(gain), "rate": rate, "rate_se": rate_se,
                            "windows": int(len(rows)),
                            "conditional": conditional}
            tag = "%s_%s" % (MODE_TAG[mode], DIR_TAG[direction])
            out["tables"][tag] = {
                "cen": {int(k): int(c) for k, c in zip(range(p_e, n), consts)},
                "thr": gains,
                "pfc": float(np.count_nonzero(depth < n)) / count,
            }
    return out


# -----------------------------------------------------------------------------
# Gaussian noise offsets
# -----------------------------------------------------------------------------
def os_closed_form(n, k, offset):
    """Pfa of OS rank k of n on exponential power, threshold 2^(offset/1024) X(k)."""
    alpha = 2.0 ** (offset / 1024.0)
    i = np.arange(k)
    return float(np.exp(np.sum(np.log(n - i) - np.log(n - i + alpha))))


def os_offset(n, k, pfa):
    root = optimize.brentq(lambda a: os_closed_form(n, k, 1024.0 * math.log2(a)) - pfa,
                           1.0 + 1e-9, 1e9)
    return int(round(1024.0 * math.log2(root)))


def pick_offset(base, tail, pfa):
    def rate(offset):
        return float(tail[np.minimum(base + offset, 0xFFFF)].mean())

    lo, hi = 0, 0xFFFF
    while lo < hi:
        mid = (lo + hi) // 2
        if rate(mid) <= pfa:
            hi = mid
        else:
            lo = mid + 1
    best = lo
    if lo > 0 and abs(rate(lo - 1) - pfa) < abs(rate(lo) - pfa):
        best = lo - 1
    return best, rate(best)


def gauss_task(job):
    n_full, p, edge, count = job
    name = "gauss"
    n = n_full // 2 if edge else n_full
    kos = 3 * n_full // 4
    k_e = (kos + 1) // 2 if edge else kos
    half = n_full // 2
    rng = np.random.default_rng(seed_for(SEED_CALIBRATE, n_full, p, name, edge))
    cells = np.concatenate([cell_levels(rng, min(CHUNK, count - s) * n, name)
                            for s in range(0, count, CHUNK)]).reshape(count, n)
    tail = level_tail(name)
    ranked = np.sort(cells, axis=1)
    out = {"n_full": n_full, "p": p, "clutter": name, "edge": edge, "n": n,
           "kos": kos, "k_e": k_e, "windows": count}
    out["ca"] = pick_offset(mean_vec(cells.sum(axis=1), n), tail, PFA)
    if edge:
        out["go"] = out["so"] = out["ca"]
    else:
        lead = mean_vec(cells[:, :half].sum(axis=1), half)
        lag = mean_vec(cells[:, half:].sum(axis=1), half)
        out["go"] = pick_offset(np.maximum(lead, lag), tail, PFA)
        out["so"] = pick_offset(np.minimum(lead, lag), tail, PFA)
    offset = os_offset(n, k_e, PFA)
    mc = tail[np.minimum(ranked[:, k_e - 1] + offset, 0xFFFF)]
    out["os"] = {"offset": offset, "closed": os_closed_form(n, k_e, offset),
                 "closed_half": os_closed_form(n, k_e, offset + 0.5),
                 "mc": float(mc.mean()), "mc_se": float(mc.std() / math.sqrt(count))}
    return out


# -----------------------------------------------------------------------------
# Register-load files
# -----------------------------------------------------------------------------
COMMAND = "python3 dv/model/mc_constants.py --write dv/tests/cases/constants"


def load_lines(n_full, p, mode, direction, shadow):
    lines = ["# generated by %s" % COMMAND]
    cfg = regs.det_cfg(mode, direction, GUARD, n_full, p, 3 * n_full // 4)
    lines.append("W %03x %08x 0" % (regs.DET_CFG, cfg))
    lines.append("W %03x %08x 0" % (regs.INTEG, 1))
    for addr in sorted(shadow):
        lines.append("W %03x %08x 0" % (addr, shadow[addr]))
    return lines


def censor_shadow(full, edge_row, tag):
    shadow = {}
    for row, cen_at, thr_at in ((full, regs.cen_full, regs.thr_full),
                                (edge_row, regs.cen_edge, regs.thr_edge)):
        table = row["tables"][tag]
        for k, c in table["cen"].items():
            shadow[cen_at(int(k))] = c
        for d, entry in table["thr"].items():
            shadow[thr_at(int(d))] = entry["gain"]
    return shadow


def gauss_shadow(full, edge_row):
    shadow = {}
    for row, delta in ((full, 0), (edge_row, regs.EDGE_DELTA)):
        shadow[regs.OFF_CA_FULL + delta] = int(row["ca"][0])
        shadow[regs.OFF_GO_FULL + delta] = int(row["go"][0])
        shadow[regs.OFF_SO_FULL + delta] = int(row["so"][0])
        shadow[regs.OFF_OS_FULL + delta] = int(row["os"]["offset"])
    return shadow


def file_name(n_full, p, tag, clutter):
    return "%s_n%dp%d_%s.txt" % (tag, n_full, p, clutter)


# -----------------------------------------------------------------------------
# Cached runs
# -----------------------------------------------------------------------------
def code_digest():
    digest = hashlib.sha256()
    for path in (os.path.abspath(__file__), detector.__file__, arith.__file__):
        with open(path, "rb") as f:
            digest.update(f.read())
    return digest.hexdigest()[:12]


# A cached result is reused only by the same generator and model source, so
# that a change to the tests or the arithmetic never picks up stale tables.
def cache_name(cache, job):
    if len(job) == 5:
        n_full, p, name, edge, count = job
    else:
        n_full, p, edge, count = job
        name = "gauss"
    return os.path.join(cache, "%s_n%dp%d_%s_w%d_%s.json" % (
        name, n_full, p, "edge" if edge else "full", count, code_digest()))


def run_job(args):
    cache, job = args
    path = cache_name(cache, job)
    if os.path.exists(path):
        with open(path) as f:
            return json.load(f)
    result = censor_task(job) if len(job) == 5 else gauss_task(job)
    with open(path + ".tmp", "w") as f:
        json.dump(result, f, indent=1, sort_keys=True)
    os.replace(path + ".tmp", path)
    return json.loads(json.dumps(result))


def all_jobs(count):
    jobs = []
    for n_full, p in POINTS:
        for name in CENSOR_CLUTTER:
            for edge in (False, True):
                jobs.append((n_full, p, name, edge, count))
        for edge in (False, True):
            jobs.append((n_full, p, edge, count))
    return jobs


def compute(cache, count, workers):
    os.makedirs(cache, exist_ok=True)
    jobs = all_jobs(count)
    # the largest windows first, to even out the pool
    order = sorted(range(len(jobs)), key=lambda j: -jobs[j][0] * (2 - jobs[j][-2]))
    with Pool(workers) as pool:
        done = pool.map(run_job, [(cache, jobs[j]) for j in order], chunksize=1)
    results = [None] * len(jobs)
    for j, r in zip(order, done):
        results[j] = r
    return results


def index(results):
    out = {}
    for r in results:
        out[(r["n_full"], r["p"], r["clutter"], r["edge"])] = r
    return out


def write_files(results, outdir):
    os.makedirs(outdir, exist_ok=True)
    table = index(results)
    written = []
    for n_full, p in POINTS:
        for name in CENSOR_CLUTTER:
            full = table[(n_full, p, name, False)]
            edge_row = table[(n_full, p, name, True)]
            for mode in (regs.ACOSD, regs.ACCAD):
                for direction in (regs.FORWARD, regs.BACKWARD):
                    tag = "%s_%s" % (MODE_TAG[mode], DIR_TAG[direction])
                    lines = load_lines(n_full, p, mode, direction,
                                       censor_shadow(full, edge_row, tag))
                    written.append(_dump(outdir, file_name(n_full, p, tag, name), lines))
        full = table[(n_full, p, "gauss", False)]
        edge_row = table[(n_full, p, "gauss", True)]
        lines = load_lines(n_full, p, regs.OS, regs.FORWARD, gauss_shadow(full, edge_row))
        written.append(_dump(outdir, file_name(n_full, p, "os", "gauss"), lines))
    return written


def _dump(outdir, name, lines):
    path = os.path.join(outdir, name)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")
    return path


def read_load_file(path):
    """Shadow registers from a register-load file, over the reset values."""
    shadow = regs.reset_shadow()
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            assert fields[0] == "W", line
            shadow[int(fields[1], 16)] = int(fields[2], 16)
    return shadow


# -----------------------------------------------------------------------------
# Cross-check against the model's own arithmetic
# -----------------------------------------------------------------------------
def self_check(results, outdir, count=3000):
    """Vectorised depth and threshold against pkmodel on fresh windows."""
    table = index(results)
    rng = np.random.default_rng(99)
    checked = 0
    for n_full, p in POINTS:
        for name in CENSOR_CLUTTER:
            for edge in (False, True):
                row = table[(n_full, p, name, edge)]
                n, p_e = row["n"], row["p_e"]
                win = Windows(rng, count, n, name)
                for mode in (regs.ACOSD, regs.ACCAD):
                    for direction in (regs.FORWARD, regs.BACKWARD):
                        scores = censor_scores(win, mode, p_e, direction)
                        tag = "%s_%s" % (MODE_TAG[mode], DIR_TAG[direction])
                        path = os.path.join(outdir, file_name(n_full, p, tag, name))
                        dset = detector.DetectorSet(read_load_file(path))
                        consts = np.array([dset.cen(k, edge) for k in range(p_e, n)])
                        depth = depths(scores, consts, direction, p_e, n)
                        for w in range(count):
                            ranked = win.x[w].tolist()
                            s1 = [0] + win.s1[w].tolist()
                            s2 = [0] + win.s2[w].tolist()
                            d = detector.censor_depth(ranked, s1, s2, n, p_e, dset, edge)
                            assert d == depth[w], (path, w, d, depth[w])
                            terms = ThresholdTerms(win, mode, d, np.array([w]))
                            mine = int(terms.threshold(dset.thr(d, edge))[0])
                            gain = dset.thr(d, edge)
                            if mode == regs.ACOSD:
                                ref = arith.sat(ranked[0] + ((gain * (ranked[d - 1] - ranked[0])
                                                              + 2048) >> 12))
                            else:
                                spread = d * s2[d] - s1[d] * s1[d]
                                ref = arith.sat(arith.mean(
                                    s1[d] + ((gain * arith.isqrt(spread) + 2048) >> 12), d))
                            assert mine == ref, (path, w, mine, ref)
                            checked += 1
    return checked


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def summary(results):
    table = index(results)
    lines = []
    for n_full, p in POINTS:
        for name in CENSOR_CLUTTER:
            for edge in (False, True):
                row = table[(n_full, p, name, edge)]
                for tag, t in sorted(row["tables"].items()):
                    thr = t["thr"]
                    fallback = [d for d, e in thr.items() if not e["conditional"]]
                    lines.append("%-9s %-5s n=%2d p_e=%2d %-9s Pfc %.5f gain[n] %7d  "
                                 "cen[p_e] %7d cen[n-1] %7d  fixed-depth gains %s" % (
                                     name, "edge" if edge else "full", row["n"], row["p_e"],
                                     tag, t["pfc"], thr[str(row["n"])]["gain"],
                                     t["cen"][str(row["p_e"])], t["cen"][str(row["n"] - 1)],
                                     ",".join(sorted(fallback, key=int)) or "-"))
        for edge in (False, True):
            row = table[(n_full, p, "gauss", edge)]
            o = row["os"]
            lines.append("gauss     %-5s n=%2d k=%2d CA %5d GO %5d SO %5d OS %5d  OS Pfa "
                         "closed %.4e mc %.4e +- %.1e" % (
                             "edge" if edge else "full", row["n"], row["k_e"], row["ca"][0],
                             row["go"][0], row["so"][0], o["offset"], o["closed"], o["mc"],
                             o["mc_se"]))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write", metavar="DIR", help="register-load file folder")
    parser.add_argument("--cache", default=os.environ.get("STATS_BUILD", "build/stats") + "/mc")
    parser.add_argument("--windows", type=int, default=WINDOWS)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--check", action="store_true", help="compare with the model")
    args = parser.parse_args()
    results = compute(args.cache, args.windows, args.jobs)
    print("\n".join(summary(results)))
    if args.write:
        for path in write_files(results, args.write):
            print("wrote", path)
        if args.check:
            print("checked %d windows against the model" % self_check(results, args.write))
    return 0


if __name__ == "__main__":
    sys.exit(main())
