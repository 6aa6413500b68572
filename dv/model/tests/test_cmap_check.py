# =============================================================================
# test_cmap_check.py : clutter map checker on logs written from the model
# =============================================================================
import os
import sys

import pytest

import gen_cmap_case
from cmapmodel import detector as det
from cmapmodel.casefile import read_items
from cmapmodel.model import CmapModel, Group

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))), "cmap"))
import cmap_check  # noqa: E402


def ideal_log(folder):
    """The log of a run in which every group is mapped at once."""
    cells, summaries, infos = cmap_check.expected_cells(
        {"dec_exp": os.path.join(folder, "dec_exp.txt"),
         "rpt_exp": os.path.join(folder, "rpt_exp.txt"),
         "cmap_groups": os.path.join(folder, "cmap_groups.txt")})
    model = CmapModel(auto_visits=True)
    lines = []
    cycle = 10
    for words in read_items(os.path.join(folder, "cmap.txt")):
        if words[0] == "CW":
            addr, data = int(words[2], 16), int(words[3], 16)
            err = model.write(cycle, addr, data)
            lines.append("W %d %03x %08x %d" % (cycle, addr, data, err))
            cycle += 3
    groups = []
    for seq in sorted(infos):
        info = infos[seq]
        first = 2000 + 1000 * seq
        g = Group(seq, first, info["length"], info["m"], info["azim"], info["short"], info["lost"])
        g.levels = [cells[(seq, r)][0] for r in range(info["length"])]
        g.last = first + 8 * (info["length"] - 1)
        plain = not (info["short"] or info["lost"])
        g.probe = (first + 2, None, 1, None, int(plain))
        model.group(g)
        groups.append(g)
    assert model.finish() == []

    by_seq = {g.seq: g for g in groups}
    taps = [(g.first + 8 * r, g.seq, r, level) for g in groups for r, level in enumerate(g.levels)]
    returns = cmap_check.Returns(by_seq, {"T": taps})
    for g in groups:
        lines.append("G %d %d %d %d %d %d" % (g.first + 2, g.seq, g.bin, 1, int(g.valid), g.accumulated))
        for r, level in enumerate(g.levels):
            t = g.first + 8 * r
            lines.append("T %d %d %d %04x" % (t, g.seq, r, level))
            valid, threshold = returns.expected(g.seq, r)
            lines.append("M %d %d %04x" % (t + 6, valid, threshold))
    for visit in model.visits:
        if visit.probe_cycle is not None:
            lines.append("V %d %d %d 0" % (visit.probe_cycle, visit.bin, visit.accumulated))
    triggers = max(summary[2] for summary in summaries.values()) + 1
    times = [0x150000000045 + 0x1000 * index for index in range(triggers)]
    for index, time in enumerate(times):
        lines.append("P %d %016x" % (1000 + index, time))
    for seq in sorted(summaries):
        flags, length, trig_index, azim = summaries[seq]
        trig = times[trig_index] if trig_index >= 0 else 0
        hits = 0
        for r in range(length):
            level, cfar, depth = cells[(seq, r)]
            valid, map_threshold = returns.expected(seq, r)
            threshold, from_map = det.combine(infos[seq]["mode"], cfar, valid, map_threshold)
            hit = det.decide(level, threshold)
            lines.append("D %d %d %d %d %04x %04x" % (100 + r, seq, r, hit, level, threshold))
            if hit:
                hits += 1
                lines.append("R %016x %016x %016x" % det.detection_record(
                    seq, r, infos[seq]["det_mode"], depth, level, threshold, from_map, trig, azim))
        lines.append("R %016x %016x %016x" % det.summary_record(seq, flags, hits, length, trig, azim))
    for name, value in model.counters.items():
        lines.append("C %s %d" % (name, value))
    for addr, values in sorted(model.memory().items()):
        lines.append("Z %08x %016x" % (addr, max(v for v in values if v is not None)))
    return lines


@pytest.fixture(scope="module")
def land_case(tmp_path_factory):
    folder = str(tmp_path_factory.mktemp("cases") / "cmap_land_point")
    gen_cmap_case.cmap_land_point(101).save(folder)
    return folder, ideal_log(folder)


def run_check(folder, lines, tmp_path, capsys):
    log = tmp_path / "run.log"
    log.write_text("\n".join(lines) + "\n")
    code = cmap_check.main([folder, str(log)])
    return code, capsys.readouterr().out


def test_ideal_run_passes(land_case, tmp_path, capsys):
    folder, lines = land_case
    code, out = run_check(folder, lines, tmp_path, capsys)
    assert code == 0, out
    assert "TB PASS cmap_land_point" in out


def test_scene_is_learned_and_suppressed(land_case):
    folder, lines = land_case
    valid = [line for line in lines if line.startswith("G ") and line.split()[5] == "1"]
    assert len(valid) > 40


def test_wrong_threshold_fails(land_case, tmp_path, capsys):
    folder, lines = land_case
    index = next(i for i, line in enumerate(lines) if line.startswith("M ") and line.split()[2] == "1")
    words = lines[index].split()
    changed = list(lines)
    changed[index] = "M %s 1 %04x" % (words[1], int(words[3], 16) + 1)
    code, out = run_check(folder, changed, tmp_path, capsys)
    assert code == 1 and "TB FAIL" in out


def test_unreadable_line_fails(land_case, tmp_path, capsys):
    folder, lines = land_case
    code, out = run_check(folder, lines + ["V 12 x"], tmp_path, capsys)
    assert code == 1 and "unreadable" in out


def test_missing_counter_fails(land_case, tmp_path, capsys):
    folder, lines = land_case
    code, out = run_check(folder, [line for line in lines if not line.startswith("C CNT_VISITS")],
                          tmp_path, capsys)
    assert code == 1 and "CNT_VISITS" in out


def test_wrong_memory_word_fails(land_case, tmp_path, capsys):
    folder, lines = land_case
    index = next(i for i, line in enumerate(lines) if line.startswith("Z "))
    changed = list(lines)
    changed[index] = changed[index][:-1] + ("0" if changed[index][-1] != "0" else "1")
    code, out = run_check(folder, changed, tmp_path, capsys)
    assert code == 1 and "memory word" in out
