#!/usr/bin/env python3
# =============================================================================
# cmap_check.py : chained clutter map run against the model
# =============================================================================
import argparse
import difflib
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))

from cmapmodel import detector as det          # noqa: E402
from cmapmodel.casefile import case_files, read_items, read_log   # noqa: E402
from cmapmodel.model import RESET_ASSERT, CmapModel, Group   # noqa: E402

RETURN_LATENCY = 6
FAIL_LIMIT = 40
RECORD_LIMIT = 12

# events of one cycle are replayed in this order
ORDER_RESET, ORDER_GROUP, ORDER_WRITE, ORDER_VISIT, ORDER_ERROR = range(5)


class Check:
    def __init__(self, name):
        self.name = name
        self.failures = []

    def fail(self, text):
        self.failures.append(text)


def read_table(path, convert):
    rows = []
    with open(path) as f:
        for line in f:
            if line.strip() and not line.startswith("#"):
                rows.append(convert(line.split()))
    return rows


def params(folder):
    values = {}
    with open(os.path.join(folder, "params.txt")) as f:
        for line in f:
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                values[words[0]] = int(words[1])
    return values


# -----------------------------------------------------------------------------
# Expected detector data
# -----------------------------------------------------------------------------
def expected_cells(files):
    cells = {}
    for seq, r, _hit, level, cfar, depth, _first, _last in read_table(
            files["dec_exp"], lambda w: [int(w[0]), int(w[1]), int(w[2]), int(w[3], 16),
                                         int(w[4], 16), int(w[5]), int(w[6]), int(w[7])]):
        cells[(seq, r)] = (level, cfar, depth)
    summaries, modes = {}, {}
    for words in read_table(files["rpt_exp"], list):
        if words[0] == "D":
            modes[int(words[1])] = int(words[3])
        if words[0] == "U":
            summaries[int(words[1])] = (int(words[2], 16), int(words[4]), int(words[5]),
                                        int(words[6], 16))
    groups = {}
    for w in read_table(files["cmap_groups"], list):
        groups[int(w[0])] = {"length": int(w[1]), "m": int(w[2]), "azim": int(w[3], 16),
                             "short": int(w[4]), "lost": int(w[5]), "mode": int(w[6]),
                             "det_mode": modes.get(int(w[0]), 0)}
    return cells, summaries, groups


# -----------------------------------------------------------------------------
# One instance
# -----------------------------------------------------------------------------
def check_instance(check, index, files, log):
    tag = "instance %d: " % index
    cells, summaries, infos = expected_cells(files)
    model = CmapModel("instance %d" % index)
    model.traffic([tuple(fields) for fields in log.get("Q", [])])

    # groups from the tap beats
    groups, order = {}, []
    for cycle, seq, r, level in log.get("T", []):
        info = infos.get(seq)
        if info is None:
            check.fail(tag + "tap beat of unknown group %d at %d" % (seq, cycle))
            continue
        if r == 0:
            if seq in groups:
                check.fail(tag + "group %d tapped twice" % seq)
            g = Group(seq, cycle, info["length"], info["m"], info["azim"], info["short"],
                      info["lost"])
            groups[seq] = g
            order.append(g)
        g = groups.get(seq)
        if g is None or r != len(g.levels):
            check.fail(tag + "tap beat %d of group %d out of order at %d" % (r, seq, cycle))
            continue
        expected = cells.get((seq, r))
        if expected is None or expected[0] != level:
            check.fail(tag + "tap level of group %d cell %d is %04x, expected %s"
                       % (seq, r, level, "none" if expected is None else "%04x" % expected[0]))
        g.levels.append(level)
        if r == g.length - 1:
            g.last = cycle
    for seq in infos:
        if seq not in groups:
            check.fail(tag + "group %d never tapped" % seq)

    for cycle, seq, bin_index, mapped, valid, accumulated in log.get("G", []):
        g = groups.get(seq)
        if g is None:
            check.fail(tag + "probe of untapped group %d" % seq)
        elif g.probe is not None:
            check.fail(tag + "group %d probed twice" % seq)
        elif not g.first <= cycle < g.first + 8:
            check.fail(tag + "group %d probed at %d, its first beat at %d" % (seq, cycle, g.first))
            g.probe = (cycle, bin_index, mapped, valid, accumulated)
        else:
            g.probe = (cycle, bin_index, mapped, valid, accumulated)

    # replay in cycle order
    holds = [int(words[2]) for words in read_items(files["cmap"]) if words[0] == "RST"]
    events = []
    for number, (cycle,) in enumerate(log.get("X", [])):
        hold = holds[number] if number < len(holds) else None
        if hold is None:
            check.fail(tag + "reset at %d not asked for by the case" % cycle)
            hold = 0
        events.append((cycle + RESET_ASSERT, ORDER_RESET, "X", (cycle, hold)))
    for g in order:
        events.append((g.first, ORDER_GROUP, "G", g))
    for cycle, addr, data, err in log.get("W", []):
        events.append((cycle, ORDER_WRITE, "W", (cycle, addr, data, err)))
    for cycle, bin_index, count, read_error in log.get("V", []):
        events.append((cycle, ORDER_VISIT, "V", (cycle, bin_index, count, read_error)))
    for cycle, direction, bin_index, resp in log.get("E", []):
        events.append((cycle, ORDER_ERROR, "E", (cycle, direction, bin_index, resp)))
    if len(log.get("X", [])) != len(holds):
        check.fail(tag + "%d resets seen, the case asks for %d" % (len(log.get("X", [])), len(holds)))
    events.sort(key=lambda e: (e[0], e[1]))

    for _cycle, _order, kind, item in events:
        if kind == "X":
            model.reset(*item)
        elif kind == "G":
            model.group(item)
        elif kind == "W":
            cycle, addr, data, err = item
            expected = model.write(cycle, addr, data)
            if expected != err:
                check.fail(tag + "write of %08x to %03x at %d: pslverr %d, expected %d"
                           % (data, addr, cycle, err, expected))
        elif kind == "V":
            model.visit_probe(*item)
        else:
            cycle, direction, bin_index, resp = item
            if resp == 0:
                check.fail(tag + "error line at %d with an OKAY response" % cycle)
            elif direction == "R":
                model.read_error(cycle, bin_index)
            elif direction == "W":
                model.write_error(cycle, bin_index)
            else:
                check.fail(tag + "error line at %d of direction %s" % (cycle, direction))
    for text in model.finish():
        check.fail(text)

    returns = Returns(groups, log)
    check_returns(check, tag, returns, log)
    check_decisions(check, tag, returns, cells, summaries, infos, log, trigger_times(log))
    check_counters(check, tag, model, log)
    check_expected(check, tag, groups, files)
    return model


