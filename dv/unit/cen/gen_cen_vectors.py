#!/usr/bin/env python3
# =============================================================================
# gen_cen_vectors.py : censoring stimulus and expected depths
# =============================================================================
"""Write walk beats and expected censoring results for the pk_cen testbench.

Every record is one line of hexadecimal fields after a one-letter tag.

  C mode dir p full[1..WIN_MAX-1] edge[1..K_MAX-1]   configuration of a sweep
  S gap n lead lag t1 t2 check depth xd s1d s2d      one walk, then 8 B lines
  B lane_valid rank[0..3] level[0..3] s1[0..3] s2[0..3]
  R beats cycles                                     reset after a cut walk
  E                                                  end of file
"""

import argparse

import numpy as np

LANES = 4
BEATS = 8
LEVEL_MAX = 36864  # largest level the converter produces
MODE_CA = 0
MODE_OS = 3
MODE_ACOSD = 4
MODE_ACCAD = 5
SIZES = (8, 10, 24, 36, 48)
BOUNDARY_COEF = 25 * 4096


# -----------------------------------------------------------------------------
# Reference arithmetic
# -----------------------------------------------------------------------------
def prefix_sums(levels):
    """S1(j) and S2(j) for j = 0 .. n as Python integers."""
    s1 = [0]
    s2 = [0]
    for x in levels:
        s1.append(s1[-1] + int(x))
        s2.append(s2[-1] + int(x) * int(x))
    return s1, s2


def censor_test(mode, k, j, x, s1, s2, entry):
    """t_k against the j lowest levels, with 1-based X, S1, S2 lists."""
    if mode == MODE_ACOSD:
        return x[k + 1] > x[j] + (entry & 0xFFFF)
    diff = j * x[k + 1] - s1[j]
    if diff <= 0:
        return False
    return diff * diff * 4096 > entry * (j * s2[j] - s1[j] * s1[j])


def censor_depth(mode, backward, start, n, x, s1, s2, row):
    tests = {}
    for k in range(start, n):
        j = start if backward else k
        tests[k] = censor_test(mode, k, j, x, s1, s2, row[k - 1])
    if backward:
        clear = [k for k in tests if not tests[k]]
        return max(clear) + 1 if clear else start
    hits = [k for k in tests if tests[k]]
    return min(hits) if hits else n


