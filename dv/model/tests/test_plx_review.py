# =============================================================================
# test_plx_review.py : one test per plot extractor review row
# =============================================================================
from plxmodel import plot as pf
from plxmodel import regs, scenes
from plxmodel.casefile import scene_folder
from plxmodel.model import Extractor
from plxmodel.records import Detection, StreamBuilder, Summary

SMALL = {"plx_band": dict(length=1000, sweeps=8),
         "plx_flush_full": dict(plot_max=16, length=256)}


def scene_model(name, **sizes):
    scene = scenes.SCENES[name](**(sizes or SMALL.get(name, {})))
    _, model = scene_folder(scene)
    return scene, model


def q610(value):
    return int(round(value * 1024))


def extractor(**fields):
    model = Extractor()
    for name, value in fields.items():
        assert model.write(name, value) == 0
    model.write("CTRL", regs.CTRL_ENABLE)
    return model


def sides_kept(plots):
    return all(p.range_max <= 110 or p.range_min >= 111 for p in plots)


# -----------------------------------------------------------------------------
# Plan rows
# -----------------------------------------------------------------------------
def test_x1_sticky_cut():
    _, model = scene_model("plx_sticky_cut")
    assert len(model.plots) == 2 and sides_kept(model.plots)
    assert all(p.flags == pf.SPLIT and p.sweeps == 7 for p in model.plots)


def test_x2_band_full_size():
    _, model = scene_model("plx_band", length=4096, sweeps=255)
    band = model.plots[0]
    assert band.flags == pf.MERGED | pf.TRUNCATED and band.sweeps == 255
    assert 1 << 19 < band.cells < 1 << 20
    assert 1 << 35 < band.sum_w < 1 << 36
    assert band.range_min == 0 and band.range_max == 4095


def test_x3_flush_full():
    scene, model = scene_model("plx_flush_full")
    flushed = [p for p in model.plots if p.flags & pf.FLUSHED]
    assert len(flushed) >= scene.plot_max and model.counters["CNT_DROPPED"] == 0
    lows = [p.range_min for p in flushed[:scene.plot_max]]
    assert lows == sorted(lows)


def test_x4_cut_split_and_extent():
    _, model = scene_model("plx_cut_split")
    first, second, boat_b = model.plots
    assert sides_kept(model.plots) and not any(p.flags & pf.MERGED for p in model.plots)
    assert (first.sweeps, second.sweeps, boat_b.sweeps) == (5, 3, 8)
    _, model = scene_model("plx_cut_extent")
    assert sides_kept(model.plots) and not any(p.flags & pf.MERGED for p in model.plots)
    assert all(p.flags & pf.TRUNCATED and p.sweeps <= 4 for p in model.plots)
    assert len(model.plots) == 5


def test_x5_record_fields():
    _, model = scene_model("plx_record")
    flags = 0
    for plot in model.plots:
        assert pf.unpack(plot.beats()) == plot
        flags |= plot.flags
    assert flags == pf.MERGED | pf.SPLIT | pf.TRUNCATED | pf.INCOMPLETE | pf.FLUSHED
    assert any(p.azimuth_centroid < 16 * p.azimuth_first for p in model.plots)
    assert any(p.azimuth_last > p.azimuth_first for p in model.plots)
    assert max(p.peak_time for p in model.plots) > 0xFFFF_FFFF_FFF0_0000
    assert max(p.range_max for p in model.plots) == 4095


def test_x6_enable_midsweep():
    _, model = scene_model("plx_enable_midsweep")
    assert [p.flags for p in model.plots] == [pf.INCOMPLETE | pf.FLUSHED] * 4
    assert [p.sweeps for p in model.plots] == [4, 4, 4, 4]
    assert model.counters["CNT_SWEEPS"] == 13


# -----------------------------------------------------------------------------
# Specification rows
# -----------------------------------------------------------------------------
def test_x7_gap_r_raise():
    _, model = scene_model("plx_gap_r_raise")
    alone, upper, pair = model.plots
    assert (alone.range_min, alone.cells, alone.sweeps, alone.flags) == (300, 4, 1, 0)
    assert upper.range_min == 306 and not upper.flags & pf.MERGED
    assert pair.flags == pf.MERGED and pair.sweeps == 4


def test_x8_extent_merge():
    _, model = scene_model("plx_extent_merge")
    a, b = model.plots
    assert a.flags == pf.TRUNCATED and a.sweeps == 4
    assert b.flags == pf.TRUNCATED and b.sweeps == 4 and b.range_max == 110


def test_x9_cut_middle_close():
    _, model = scene_model("plx_cut_middle_close")
    middle, a, c = model.plots
    assert (middle.range_min, middle.range_max, middle.sweeps) == (103, 104, 1)
    assert (a.range_min, a.range_max) == (100, 102) and c.range_min == 103
    assert not any(p.flags & pf.MERGED for p in model.plots)


def test_x9_boundary_group_keeps_lowest():
    model = extractor(GAP_R=1, SPLIT_DROP=q610(2.0), GAP_AZ=2)

    class Plot:
        def __init__(self, low):
            self.low = low
    kept = model._live({102: 0, 104: 0, 200: 1}, [Plot(100), Plot(105), Plot(300)])
    assert kept == {102: 0, 200: 1}
    assert model._live({102: 0, 104: 0}, [Plot(100), Plot(103)]) == {102: 0}
    assert model._live({102: 0, 104: 0}, [Plot(100)]) == {}


