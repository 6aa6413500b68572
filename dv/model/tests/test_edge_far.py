# =============================================================================
# test_edge_far.py : edge false-alarm script, case and log paths
# =============================================================================
import io
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

import edge_far  # noqa: E402
from pkmodel.cases import PAPER_POINTS, paper_c0  # noqa: E402


def test_c0_conversion():
    assert paper_c0(2.25, 8) == 1196
    assert paper_c0(3.00, 16) == 797


def test_case_log_counts(tmp_path):
    point = PAPER_POINTS["k4m8"]
    edge_far.write_case(point, 2, 3, edge_far.PAPER_CNR_DB, str(tmp_path))
    rates = edge_far.rates_from_log(str(tmp_path / "dec_exp.txt"), str(tmp_path / "edge_far.txt"))
    hits = {"EXC": 0, "GO": 0}
    with open(tmp_path / "dec_exp.txt") as f:
        for line in f:
            seq, hit = int(line.split()[0]), int(line.split()[2])
            hits["EXC" if seq < 2 else "GO"] += hit
    for name in hits:
        assert rates[name][1] == 2
        assert rates[name][0].sum() == hits[name]


def test_trace_matches_model():
    point = PAPER_POINTS["k4m8"]
    text = io.StringIO()
    edge_far.trace_edge(point, 300, 7, edge_far.PAPER_CNR_DB, text)
    lines = text.getvalue().splitlines()
    rates = edge_far.rates_from_model(point, 300, 7, edge_far.PAPER_CNR_DB)
    total = [line for line in lines if line.startswith("# all")][0]
    assert int(total.split()[2]) == rates["EXC"][0][edge_far.edge_cell(point)]
    tallied = sum(int(line.split()[2]) for line in lines if line.startswith("  ") and
                  line.split()[0] in ("on", "off"))
    assert tallied == 300
