#!/usr/bin/env python3
# =============================================================================
# run_stats.py : false-alarm and false-censoring acceptance runs
# =============================================================================
import argparse
import json
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import mc_constants as mc  # noqa: E402
from pkmodel import arith, detector, regs  # noqa: E402

CONST_DIR = os.path.join(ROOT, "dv", "tests", "cases", "constants")

SWEEP_LEN = 1024
SWEEPS = 204
MIN_FULL_CELLS = 200_000
SEED_ACCEPT = 2

PFA_BAND = (0.7e-3, 1.4e-3)
PFC_BAND = (0.6e-2, 1.6e-2)
OS_SIGMAS = 3.0


# -----------------------------------------------------------------------------
# Points
# -----------------------------------------------------------------------------
def points():
    """Every acceptance point in a fixed order; the index gives its seed."""
    out = []
    for n_full, p in mc.POINTS:
        for name in mc.CENSOR_CLUTTER:
            for mode in (regs.ACOSD, regs.ACCAD):
                for direction in (regs.FORWARD, regs.BACKWARD):
                    tag = "%s_%s" % (mc.MODE_TAG[mode], mc.DIR_TAG[direction])
                    out.append({"name": "%s_n%dp%d_%s" % (tag, n_full, p, name),
                                "file": mc.file_name(n_full, p, tag, name),
                                "n": n_full, "p": p, "clutter": name, "mode": mode})
    for n_full, p in mc.POINTS:
        out.append({"name": "os_n%dp%d_gauss" % (n_full, p),
                    "file": mc.file_name(n_full, p, "os", "gauss"),
                    "n": n_full, "p": p, "clutter": "gauss", "mode": regs.OS})
    for index, point in enumerate(out):
        point["seed"] = index
    return out


def point_by_name(name):
    for point in points():
        if point["name"] == name:
            return point
    raise SystemExit("unknown point %s" % name)


def shadow_of(point, const_dir):
    return mc.read_load_file(os.path.join(const_dir, point["file"]))


def sweeps_of(point, count=SWEEPS):
    """I/Q of the sweeps of a point, from its own fixed seed."""
    seq = np.random.SeedSequence(SEED_ACCEPT, spawn_key=(point["seed"],))
    rng = np.random.default_rng(seq)
    for _ in range(count):
        yield mc.iq_samples(rng, SWEEP_LEN, point["clutter"])


# -----------------------------------------------------------------------------
# Model decisions
# -----------------------------------------------------------------------------
def model_log(point, const_dir, path):
    """Decision log of the bit-exact model, in the expected-decision format."""
    dset = detector.DetectorSet(shadow_of(point, const_dir))
    with open(path, "w") as f:
        f.write("# model decisions of %s\n" % point["name"])
        for seq, (i, q) in enumerate(sweeps_of(point)):
            cells = arith.levels(i * i + q * q).tolist()
            last = len(cells) - 1
            for r, (hit, level, thr, depth) in enumerate(detector.detect_sweep(cells, dset)):
                f.write("%d %d %d %04x %04x %d %d %d\n" % (
                    seq, r, hit, level, thr, depth, int(r == 0), int(r == last)))


# -----------------------------------------------------------------------------
# Test-case folder for the testbench
# -----------------------------------------------------------------------------
def write_case(point, const_dir, outdir, count=SWEEPS):
    from pkmodel.case import Case

    shadow = shadow_of(point, const_dir)
    cfg = regs.cfg_fields(shadow[regs.DET_CFG])
    case = Case("stats_" + point["name"], point["seed"], watchdog=200000)
    written = {a: v for a, v in shadow.items()
               if a not in (regs.DET_CFG, regs.INTEG) and v}
    scalars = {a: v for a, v in written.items() if a in regs.SCALARS}
    tables = {a: v for a, v in written.items() if a in regs.TABLES}
    case.configure(mode=cfg["mode"], direction=cfg["dir"], g=cfg["g"], n=cfg["n"],
                   p=cfg["p"], kos=cfg["kos"], m=1, scalars=scalars, tables=tables,
                   length=SWEEP_LEN)
    case.sync()
    for seq, (i, q) in enumerate(sweeps_of(point, count)):
        case.group([(i, q)], azim=seq & 0xFFFF)
    case.write(outdir)