class Returns:
    """Expected return of every tap beat.

    A reset of pk_cmap cuts the group that is open, so its returns from the
    cycle in which the block enters reset on are invalid even though the
    group was mapped. A beat that the testbench kept from pk_cmap has no
    return.
    """

    def __init__(self, groups, log):
        self.groups = groups
        self.taps = {(seq, r): cycle for cycle, seq, r, _level in log.get("T", [])}
        self.resets = [cycle for (cycle,) in log.get("X", [])]

    def expected(self, seq, r):
        g = self.groups.get(seq)
        if g is None or not g.valid:
            return 0, 0
        tap = self.taps.get((seq, r))
        if tap is None:
            return 0, 0
        if any(g.first <= x + RESET_ASSERT <= tap + RETURN_LATENCY for x in self.resets):
            return 0, 0
        return 1, int(g.thresholds[r])


def check_returns(check, tag, expected_returns, log):
    returns = {}
    for cycle, valid, threshold in log.get("M", []):
        returns[cycle] = (valid, threshold)
    answered = set()
    for cycle, seq, r, _level in log.get("T", []):
        at = cycle + RETURN_LATENCY
        answered.add(at)
        got = returns.get(at)
        expected = expected_returns.expected(seq, r)
        if got is None:
            check.fail(tag + "no return line at %d for group %d cell %d" % (at, seq, r))
        elif got != expected:
            check.fail(tag + "return of group %d cell %d at %d is %d %04x, expected %d %04x"
                       % (seq, r, at, got[0], got[1], expected[0], expected[1]))
    for cycle, (valid, _threshold) in returns.items():
        if valid and cycle not in answered:
            check.fail(tag + "map_valid at %d answers no tap beat" % cycle)


def trigger_times(log):
    """Time-base value latched at each trigger pulse, by trigger index."""
    return [timebase for _cycle, timebase in log.get("P", [])]


def trigger_time(check, tag, times, index):
    if index < 0:
        return 0
    if index >= len(times):
        check.fail(tag + "trigger %d expected but only %d pulses seen" % (index, len(times)))
        return 0
    return times[index]


def record_text(fields):
    return "%016x %016x %016x" % fields


def compare_records(check, tag, got, expected):
    """Every differing record, up to RECORD_LIMIT, from an alignment of the two streams."""
    differences = 0
    matcher = difflib.SequenceMatcher(None, expected, got, autojunk=False)
    for op, e_start, e_end, g_start, g_end in matcher.get_opcodes():
        if op == "equal":
            continue
        if op == "replace" and e_end - e_start == g_end - g_start:
            pairs = zip(range(g_start, g_end), expected[e_start:e_end], got[g_start:g_end])
            for number, e, g in pairs:
                differences += 1
                if differences <= RECORD_LIMIT:
                    check.fail(tag + "record %d is %s, expected %s"
                               % (number, record_text(g), record_text(e)))
            continue
        for number in range(e_start, e_end):
            differences += 1
            if differences <= RECORD_LIMIT:
                check.fail(tag + "expected record %d missing: %s"
                           % (number, record_text(expected[number])))
        for number in range(g_start, g_end):
            differences += 1
            if differences <= RECORD_LIMIT:
                check.fail(tag + "record %d not expected: %s" % (number, record_text(got[number])))
    if differences > RECORD_LIMIT:
        check.fail(tag + "%d record differences in all" % differences)
    if len(got) != len(expected):
        check.fail(tag + "%d records, expected %d" % (len(got), len(expected)))