def test_x10_lost_rejected():
    _, model = scene_model("plx_lost_rejected")
    assert model.counters["CNT_DROPPED"] == 1 and model.counters["CNT_REJECTED"] == 1
    lost = [p.lost for p in model.plots]
    assert lost == [0] * 10 + [1, 0]
    assert model.plots[10].range_min == 700


def test_x11_id_churn():
    scene, model = scene_model("plx_id_churn")
    assert model.counters["CNT_PLOT_FULL"] == 0
    assert model.counters["CNT_DROPPED"] > 0
    merged = [p for p in model.plots if p.flags & pf.MERGED]
    assert len(merged) == len(model.plots) == 3 * 24 - model.counters["CNT_DROPPED"]


def test_x12_cut_first_cell():
    scene, model = scene_model("plx_cut_first_cell")
    summaries = [i for i, r in enumerate(scene.records) if isinstance(r, Summary)]
    third = scene.records[summaries[2] + 1:summaries[2] + 3]
    assert [r.range for r in third] == [99, 100] and all(r.cycle is None for r in third)
    pair = [p for p in model.plots if p.range_min < 200]
    assert [(p.range_min, p.range_max, p.flags) for p in pair] == \
        [(98, 99, pf.SPLIT), (100, 101, pf.SPLIT)]


def test_x13_cfar_reset():
    _, model = scene_model("plx_cfar_reset")
    stopped, restarted, last = model.plots
    assert stopped.flags == pf.INCOMPLETE | pf.FLUSHED and stopped.sweeps == 4
    assert restarted.flags == pf.INCOMPLETE and last.flags == 0
    assert model.counters["CNT_INPUT_ERR"] == 1


def test_x13_stall_waits_for_a_due_flush():
    model = extractor()
    build = StreamBuilder(seq=5)
    build.sweep([])
    build.detection(40, q610(6.0), q610(4.0))
    model.records(build.records)
    model.stall_input()
    assert model.sweep is not None
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    assert model.sweep is None
    (plot,) = model.plots
    assert plot.flags == pf.INCOMPLETE | pf.FLUSHED


def test_x14_back_to_back():
    _, model = scene_model("plx_back_to_back")
    fillers = [p for p in model.plots if p.range_min >= 1000]
    late = [p for p in model.plots if p.range_min == 300]
    assert len(fillers) == 200 and all(p.flags == pf.INCOMPLETE for p in fillers)
    assert [p.flags for p in late] == [0]


def test_x15_config_midsweep():
    _, model = scene_model("plx_config_midsweep")
    assert model.counters["CNT_REJECTED"] == 2
    merged, two_sweeps = model.plots
    assert merged.flags == pf.MERGED and merged.range_min == 300
    assert two_sweeps.range_min == 400 and two_sweeps.sweeps == 2


def test_x16_flush_request_after_flush():
    model = extractor()
    build = StreamBuilder(seq=5)
    build.sweep([(40, q610(6.0), q610(4.0))])
    model.records(build.records)
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    model.irq_status = 0
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    assert model.irq_status == regs.IRQ_FLUSH_DONE and not model.flush_pending
    _, model = scene_model("plx_same_cycle")
    assert all(p.flags & pf.FLUSHED for p in model.plots) and len(model.plots) == 18


def test_x17_no_more_closes_than_detections():
    for name in ("plx_record", "plx_flush_full", "plx_extended_targets"):
        scene, model = scene_model(name)
        detections = sum(isinstance(r, Detection) for r in scene.records)
        assert len(model.closes) <= detections


def test_x18_reset_inside_traffic():
    scene, model = scene_model("plx_reset_midsweep")
    position = scene.params["reset_at"]
    record = scene.records[position]
    assert isinstance(record, Detection)
    assert isinstance(scene.records[position - 4], Summary)
    assert record.cycle - scene.records[position - 4].cycle < 200
    assert scene.ready_pct < 100
    assert model.plots[0].flags == pf.INCOMPLETE and model.plots[0].range_min == 150


# -----------------------------------------------------------------------------
# Rework rows
# -----------------------------------------------------------------------------
def test_x22_flush_at_queue_free():
    """Four flushed closes from cycle 1, 2 or 3 after the tlast beat that frees the queue."""
    scene, model = scene_model("plx_flush_many_early")
    assert scene.params["flush_tlast_gap"] == -1
    assert model.counters["CNT_DROPPED"] == 4
    assert not any(600 <= p.range_min < 700 for p in model.plots)
    assert model.plots[-1].range_min == 700 and model.plots[-1].lost == 4
    scene, model = scene_model("plx_flush_many_before_free")
    assert scene.params["flush_tlast_gap"] == 0
    assert model.counters["CNT_DROPPED"] == 3
    taken, last = model.plots[-2:]
    assert (taken.range_min, taken.lost, taken.flags) == (620, 2, pf.FLUSHED)
    assert (last.range_min, last.lost) == (700, 1)
    _, model = scene_model("plx_flush_many_at_free")
    assert model.counters["CNT_DROPPED"] == 3
    taken, last = model.plots[-2:]
    assert (taken.range_min, taken.lost, taken.flags) == (610, 1, pf.FLUSHED)
    assert (last.range_min, last.lost) == (700, 2)
