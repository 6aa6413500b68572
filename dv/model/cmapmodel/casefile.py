# =============================================================================
# casefile.py : clutter map case items and testbench log
# =============================================================================
import os


class Items:
    """Lines of cmap.txt for one instance."""

    def __init__(self):
        self.lines = []

    def write(self, label, addr, data):
        self.lines.append("CW %s %03x %08x" % (label or "0", addr, data & 0xFFFFFFFF))

    def memory(self, lat_min, lat_max, ready_pct, seed):
        self.lines.append("MEM %d %d %d %d" % (lat_min, lat_max, ready_pct, seed))

    def latency(self, label, lat_min, lat_max):
        self.lines.append("LAT %s %d %d" % (label, lat_min, lat_max))

    def delay(self, kind, bin_index, nth, cycles):
        self.lines.append("DLY %s %d %d %d" % (kind, bin_index, nth, cycles))

    def cut(self, seq, beats):
        self.lines.append("TCUT %d %d" % (seq, beats))

    def read_error(self, bin_index, nth, beat=None):
        self.lines.append("RERR %d %d" % (bin_index, nth) + ("" if beat is None else " %d" % beat))

    def write_error(self, bin_index, nth, burst=None):
        self.lines.append("WERR %d %d" % (bin_index, nth) + ("" if burst is None else " %d" % burst))

    def reset(self, label, hold, beats=None, at_return=False):
        place = " return" if at_return else ("" if beats is None else " %d" % beats)
        self.lines.append("RST %s %d" % (label, hold) + place)

    def save(self, path):
        with open(path, "w") as f:
            for line in self.lines:
                f.write(line + "\n")


def read_items(path):
    items = []
    with open(path) as f:
        for line in f:
            words = line.split()
            if words and not words[0].startswith("#"):
                items.append(words)
    return items


# -----------------------------------------------------------------------------
# Log
# -----------------------------------------------------------------------------
# Each kind names its fields and how each is read: d decimal, x hex, s text.
LOG_FIELDS = {
    "T": "dddx",
    "M": "ddx",
    "G": "dddddd",
    "V": "dddd",
    "D": "ddddxx",
    "R": "xxx",
    "E": "dsdd",
    "X": "d",
    "P": "dx",
    "W": "dxxd",
    "C": "sd",
    "Z": "xx",
    "Q": "dsxdd",
}


def parse_line(line):
    """(instance, kind, fields) or None when the line is unreadable."""
    words = line.split()
    instance = 0
    if words and words[0].startswith("I") and words[0][1:].isdigit():
        instance = int(words[0][1:])
        words = words[1:]
    if not words or words[0] not in LOG_FIELDS:
        return None
    kind, spec = words[0], LOG_FIELDS[words[0]]
    if len(words) - 1 != len(spec):
        return None
    fields = []
    try:
        for text, how in zip(words[1:], spec):
            fields.append(int(text, 16) if how == "x" else int(text) if how == "d" else text)
    except ValueError:
        return None
    return instance, kind, fields


def read_log(path):
    """Parsed lines by instance and kind, and the unreadable lines."""
    log, bad = {}, []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parsed = parse_line(line)
            if parsed is None:
                bad.append((number, line.rstrip()))
                continue
            instance, kind, fields = parsed
            log.setdefault(instance, {}).setdefault(kind, []).append(fields)
    return log, bad


def case_files(folder, instance, instances):
    """Names of the detector and map files of one instance."""
    suffix = "%d" % instance if instances > 1 else ""
    names = {base: os.path.join(folder, "%s%s.txt" % (base, suffix))
             for base in ("stim", "apb", "dec_exp", "rpt_exp", "cmap", "cmap_groups")}
    names["cmap_exp"] = os.path.join(folder, "cmap_exp%s.txt" % suffix)
    return names
