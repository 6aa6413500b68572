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
            assert len(f) == 9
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
    check_files(case)


def test_smoke_has_detections():
    case = cases.smoke_ca(1)
    assert any(line.startswith("D ") for line in case.model.rpt_lines)
