#!/usr/bin/env python3
# =============================================================================
# gen_upd_vectors.py : row updates and their expected rows
# =============================================================================
"""Write row updates and the rows they must leave for the pk_cmap_upd testbench.

Each case is a header line followed by hexadecimal words:

  C n g K c reset_after gap
  1024 accumulator sums, 256 row words before, 256 row words expected

reset_after, when above 0, is the cycle after the start at which the
testbench resets the unit, and the case then expects nothing. The arithmetic
is that of the Papakura Clutter Map Interface Specification, Section 6.2.
"""

import argparse
import random

CELLS_MAX = 1024
WORDS = 256
ENTRY_MAX = 0xFFFF
COUNT_MAX = 255
GROUPS_MAX = 255


# -----------------------------------------------------------------------------
# Reference arithmetic
# -----------------------------------------------------------------------------
def scan_sample(total, groups):
    return (2 * total + groups) // (2 * groups)


def gain_shift(count, k_max):
    return min(k_max, (count + 1).bit_length() - 1)


def new_entry(old, total, groups, count, k_max):
    x = scan_sample(total, groups)
    k = gain_shift(count, k_max)
    if count == 0 or k == 0:
        return x
    return old + ((x - old + (1 << (k - 1))) >> k)


def update_row(row, sums, cells, groups, count, k_max):
    entries = [(row[i // 4] >> (16 * (i % 4))) & ENTRY_MAX for i in range(4 * WORDS)]
    for j in range(cells):
        entries[j] = new_entry(entries[j], sums[j], groups, count, k_max)
        assert 0 <= entries[j] <= ENTRY_MAX
    return [sum(entries[4 * w + i] << (16 * i) for i in range(4)) for w in range(WORDS)]


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def random_entry(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return ENTRY_MAX
    return rng.randrange(ENTRY_MAX + 1)


def random_sum(rng, groups):
    # Sums at the ends of their range, on a rounding half and at random
    top = groups * ENTRY_MAX
    pick = rng.random()
    if pick < 0.08:
        return 0
    if pick < 0.16:
        return top
    if pick < 0.35 and groups % 2 == 0:
        return groups * rng.randrange(ENTRY_MAX) + groups // 2
    if pick < 0.45:
        return groups * rng.randrange(ENTRY_MAX + 1) + rng.choice((0, groups - 1))
    return rng.randrange(top + 1)


def pick_cells(rng):
    return rng.choice((1, 2, 3, 4, 5, 7, 8, 16, 17, 63, 64, 65, 1021, 1023, 1024,
                       rng.randrange(1, CELLS_MAX + 1), rng.randrange(1, CELLS_MAX + 1)))


def pick_groups(rng):
    return rng.choice((1, 2, 3, 254, 255, rng.randrange(1, GROUPS_MAX + 1)))


def pick_count(rng):
    return rng.choice((0, 0, 1, 2, 3, 6, 7, 14, 15, 126, 127, 254, 255, rng.randrange(256)))


def make_case(rng, reset):
    cells = pick_cells(rng)
    groups = pick_groups(rng)
    k_max = rng.randrange(8)
    count = pick_count(rng)
    row = [sum(random_entry(rng) << (16 * i) for i in range(4)) for _ in range(WORDS)]
    # Sums past n are not part of the visit and must be left alone.
    sums = [random_sum(rng, groups) for _ in range(cells)]
    sums += [rng.randrange(1, 1 << 24) for _ in range(CELLS_MAX - cells)]
    expected = update_row(row, sums, cells, groups, count, k_max)
    reset_after = rng.randrange(2, 8 * ((cells + 3) // 4) + 10) if reset else 0
    gap = rng.choice((0, 0, 1, 2, rng.randrange(50)))
    return (cells, groups, k_max, count, reset_after, gap), sums, row, expected


def write_words(out, words, digits):
    for start in range(0, len(words), 8):
        out.write(" ".join(f"{word:0{digits}x}" for word in words[start:start + 8]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=60)
    parser.add_argument("--resets", type=int, default=4, help="cases cut by a reset")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(f"cmap-upd-{args.seed}")
    cut = set(rng.sample(range(1, args.cases - 1), args.resets)) if args.resets else set()
    with open(args.out, "w") as out:
        for index in range(args.cases):
            header, sums, row, expected = make_case(rng, index in cut)
            out.write("C " + " ".join(str(value) for value in header) + "\n")
            write_words(out, sums, 6)
            write_words(out, row, 16)
            write_words(out, expected, 16)
        out.write("E\n")


if __name__ == "__main__":
    main()
