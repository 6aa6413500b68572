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
from plxmodel.plot import unpack  # noqa: E402

BEATS = 5


def read_log(path):
    """Input beats, plot beats, counter reads and flush points of one chained run."""
    inputs, outputs, counters, flushes = [], [], {}, []
    with open(path) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if len(words) == 3 and words[0] in ("I", "O"):
                beat = (int(words[1], 16), int(words[2]))
                (inputs if words[0] == "I" else outputs).append(beat)
            elif len(words) == 3 and words[0] == "C":
                counters[words[1]] = int(words[2])
            elif words == ["F"]:
                flushes.append(len(inputs))
            else:
                raise SystemExit("TB FAIL chain log %s line %d unreadable: %s" % (path, number, line.strip()))
    return inputs, outputs, counters, flushes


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
    inputs, outputs, counters, flushes = read_log(args.log)

    # same register sequence as the testbench: ENABLE first, FLUSH at every
    # logged point and once drained
    model = Extractor(args.plot_max)
    model.write("CTRL", regs.CTRL_ENABLE)
    start = 0
    for point in flushes:
        model.beats(inputs[start:point])
        model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
        start = point
    model.beats(inputs[start:])
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    expected = [beat for plot in model.plots for beat in plot.beats()]

    problems = []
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
    print("TB %s test=chain model plots=%d/%d input_records=%d mismatches=%d" % (
        verdict, len(outputs) // BEATS, len(model.plots), model.counters["CNT_RECORDS"], len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
