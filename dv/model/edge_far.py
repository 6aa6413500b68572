#!/usr/bin/env python3
# =============================================================================
# edge_far.py : false-alarm rate cell by cell across a clutter edge
# =============================================================================
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pkmodel import arith, regs, stimulus  # noqa: E402
from pkmodel.arith import mean  # noqa: E402
from pkmodel.batch import detect_batch  # noqa: E402
from pkmodel.case import NOISE, Case  # noqa: E402
from pkmodel.cases import PAPER_CNR_DB, PAPER_POINTS  # noqa: E402
from pkmodel.detector import DetectorSet, detect_sweep  # noqa: E402

MODES = (("EXC", regs.EXC), ("GO", regs.GO))
CHUNK = 2000
SEED_CALIBRATE = 11
SEED_MEASURE = 12
TRACE_SPAN = range(-6, 4)


# -----------------------------------------------------------------------------
# Scenes
# -----------------------------------------------------------------------------
def edge_cell(point):
    return point.length // 2


def pulses(rng, count, point, edge, cnr_db):
    """Quantized I and Q of count groups of M pulses, shape (count, M, L).

    Noise has power NOISE in every cell. From cell `edge` on, Gaussian
    clutter of cnr_db above the noise is added, drawn afresh every pulse.
    """
    shape = (count, point.m, point.length)
    scale = np.full(point.length, np.sqrt(NOISE / 2.0))
    if edge is not None:
        scale[edge:] *= np.sqrt(1.0 + stimulus.db(cnr_db))
    z = scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    return stimulus.quantize(z)


def group_levels(i, q):
    power = (i * i + q * q).sum(axis=1)
    return arith.levels(np.minimum(power, arith.POW_MAX))


def detector_set(point, mode):
    shadow = regs.reset_shadow()
    config = point.config(mode)
    shadow[regs.DET_CFG] = regs.det_cfg(mode, regs.FORWARD, config["g"], point.n,
                                        config["p"], config["kos"])
    shadow[regs.INTEG] = point.m
    shadow.update(point.scalars())
    return DetectorSet(shadow)


def run_model(point, sweeps, seed, edge, cnr_db, zero_offsets=False):
    """Yield (mode name, levels, hit, threshold) for every chunk of groups."""
    rng = np.random.default_rng(seed)
    sets = {}
    for name, mode in MODES:
        dset = detector_set(point, mode)
        if zero_offsets:
            for addr in regs.SCALARS:
                if addr not in (regs.EXC_C0_FULL, regs.EXC_C0_FULL + regs.EDGE_DELTA):
                    dset.regs[addr] = 0
        sets[name] = dset
    done = 0
    while done < sweeps:
        count = min(CHUNK, sweeps - done)
        levels = group_levels(*pulses(rng, count, point, edge, cnr_db))
        for name, _ in MODES:
            hit, thr, _ = detect_batch(levels, sets[name])
            yield name, levels, hit, thr
        done += count


# -----------------------------------------------------------------------------
# Calibration in homogeneous noise
# -----------------------------------------------------------------------------
def offset_for(margins, pfa):
    """Smallest Q6.10 offset t with P(level > reference + t) <= pfa."""
    ordered = np.sort(margins)
    index = int(np.ceil((1.0 - pfa) * len(ordered))) - 1
    return max(int(ordered[min(index, len(ordered) - 1)]), 0)


def calibrate(point, sweeps, pfa, seed):
    half = point.k
    full = np.zeros(point.length, dtype=bool)
    full[half:point.length - half] = True
    margins = {(name, row): [] for name, _ in MODES for row in (0, 1)}
    for name, levels, _, thr in run_model(point, sweeps, seed, None, 0.0, zero_offsets=True):
        margin = levels - thr
        margins[(name, 0)].append(margin[:, full].ravel())
        margins[(name, 1)].append(margin[:, ~full].ravel())
    out = {}
    for key, parts in margins.items():
        out[key] = offset_for(np.concatenate(parts), pfa)
    return out


