# =============================================================================
# test_cases.py : every named case builds and its files agree
# =============================================================================
import pytest

from pkmodel import cases

QUICK = sorted(set(cases.CASES) - {"ca_family", "reset_defaults", "timing_4096"})


def check_files(case):
    model = case.model
    model.verify()
    decisions = [line.split() for line in model.dec_lines]
    records = [line.split() for line in model.rpt_lines]
    hits = {}
    for f in decisions:
        assert len(f) == 8
        seq, hit = int(f[0]), int(f[2])
        hits[seq] = hits.get(seq, 0) + hit
        assert len(f[3]) == 4 and len(f[4]) == 4
    detections = {}
    for f in records:
        if f[0] == "D":
            assert len(f) == 10
            detections[int(f[1])] = detections.get(int(f[1]), 0) + 1
        else:
            assert f[0] == "U" and len(f) == 7
            seq = int(f[1])
            assert int(f[3]) == hits.get(seq, 0) == detections.get(seq, 0)
            assert not int(f[2], 16) & 0x41
    for line in model.stim_lines:
        assert line.split()[0] in "SGTBDE"
    for line in model.apb_lines:
        assert line.split()[0] in "WXRPIBDE"
    labels_stim = [line for line in model.stim_lines if line.startswith("B ")]
    labels_apb = [line for line in model.apb_lines if line.startswith("B ")]
    assert labels_stim == labels_apb


@pytest.mark.parametrize("name", QUICK)
@pytest.mark.parametrize("seed", [1, 2])
def test_case_builds(name, seed):
    case = cases.CASES[name](seed)
    for lane in getattr(case, "lanes", [case]):
        check_files(lane)


def trigger_cycles(stim_lines, phase):
    """Cycles of the trig pulses when the input driver replays stim lines.

    s_axis_tready is high in every other cycle, on the given phase.
    """
    cycle = 0
    out = []
    for line in stim_lines:
        f = line.split()
        if f[0] == "S":
            cycle += 1
            while cycle % 2 != phase:
                cycle += 1
            if f[3] == "1":
                out.append(cycle)
        elif f[0] == "G":
            cycle += int(f[1])
        elif f[0] == "T":
            cycle += 1
            out.append(cycle)
        else:
            assert f[0] == "E", "the shared trigger needs an unsynchronized driver"
    return out


@pytest.mark.parametrize("phase", [0, 1])
def test_quad_instances_share_triggers(phase):
    case = cases.quad_instances(1)
    for lane in case.lanes:
        lane.model.end()
    pulses = [trigger_cycles(lane.model.stim_lines, phase) for lane in case.lanes]
    assert len(pulses[0]) == cases.QUAD_PERIODS
    assert all(p == pulses[0] for p in pulses)


def test_smoke_has_detections():
    case = cases.smoke_ca(1)
    assert any(line.startswith("D ") for line in case.model.rpt_lines)