# -----------------------------------------------------------------------------
# Analysis of a decision log
# -----------------------------------------------------------------------------
def read_log(path):
    rows = []
    with open(path) as f:
        for line in f:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split()
            rows.append((int(fields[0]), int(fields[1]), int(fields[2]), int(fields[5])))
    return np.array(rows, dtype=np.int64).reshape(-1, 4)


def rate(count, cells):
    return count / cells if cells else float("nan")


def analyze(point, const_dir, log_path, source):
    shadow = shadow_of(point, const_dir)
    cfg = regs.cfg_fields(shadow[regs.DET_CFG])
    n, g = cfg["n"], cfg["g"]
    reach = g + n // 2
    log = read_log(log_path)
    seq, rng_, hit, depth = log.T
    length = np.zeros(int(seq.max()) + 1 if len(seq) else 0, dtype=np.int64)
    np.maximum.at(length, seq, rng_ + 1)
    full = (rng_ >= reach) & (rng_ <= length[seq] - 1 - reach)
    result = {"point": point["name"], "source": source, "log": log_path,
              "sweeps": int(len(length)), "cells": int(len(seq))}
    for label, mask, size in (("full", full, n), ("edge", ~full, n // 2)):
        cells = int(mask.sum())
        hits = int(hit[mask].sum())
        censored = int((depth[mask] < size).sum())
        result[label] = {"cells": cells, "hits": hits, "pfa": rate(hits, cells),
                         "censored": censored, "pfc": rate(censored, cells)}
    failures = []
    f = result["full"]
    if f["cells"] < MIN_FULL_CELLS:
        failures.append("only %d full-row cells" % f["cells"])
    if point["mode"] == regs.OS:
        offset = shadow[regs.OFF_OS_FULL]
        closed = mc.os_closed_form(n, cfg["kos"], offset)
        stderr = math.sqrt(closed * (1.0 - closed) / max(f["cells"], 1))
        result["os"] = {"offset": offset, "kos": cfg["kos"], "closed": closed,
                        "stderr": stderr, "z": (f["pfa"] - closed) / stderr}
        if not abs(f["pfa"] - closed) <= OS_SIGMAS * stderr:
            failures.append("Pfa %.3e is %.1f standard errors from %.3e" % (
                f["pfa"], result["os"]["z"], closed))
    else:
        if not PFA_BAND[0] <= f["pfa"] <= PFA_BAND[1]:
            failures.append("Pfa %.3e outside %.1e .. %.1e" % ((f["pfa"],) + PFA_BAND))
        if not PFC_BAND[0] <= f["pfc"] <= PFC_BAND[1]:
            failures.append("false censoring %.3e outside %.1e .. %.1e" % (
                (f["pfc"],) + PFC_BAND))
    result["failures"] = failures
    result["pass"] = not failures
    return result


def rtl_result(point, const_dir, folder):
    """Analyse a testbench run: its decision log, or the expected decisions it matched.

    Every decision the testbench sees is compared field by field with
    dec_exp.txt, so a run that passes with every decision seen carries
    exactly the expected decision stream.
    """
    declog = os.path.join(folder, "dec.txt")
    expected = os.path.join(folder, "case", "dec_exp.txt")
    verdict = ""
    with open(os.path.join(folder, "sim.log"), errors="replace") as f:
        for line in f:
            if line.startswith("TB "):
                verdict = line.strip()
    if os.path.exists(declog) and os.path.getsize(declog):
        result = analyze(point, const_dir, declog, "rtl, decision log")
    else:
        with open(expected) as f:
            count = sum(1 for line in f if line.strip() and not line.startswith("#"))
        matched = verdict.startswith("TB PASS") and \
            " decisions=%d/%d " % (count, count) in verdict + " "
        result = analyze(point, const_dir, expected, "rtl, matched expected decisions")
        if not matched:
            result["failures"].insert(0, "testbench run failed: %s" % (verdict or "no verdict"))
            result["pass"] = False
    result["testbench"] = verdict
    return result


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report(outdir, source):
    lines = ["%-28s %8s %5s %9s %9s  %6s %4s %9s %9s  %s" % (
        "point", "full", "hits", "Pfa", "Pfc", "edge", "hits", "Pfa", "Pfc", "verdict")]
    failed = 0
    for point in points():
        path = os.path.join(outdir, point["name"], "result.json")
        if not os.path.exists(path):
            lines.append("%-28s not run" % point["name"])
            failed += 1
            continue
        with open(path) as f:
            r = json.load(f)
        full, edge = r["full"], r["edge"]
        verdict = "pass" if r["pass"] else "FAIL " + "; ".join(r["failures"])
        if "os" in r:
            verdict += " (closed form %.3e, z %+.2f)" % (r["os"]["closed"], r["os"]["z"])
        if r["source"] != "model":
            verdict += " [%s]" % r["source"]
        failed += not r["pass"]
        lines.append("%-28s %8d %5d %9.3e %9.3e  %6d %4d %9.3e %9.3e  %s" % (
            point["name"], full["cells"], full["hits"], full["pfa"], full["pfc"],
            edge["cells"], edge["hits"], edge["pfa"], edge["pfc"], verdict))
    lines.append("%s: %d of %d points fail" % (source, failed, len(points())))
    text = "\n".join(lines)
    with open(os.path.join(outdir, "report.txt"), "w") as f:
        f.write(text + "\n")
    print(text)
    return 1 if failed else 0


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def model_point(job):
    name, const_dir, outdir = job
    point = point_by_name(name)
    folder = os.path.join(outdir, name)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "dec.txt")
    model_log(point, const_dir, log)
    result = analyze(point, const_dir, log, "model")
    with open(os.path.join(folder, "result.json"), "w") as f:
        json.dump(result, f, indent=1)
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("points", "model", "case", "analyze", "rtl",
                                            "report"))
    parser.add_argument("args", nargs="*")
    parser.add_argument("--constants", default=CONST_DIR)
    parser.add_argument("--out", default="build/stats/model")
    parser.add_argument("--source", default="model")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--sweeps", type=int, default=SWEEPS,
                        help="sweeps in a case folder (short smoke runs)")
    a = parser.parse_args()

    if a.command == "points":
        print(" ".join(p["name"] for p in points()))
        return 0
    if a.command == "model":
        names = a.args or [p["name"] for p in points()]
        with Pool(a.jobs) as pool:
            for name in pool.imap_unordered(model_point, [(n, a.constants, a.out) for n in names]):
                print("model run done:", name)
        return report(a.out, "model")
    if a.command == "case":
        name, outdir = a.args
        write_case(point_by_name(name), a.constants, outdir, a.sweeps)
        return 0
    if a.command == "analyze":
        name, log = a.args
        result = analyze(point_by_name(name), a.constants, log, a.source)
        folder = os.path.join(a.out, name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "result.json"), "w") as f:
            json.dump(result, f, indent=1)
        print(name, "pass" if result["pass"] else "FAIL " + "; ".join(result["failures"]))
        return 0
    if a.command == "rtl":
        name, = a.args
        folder = os.path.join(a.out, name)
        result = rtl_result(point_by_name(name), a.constants, folder)
        with open(os.path.join(folder, "result.json"), "w") as f:
            json.dump(result, f, indent=1)
        print(name, "pass" if result["pass"] else "FAIL " + "; ".join(result["failures"]))
        return 0
    return report(a.out, a.source)


if __name__ == "__main__":
    sys.exit(main())