def check_decisions(check, tag, returns, cells, summaries, infos, log, times):
    decided = {}
    for cycle, seq, r, hit, level, threshold in log.get("D", []):
        if (seq, r) in decided:
            check.fail(tag + "group %d cell %d decided twice" % (seq, r))
        decided[(seq, r)] = (hit, level, threshold)

    records = []
    for seq in sorted(summaries):
        flags, length, trig_index, azim = summaries[seq]
        trig = trigger_time(check, tag, times, trig_index)
        mode = infos[seq]["mode"]
        hits = 0
        for r in range(length):
            level, cfar, depth = cells[(seq, r)]
            valid, map_threshold = returns.expected(seq, r)
            threshold, from_map = det.combine(mode, cfar, valid, map_threshold)
            hit = det.decide(level, threshold)
            got = decided.get((seq, r))
            if got is None:
                check.fail(tag + "no decision for group %d cell %d" % (seq, r))
            elif got != (hit, level, threshold):
                check.fail(tag + "decision of group %d cell %d is %d %04x %04x, expected %d %04x %04x"
                           % ((seq, r) + got + (hit, level, threshold)))
            if hit:
                hits += 1
                records.append(det.detection_record(seq, r, infos[seq]["det_mode"], depth, level, threshold,
                                                    from_map, trig, azim))
        records.append(det.summary_record(seq, flags, hits, length, trig, azim))

    compare_records(check, tag, [tuple(fields) for fields in log.get("R", [])], records)


def check_counters(check, tag, model, log):
    read = {name: value for name, value in log.get("C", [])}
    for name, value in model.counters.items():
        if name not in read:
            check.fail(tag + "counter %s not read" % name)
        elif read[name] != value:
            check.fail(tag + "%s is %d, expected %d" % (name, read[name], value))


def check_expected(check, tag, groups, files):
    if not os.path.exists(files["cmap_exp"]):
        return
    for words in read_items(files["cmap_exp"]):
        if words[0] == "MAPPED":
            g = groups.get(int(words[1]))
            if g is None or not g.mapped:
                check.fail(tag + "group %s must be mapped" % words[1])
        elif words[0] == "UNMAPPED":
            g = groups.get(int(words[1]))
            if g is None or g.mapped:
                check.fail(tag + "group %s must not be mapped" % words[1])
        elif words[0] == "ACCUMULATED":
            g = groups.get(int(words[1]))
            if g is None or not g.accumulated:
                check.fail(tag + "group %s must be accumulated" % words[1])


def check_memory(check, models, log):
    allowed = {}
    for model in models:
        for addr, values in model.memory().items():
            allowed.setdefault(addr, set()).update(values)
    image = {}
    for instance in log.values():
        for addr, data in instance.get("Z", []):
            image[addr] = data
    for addr, data in sorted(image.items()):
        if addr not in allowed:
            check.fail("memory word %08x written outside every row the map wrote" % addr)
        elif data not in allowed[addr]:
            check.fail("memory word %08x is %016x, expected %s"
                       % (addr, data, " or ".join("%016x" % v for v in allowed[addr]
                                                   if v is not None)))
    for addr, values in sorted(allowed.items()):
        if addr not in image and None not in values:
            check.fail("memory word %08x never written" % addr)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a clutter map run against the model.")
    parser.add_argument("case", help="case folder")
    parser.add_argument("log", help="testbench log")
    args = parser.parse_args(argv)
    name = os.path.basename(os.path.normpath(args.case))
    check = Check(name)
    try:
        instances = params(args.case).get("instances", 1)
        log, bad = read_log(args.log)
        for number, line in bad:
            check.fail("unreadable log line %d: %s" % (number, line))
        models = []
        for index in range(instances):
            files = case_files(args.case, index, instances)
            if instances > 1:
                files["cmap"] = os.path.join(args.case, "cmap%d.txt" % index)
            models.append(check_instance(check, index, files, log.get(index, {})))
        check_memory(check, models, log)
    except (OSError, ValueError, KeyError, IndexError) as error:
        check.fail("cannot check: %s" % error)
    for text in check.failures[:FAIL_LIMIT]:
        print("TB FAIL %s %s" % (name, text))
    if len(check.failures) > FAIL_LIMIT:
        print("TB FAIL %s %d more differences" % (name, len(check.failures) - FAIL_LIMIT))
    if check.failures:
        return 1
    print("TB PASS %s" % name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