# -----------------------------------------------------------------------------
# Windows
# -----------------------------------------------------------------------------
def boundary_window(rng, n, start):
    """Lowest k0 levels split evenly between a and a + 2*delta, then a + 6*delta.

    In forward censoring with c_k = 25 * 4096 the ACCAD test at k0 lands
    exactly on equality, while every test below k0 stays clear.
    """
    k0 = int(rng.choice([k for k in range(start, n) if k % 2 == 0]))
    delta = int(rng.integers(1, 500))
    base = int(rng.integers(0, LEVEL_MAX - 6 * delta + 1))
    levels = np.full(n, base + 6 * delta)
    levels[: k0 // 2] = base
    levels[k0 // 2 : k0] = base + 2 * delta
    return np.sort(levels.astype(np.int64))


def make_window(rng, n):
    mean = int(rng.integers(2000, 32000))
    sigma = float(rng.uniform(20.0, 1800.0))
    kind = rng.choice(
        ["homogeneous", "interferers", "equal", "ties", "edge", "uniform", "floor", "steps"],
        p=[0.25, 0.25, 0.08, 0.1, 0.12, 0.08, 0.04, 0.08],
    )
    if kind == "equal":
        levels = np.full(n, mean)
    elif kind == "ties":
        pool = mean + np.round(rng.normal(0.0, sigma, size=3))
        levels = rng.choice(pool, size=n)
    elif kind == "uniform":
        levels = rng.integers(0, LEVEL_MAX + 1, size=n)
    elif kind == "floor":
        levels = np.round(rng.normal(mean, sigma, size=n))
        levels[rng.random(n) < 0.3] = 0
    elif kind == "steps":
        levels = mean + 64 * rng.integers(0, 6, size=n)
    else:
        levels = np.round(rng.normal(mean, sigma, size=n))
        if kind == "interferers":
            count = int(rng.integers(1, min(10, n // 2) + 1))
            levels[:count] = mean + np.round(sigma * rng.uniform(2.0, 25.0, size=count))
        elif kind == "edge":
            count = int(rng.integers(1, n))
            levels[:count] += int(rng.integers(500, 8000))
    return np.sort(np.clip(levels, 0, LEVEL_MAX).astype(np.int64))


def make_table(rng, mode, size):
    style = rng.choice(["typical", "random", "zero", "full", "mixed"], p=[0.5, 0.2, 0.08, 0.07, 0.15])
    if mode == MODE_ACCAD and rng.random() < 0.2:
        return [BOUNDARY_COEF] * size, True
    if mode == MODE_ACOSD:
        typical = rng.integers(0, 3000, size=size)
        upper = rng.integers(0, 16, size=size) << 16
        full = np.full(size, 0xFFFF)
    else:
        typical = np.round(4096.0 * rng.uniform(0.3, 7.0, size=size) ** 2)
        upper = np.zeros(size, dtype=np.int64)
        full = np.full(size, 0xFFFFF)
    table = {
        "typical": typical,
        "random": rng.integers(0, 1 << 20, size=size),
        "zero": np.zeros(size),
        "full": full,
        "mixed": np.where(rng.random(size) < 0.3, rng.choice([0, int(full[0])], size=size), typical),
    }[style]
    table = table.astype(np.int64)
    if style in ("typical", "mixed", "zero"):
        table = table | upper
    return [int(v) for v in table], False


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
def hexs(values):
    return " ".join(format(int(v), "x") for v in values)


def walk_lines(rng, n, x, s1, s2, junk_below):
    lines = []
    for beat in range(BEATS):
        valid = 0
        rank = []
        level = []
        sum1 = []
        sum2 = []
        for lane in range(LANES):
            j = n - 3 * beat - lane
            if j >= 1 and j >= junk_below:
                valid |= 1 << lane
                rank.append(j)
                level.append(x[j])
                sum1.append(s1[j])
                sum2.append(s2[j])
            else:
                if j >= 1:
                    valid |= 1 << lane
                rank.append(j & 0x3F)
                level.append(int(rng.integers(0, 1 << 16)))
                sum1.append(int(rng.integers(0, 1 << 21)))
                sum2.append(int(rng.integers(0, 1 << 36)))
        lines.append("B " + hexs([valid] + rank + level + sum1 + sum2))
    return lines


def slot_lines(rng, slot, levels, row, check, gap, junk_below):
    """One walk record; slot is (mode, backward, start, n, lead, lag)."""
    mode, backward, start, n, lead, lag = slot
    x = [0] + [int(v) for v in levels]
    s1, s2 = prefix_sums(levels)
    depth = censor_depth(mode, backward, start, n, x, s1, s2, row)
    lines = ["S " + hexs([gap, n, lead, lag, s1[n], s2[n], check, depth, x[depth], s1[depth], s2[depth]])]
    lines.extend(walk_lines(rng, n, x, s1, s2, junk_below))
    return lines, depth


# -----------------------------------------------------------------------------
# Strong interferers at the top of the window
# -----------------------------------------------------------------------------
# Interferers of similar strength, about 35 dB (11,900 codes) above clutter
# of lognormal sigma 0.355 (524 codes), fill the top of N = 36, p = 24 windows
# and of their edge rows, in both directions and both detectors.
INTERFERER_N = 36
INTERFERER_P = 24
INTERFERER_RISE = 11900
INTERFERER_SPREAD = 400
CLUTTER_SIGMA = 524.0


def interferer_table(rng, mode, size):
    if mode == MODE_ACOSD:
        table = rng.integers(1400, 2200, size=size)
    else:
        table = np.round(4096.0 * rng.uniform(3.5, 5.0, size=size) ** 2)
    return [int(v) for v in table]


def interferer_window(rng, n, count):
    mean = int(rng.integers(6000, 22000))
    levels = np.round(rng.normal(mean, CLUTTER_SIGMA, size=n))
    rise = mean + INTERFERER_RISE
    levels[:count] = rise + rng.integers(-INTERFERER_SPREAD, INTERFERER_SPREAD + 1, size=count)
    return np.sort(np.clip(levels, 0, LEVEL_MAX).astype(np.int64))


def interferer_set(rng, win_max, counts):
    k_max = win_max // 2
    half = INTERFERER_N // 2
    out = []
    for mode in (MODE_ACOSD, MODE_ACCAD):
        for backward in (1, 0):
            full_row = interferer_table(rng, mode, win_max - 1)
            edge_row = interferer_table(rng, mode, k_max - 1)
            out.append("C " + hexs([mode, backward, INTERFERER_P] + full_row + edge_row))
            for slot in range(48):
                edge = slot % 4 == 3
                if edge:
                    n = half
                    start = (INTERFERER_P + 1) // 2
                    lead, lag = (1, 0) if slot % 8 == 3 else (0, 1)
                    count = int(rng.integers(2, 5))
                    row = edge_row
                else:
                    n = INTERFERER_N
                    start = INTERFERER_P
                    lead, lag = 1, 1
                    count = 6 if slot % 3 else int(rng.choice([2, 4]))
                    row = full_row
                levels = interferer_window(rng, n, count)
                gap = 0 if rng.random() < 0.8 else int(rng.integers(1, 20))
                slot_fields = (mode, backward, start, n, lead, lag)
                lines, depth = slot_lines(rng, slot_fields, levels, row, 1, gap, 0)
                out.extend(lines)
                counts["slots"] += 1
                counts["checked"] += 1
                counts["interferers_censored"] += int(depth <= n - count)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--win-max", type=int, default=48)
    parser.add_argument("--sweeps", type=int, default=120)
    parser.add_argument("--set", choices=["random", "interferers"], default="random")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    win_max = args.win_max
    k_max = win_max // 2
    sizes = [size for size in SIZES if size <= win_max]

    out = []
    counts = {"slots": 0, "checked": 0, "forward_n": 0, "backward_pe": 0, "boundary": 0, "unsorted": 0}
    if args.set == "interferers":
        if win_max < INTERFERER_N:
            parser.error(f"the interferer set needs --win-max {INTERFERER_N} or more")
        counts = {"slots": 0, "checked": 0, "interferers_censored": 0}
        out.extend(interferer_set(rng, win_max, counts))
    sweeps = args.sweeps if args.set == "random" else 0

    for sweep in range(sweeps):
        size = sizes[sweep % len(sizes)]
        half = size // 2
        p = int(rng.integers(half, size - 3))
        if sweep % 17 == 16:
            mode = int(rng.choice([MODE_CA, MODE_OS]))
        else:
            mode = MODE_ACOSD if sweep % 2 == 0 else MODE_ACCAD
        backward = int((sweep // 2) % 2)
        full_row, boundary = make_table(rng, mode, win_max - 1)
        edge_row, _ = make_table(rng, mode, k_max - 1)
        if boundary:
            edge_row = [BOUNDARY_COEF] * (k_max - 1)
        out.append("C " + hexs([mode, backward, p] + full_row + edge_row))

        if sweep % 29 == 7:
            out.append("R " + hexs([int(rng.integers(0, BEATS)), int(rng.integers(1, 5))]))

        for _ in range(int(rng.integers(20, 60))):
            use = rng.choice(["both", "lead", "lag"], p=[0.7, 0.15, 0.15])
            lead = int(use != "lag")
            lag = int(use != "lead")
            edge = not (lead and lag)
            n = half if edge else size
            start = (p + 1) // 2 if edge else p
            row = edge_row if edge else full_row
            if boundary and rng.random() < 0.5:
                levels = boundary_window(rng, n, start)
                counts["boundary"] += 1
            else:
                levels = make_window(rng, n)
            # A few walks out of rank order give D < 0, which sorted walks never do.
            if rng.random() < 0.03:
                levels = rng.permutation(levels)
                counts["unsorted"] += 1
            check = int(mode in (MODE_ACOSD, MODE_ACCAD))
            gap = 0 if rng.random() < 0.8 else int(rng.integers(1, 20))
            junk_below = start if rng.random() < 0.3 else 0
            slot_fields = (mode, backward, start, n, lead, lag)
            lines, depth = slot_lines(rng, slot_fields, levels, row, check, gap, junk_below)
            out.extend(lines)
            counts["slots"] += 1
            counts["checked"] += check
            counts["forward_n"] += int(check and not backward and depth == n)
            counts["backward_pe"] += int(check and backward and depth == start)

    out.append("E")
    with open(args.out, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("gen_cen_vectors: " + ", ".join(f"{key} {value}" for key, value in counts.items()))


if __name__ == "__main__":
    main()
