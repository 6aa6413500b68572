# =============================================================================
# arith.py : map geometry and update arithmetic
# =============================================================================
import numpy as np

LEVEL_MAX = 0xFFFF
VISIT_MAX = 255
COUNT_MAX = 255
CELLS_MAX = 1024
ROW_BYTES = 2048
WORD_ENTRIES = 4
SUM_W = 24


# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
def map_cells(length, rs):
    return (length + (1 << rs) - 1) >> rs


def row_words(cells):
    return (cells + WORD_ENTRIES - 1) // WORD_ENTRIES


def bin_of(azim, ab):
    return (azim & 0xFFFF) >> (16 - ab)


def row_address(base, bin_index):
    return base + ROW_BYTES * bin_index


def cell_maxima(levels, rs):
    """Largest level of each map cell of one group."""
    levels = np.asarray(levels, dtype=np.int64)
    cells = map_cells(len(levels), rs)
    padded = np.zeros(cells << rs, dtype=np.int64)
    padded[:len(levels)] = levels
    return padded.reshape(cells, 1 << rs).max(axis=1)


# -----------------------------------------------------------------------------
# Update
# -----------------------------------------------------------------------------
def scan_sample(total, groups):
    """S / g rounded half up; works on integers and integer arrays."""
    return (2 * total + groups) // (2 * groups)


def gain_shift(k_reg, count):
    if count == 0:
        return 0
    return min(k_reg, (count + 1).bit_length() - 1)


def update_entry(old, sample, shift):
    """New entry from the old one and the scan sample, arrays allowed."""
    if shift == 0:
        return sample
    return old + ((sample - old + (1 << (shift - 1))) >> shift)


def new_count(count, read_error):
    return 1 if read_error else min(count + 1, COUNT_MAX)


def update_row(old_row, sums, groups, k_reg, count, cells):
    """Entries of the row written by an update, padding included.

    count is the count the update works from (0 for an unread row or after
    a read error). old_row holds at least row_words(cells) * 4 entries when
    count is above 0.
    """
    width = row_words(cells) * WORD_ENTRIES
    sample = scan_sample(np.asarray(sums[:cells], dtype=np.int64), groups)
    row = np.zeros(width, dtype=np.int64)
    if count == 0:
        row[:cells] = sample
    else:
        old = np.asarray(old_row[:width], dtype=np.int64)
        row[:] = old
        row[:cells] = update_entry(old[:cells], sample, gain_shift(k_reg, count))
    return row


def threshold(entry, offset):
    return np.minimum(np.asarray(entry, dtype=np.int64) + offset, LEVEL_MAX)


# -----------------------------------------------------------------------------
# Memory words
# -----------------------------------------------------------------------------
def pack_words(row):
    row = [int(v) for v in row]
    return [row[i] | (row[i + 1] << 16) | (row[i + 2] << 32) | (row[i + 3] << 48)
            for i in range(0, len(row), WORD_ENTRIES)]


def unpack_words(words):
    return [(w >> (16 * i)) & 0xFFFF for w in words for i in range(WORD_ENTRIES)]