# -----------------------------------------------------------------------------
# Cell-by-cell rates
# -----------------------------------------------------------------------------
def rates_from_model(point, sweeps, seed, cnr_db):
    hits = {name: np.zeros(point.length) for name, _ in MODES}
    for name, _, hit, _ in run_model(point, sweeps, seed, edge_cell(point), cnr_db):
        hits[name] += hit.sum(axis=0)
    return {name: (h, sweeps) for name, h in hits.items()}


def rates_from_log(log_path, plan_path):
    """Rates from decision lines `<seq> <range> <hit> ...` and the case plan."""
    plan = {}
    length = 0
    with open(plan_path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            plan[int(fields[0])] = fields[1]
            length = max(length, int(fields[2]))
    hits = {name: np.zeros(length) for name, _ in MODES}
    seen = {name: set() for name, _ in MODES}
    with open(log_path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            seq, cell, hit = int(fields[0]), int(fields[1]), int(fields[2])
            if seq not in plan:
                continue
            hits[plan[seq]][cell] += hit
            seen[plan[seq]].add(seq)
    return {name: (hits[name], len(seen[name])) for name, _ in MODES}


def report(point, rates, out=sys.stdout):
    edge = edge_cell(point)
    out.write("# %s: K %d, M %d, C0 code %d, edge at cell %d\n"
              % (point.name, point.k, point.m, point.c0, edge))
    names = [name for name, _ in MODES]
    out.write("# cell  offset" + "".join("  %12s" % ("pfa_" + n.lower()) for n in names)
              + "  sweeps\n")
    for cell in range(point.length):
        row = "".join("  %12.3e" % (rates[n][0][cell] / max(rates[n][1], 1)) for n in names)
        out.write("%6d  %6d%s  %6d\n" % (cell, cell - edge, row, rates[names[0]][1]))
    for n in names:
        h, count = rates[n]
        p = h / max(count, 1)
        clear = p[point.k:edge - point.n].mean()
        clutter = p[edge + point.n:point.length - point.k].mean()
        out.write("# %-3s clear %.3e  clutter %.3e  peak %.3e at offset %d\n"
                  % (n, clear, clutter, p.max(), int(np.argmax(p)) - edge))


# -----------------------------------------------------------------------------
# Excision state at the edge cell
# -----------------------------------------------------------------------------
def trace_edge(point, sweeps, seed, cnr_db, out=sys.stdout):
    """Edge-cell hits by excision state, then the first failing sweep cell by cell.

    The levels are those of `model` with the same seed and sweep count.
    """
    edge = edge_cell(point)
    dset = detector_set(point, regs.EXC)
    rng = np.random.default_rng(seed)
    tally = {}
    failing = None
    done = 0
    while done < sweeps:
        count = min(CHUNK, sweeps - done)
        for row in group_levels(*pulses(rng, count, point, edge, cnr_db)):
            cells = [int(v) for v in row]
            trace = []
            decisions = detect_sweep(cells, dset, trace)
            disabled, _, _, counts, _, _ = trace[edge]
            key = (not disabled, counts[1])
            entry = tally.setdefault(key, [0, 0])
            entry[0] += 1
            entry[1] += decisions[edge][0]
            if decisions[edge][0] and failing is None:
                failing = (done, trace, decisions)
            done += 1

    out.write("# %s: K %d, M %d, C0 code %d, gamma_D code %d, edge at cell %d, %d sweeps\n"
              % (point.name, point.k, point.m, point.c0, point.gam[0], edge, sweeps))
    out.write("# excision  lag_kept  sweeps    hits       pfa\n")
    for (enabled, kept), (total, hits) in sorted(tally.items()):
        out.write("  %-9s %8d %7d %7d %9.3e\n" % (("off", "on")[enabled], kept, total, hits,
                                                 hits / total))
    total_hits = sum(h for _, h in tally.values())
    out.write("# all  %d hits, pfa %.3e\n" % (total_hits, total_hits / sweeps))
    if failing is None:
        return
    index, trace, decisions = failing
    out.write("# sweep %d, cell by cell\n" % index)
    out.write("# offset  excision  lead_kept  lag_kept  v_lead  v_lag    v_g    b_e"
              "      t     x0  hit\n")
    for offset in TRACE_SPAN:
        disabled, wholly, bound, counts, sums, value = trace[edge + offset]
        means = ["%6d" % mean(s, c) if c else "     -" for s, c in zip(sums, counts)]
        hit, x0, thr, _ = decisions[edge + offset]
        out.write("  %6d  %-8s  %9d  %8d  %s  %s  %5d  %5s  %5d  %5d  %3d%s\n"
                  % (offset, ("on", "off")[disabled], counts[0], counts[1], means[0], means[1],
                     value, "-" if disabled else "%5d" % bound, thr, x0, hit,
                     "  held" if wholly else ""))


# -----------------------------------------------------------------------------
# Testbench case
# -----------------------------------------------------------------------------
def write_case(point, sweeps, seed, cnr_db, outdir):
    """A testbench case of edge groups in excision mode, then in GO mode."""
    case = Case("edge_far_%s" % point.name, seed, watchdog=100000)
    rng = np.random.default_rng(seed)
    plan = []
    for name, mode in MODES:
        case.configure(**point.config(mode))
        case.sync()
        for k in range(sweeps):
            i, q = pulses(rng, 1, point, edge_cell(point), cnr_db)
            seq = len(case.model.completed)
            case.group([(i[0, s], q[0, s]) for s in range(point.m)], azim=k & 0xFFFF)
            plan.append("%d %s %d" % (seq, name, point.length))
        case.sync()
        case.model.apb_wait(len(case.model.completed) - 1)
    case.write(outdir)
    with open(os.path.join(outdir, "edge_far.txt"), "w") as f:
        f.write("# seq mode cells\n")
        for line in plan:
            f.write(line + "\n")


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("model", "calibrate", "case", "log", "trace"))
    parser.add_argument("--point", choices=sorted(PAPER_POINTS), default="k4m8")
    parser.add_argument("--sweeps", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=None)
    parser.add_argument("--cnr", type=float, default=PAPER_CNR_DB, help="clutter to noise, dB")
    parser.add_argument("--pfa", type=float, default=1e-3)
    parser.add_argument("--out", help="case folder (case) or table file")
    parser.add_argument("--log", help="decision log (log)")
    parser.add_argument("--plan", help="edge_far.txt of the case (log)")
    args = parser.parse_args()
    point = PAPER_POINTS[args.point]

    if args.action == "calibrate":
        seed = SEED_CALIBRATE if args.seed is None else args.seed
        result = calibrate(point, args.sweeps, args.pfa, seed)
        for (name, row), value in sorted(result.items()):
            print("%s %-3s %-4s offset %5d (%.4f log2)" % (point.name, name,
                                                         ("full", "edge")[row], value,
                                                         value / 1024.0))
        return 0
    if args.action == "case":
        if not args.out:
            parser.error("case needs --out")
        seed = SEED_MEASURE if args.seed is None else args.seed
        write_case(point, args.sweeps, seed, args.cnr, args.out)
        return 0
    if args.action == "trace":
        seed = SEED_MEASURE if args.seed is None else args.seed
        trace_edge(point, args.sweeps, seed, args.cnr)
        return 0
    if args.action == "log":
        if not args.log or not args.plan:
            parser.error("log needs --log and --plan")
        rates = rates_from_log(args.log, args.plan)
    else:
        seed = SEED_MEASURE if args.seed is None else args.seed
        rates = rates_from_model(point, args.sweeps, seed, args.cnr)
    if args.out:
        with open(args.out, "w") as f:
            report(point, rates, f)
    else:
        report(point, rates)
    return 0


if __name__ == "__main__":
    sys.exit(main())
