#!/usr/bin/env python3
# =============================================================================
# gen_log2_vectors.py : log2 converter test vectors and bound check
# =============================================================================

import argparse
import sys

import numpy as np

POW_W = 36
SEGMENTS = 64
BOUND = 0.002
RANDOM_PER_EXP = 8192


# -----------------------------------------------------------------------------
# Level arithmetic
# -----------------------------------------------------------------------------
def chord_points():
    i = np.arange(SEGMENTS + 1, dtype=np.float64)
    return np.floor(16384.0 * np.log2(1.0 + i / SEGMENTS) + 0.5).astype(np.int64)


def exponent(power):
    e = np.zeros_like(power)
    for bit in range(1, POW_W):
        e = np.where(power >> bit != 0, bit, e)
    return e


def level(power):
    table = chord_points()
    e = exponent(power)
    x = (power << (35 - e)) & ((1 << 35) - 1)
    s = x >> 29
    u = (x >> 19) & 1023
    f = table[s] + ((table[s + 1] - table[s]) * u + 512) // 1024
    code = 1024 * e + (f + 8) // 16
    return np.where(power == 0, 0, code)


# -----------------------------------------------------------------------------
# Vector set
# -----------------------------------------------------------------------------
def vectors(seed):
    rng = np.random.default_rng(seed)
    parts = [np.arange(1 << 16, dtype=np.int64)]

    powers = np.int64(1) << np.arange(POW_W, dtype=np.int64)
    parts += [powers - 1, powers, powers + 1]

    for e in range(6, POW_W):
        step = np.int64(1) << (e - 6)
        starts = (np.int64(1) << e) + step * np.arange(SEGMENTS, dtype=np.int64)
        parts += [starts - 1, starts, starts + 1]

    for e in range(POW_W):
        low = np.int64(1) << e
        parts.append(rng.integers(low, 2 * low, size=RANDOM_PER_EXP, dtype=np.int64))

    parts.append(np.array([(1 << POW_W) - 1], dtype=np.int64))
    power = np.concatenate(parts)
    return power[(power >= 0) & (power < (1 << POW_W))]


def main():
    parser = argparse.ArgumentParser(description="log2 converter vectors")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    power = vectors(args.seed)
    code = level(power)

    # Bound against double precision
    live = power > 0
    error = np.abs(code[live] / 1024.0 - np.log2(power[live].astype(np.float64)))
    worst = int(np.argmax(error))
    print(f"log2 vectors: {power.size}, worst error {error[worst]:.6f} log2 units "
          f"at P = {int(power[live][worst])}")
    if error[worst] > BOUND:
        print(f"log2 vectors: error bound {BOUND} exceeded", file=sys.stderr)
        return 1

    with open(args.out, "w") as out:
        for p, c in zip(power.tolist(), code.tolist()):
            out.write(f"{p:09x} {c:04x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
