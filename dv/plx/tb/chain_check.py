#!/usr/bin/env python3
# =============================================================================
# chain_check.py : chained run against the plot extractor model
# =============================================================================
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from plxmodel import regs  # noqa: E402
from plxmodel.model import Extractor  # noqa: E402
from plxmodel.plot import INCOMPLETE as FLAG_INCOMPLETE, unpack  # noqa: E402

BEATS = 5


NAMES = {spec[0]: name for name, spec in regs.FIELDS.items()}


def read_log(path):
    """Settings, input beats, plot beats, counter reads, flush points and link losses of one run."""
    settings, inputs, outputs, counters, flushes, losses = [], [], [], {}, [], None
    with open(path) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if len(words) == 3 and words[0] in ("I", "O"):
                beat = (int(words[1], 16), int(words[2]))
                (inputs if words[0] == "I" else outputs).append(beat)
            elif len(words) == 3 and words[0] == "W" and not inputs and int(words[1], 16) in NAMES:
                settings.append((NAMES[int(words[1], 16)], int(words[2], 16)))
            elif len(words) == 3 and words[0] == "C":
                counters[words[1]] = int(words[2])
            elif words == ["F"]:
                flushes.append(len(inputs))
            elif len(words) == 5 and words[0] == "L":
                losses = [int(word) for word in words[1:]]
            else:
                raise SystemExit("TB FAIL chain log %s line %d unreadable: %s" % (path, number, line.strip()))
    if losses is None:
        raise SystemExit("TB FAIL chain log %s has no link loss line" % path)
    return settings, inputs, outputs, counters, flushes, losses


def describe(beats):
    try:
        return unpack(beats).describe()
    except AssertionError:
        return " ".join("%016x/%d" % beat for beat in beats)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--plot-max", type=int, default=regs.PLOT_MAX)
    args = parser.parse_args()
    settings, inputs, outputs, counters, flushes, losses = read_log(args.log)

    # same register sequence as the testbench: the case's settings, ENABLE,
    # FLUSH at every logged point and once drained
    model = Extractor(args.plot_max)
    problems = []
    for name, value in settings:
        if model.write(name, value):
            problems.append("setting %s = 0x%x refused by the model" % (name, value))
    model.write("CTRL", regs.CTRL_ENABLE)
    start = 0
    for point in flushes:
        model.beats(inputs[start:point])
        model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
        start = point
    model.beats(inputs[start:])
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    expected = [beat for plot in model.plots for beat in plot.beats()]

    for index in range(0, max(len(expected), len(outputs)), BEATS):
        want = expected[index:index + BEATS]
        seen = outputs[index:index + BEATS]
        if want != seen:
            problems.append("plot record %d: expected %s; seen %s" % (
                index // BEATS, describe(want) if want else "none", describe(seen) if seen else "none"))
    for name in regs.COUNTERS:
        if name not in counters:
            problems.append("%s not read" % name)
        elif counters[name] != model.counters[name]:
            problems.append("%s expected %d, read %d" % (name, model.counters[name], counters[name]))

    for problem in problems[:20]:
        print("ERROR chain model: %s" % problem)
    verdict = "FAIL" if problems else "PASS"
    incomplete = sum(1 for plot in model.plots if plot.flags & FLAG_INCOMPLETE)
    print("TB %s test=chain model records=%d plots=%d/%d rejected=%d incomplete=%d overflow_sums=%d "
          "merged_sums=%d dropped=%d sums_lost=%d settings=%d mismatches=%d" % (
              verdict, model.counters["CNT_RECORDS"], len(outputs) // BEATS, len(model.plots),
              model.counters["CNT_REJECTED"], incomplete, *losses, len(settings), len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
