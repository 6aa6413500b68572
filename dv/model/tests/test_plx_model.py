# =============================================================================
# test_plx_model.py : plot extractor model, examples and scenes
# =============================================================================
import pytest

from plxmodel import plot as pf
from plxmodel import regs, scenes
from plxmodel.casefile import scene_folder
from plxmodel.model import Extractor
from plxmodel.records import StreamBuilder


def q610(value):
    return int(round(value * 1024))


THRESHOLD = q610(4.0)


def extractor(**fields):
    model = Extractor()
    for name, value in fields.items():
        assert model.write(name, value) == 0
    model.write("CTRL", regs.CTRL_ENABLE)
    return model


def row(first, levels):
    return [(first + k, q610(v), THRESHOLD) for k, v in enumerate(levels)]


def run(model, build):
    model.records(build.records)
    return model.plots


# -----------------------------------------------------------------------------
# Worked examples
# -----------------------------------------------------------------------------
# Each example is preceded by an empty sweep, because the first sweep after
# ENABLE is incomplete and the examples list no INCOMPLETE flag.
def test_valley_split_and_sticky_cut():
    model = extractor(GAP_R=0, SPLIT_DROP=0x800, EXT_R=64, GAP_AZ=2)
    build = StreamBuilder(seq=9, azimuth=0x0100)
    build.sweep([])
    build.sweep(row(100, (6.0, 9.0, 7.5, 6.5, 7.0, 9.5, 6.0))).advance(2)
    build.sweep(row(100, (7.0, 8.5, 8.0, 7.75, 7.625, 8.625, 7.0)))
    for _ in range(2):
        build.sweep([])
    assert run(model, build) == []
    build.records = []
    build.sweep([])
    a, b = run(model, build)
    assert (a.cells, a.sum_w, a.range_centroid, a.azimuth_centroid, a.flags) == \
        (8, 0x7100, 0x658, 0x01011, pf.SPLIT)
    assert (b.cells, b.sum_w, b.range_centroid, b.azimuth_centroid, b.flags) == \
        (6, 0x5700, 0x68F, 0x01011, pf.SPLIT)
    assert (a.sweeps, a.peak, a.peak_range, a.peak_azimuth) == (2, q610(9.0), 101, 0x0100)
    assert (b.sweeps, b.peak, b.peak_range, b.peak_azimuth) == (2, q610(9.5), 105, 0x0100)
    assert (a.pseq, b.pseq) == (0, 1)


def test_merge():
    model = extractor(GAP_R=1, SPLIT_DROP=0x800, GAP_AZ=2)
    build = StreamBuilder(seq=19, azimuth=0x0200)
    build.sweep([])
    build.sweep(row(200, (8.0, 8.0)) + row(204, (9.0, 8.0))).advance(2)
    build.sweep(row(200, (8.0, 8.5, 8.0, 8.0, 9.0, 8.0)))
    for _ in range(3):
        build.sweep([])
    (merged,) = run(model, build)
    assert (merged.cells, merged.sum_w, merged.range_centroid,
            merged.azimuth_centroid, merged.sweeps) == (10, 0xAA00, 0xCA9, 0x02013, 2)
    assert merged.flags == pf.MERGED
    assert (merged.peak, merged.peak_range, merged.peak_azimuth) == (q610(9.0), 204, 0x0200)
    assert merged.azimuth_first == 0x0200 and merged.azimuth_last == 0x0202


def test_first_sweep_is_incomplete():
    model = extractor()
    build = StreamBuilder(seq=3)
    build.sweep(row(10, (6.0,)))
    for _ in range(4):
        build.sweep([])
    (only,) = run(model, build)
    assert only.flags == pf.INCOMPLETE


def test_record_beats():
    model = extractor(GAP_R=0, SPLIT_DROP=0x800, EXT_R=64, GAP_AZ=2)
    build = StreamBuilder(seq=9, azimuth=0x0100, trigger_time=0x1234_5678_9ABC)
    build.sweep([])
    build.sweep(row(100, (6.0, 9.0, 7.5, 6.5)))
    for _ in range(4):
        build.sweep([])
    (plot,) = run(model, build)
    beats = plot.beats()
    assert [t for _, t in beats] == [0, 0, 0, 0, 1]
    assert pf.unpack(beats) == plot
    assert beats[0][0] >> 60 == 3
    assert beats[4][0] == 0x1234_5678_9ABC + build.interval


# -----------------------------------------------------------------------------
# Rules
# -----------------------------------------------------------------------------
def test_age_out_and_gap_az():
    model = extractor(GAP_AZ=1)
    build = StreamBuilder(seq=0)
    build.sweep([])
    build.sweep(row(50, (6.0,)))
    build.sweep([])
    build.sweep(row(50, (6.0,)))
    build.sweep([], skip=1)
    (plot,) = run(model, build)
    assert plot.cells == 2 and plot.sweeps == 3


def test_azimuth_centroid_wraps_through_zero():
    model = extractor()
    build = StreamBuilder(seq=0, azimuth=0xFFF0)
    build.sweep([]).advance(0x10)
    for _ in range(3):
        build.sweep(row(80, (6.0,))).advance(0x10)
    for _ in range(4):
        build.sweep([])
    (plot,) = run(model, build)
    assert plot.azimuth_first == 0x0000 and plot.azimuth_centroid == 0x00100


def test_flush_and_enable():
    model = extractor()
    build = StreamBuilder(seq=0)
    build.sweep([])
    build.sweep(row(30, (6.0,)) + row(60, (7.0,)))
    model.records(build.records)
    assert model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH) == 0
    assert [p.flags for p in model.plots] == [pf.FLUSHED, pf.FLUSHED]
    assert model.irq_status & regs.IRQ_FLUSH_DONE
    model.write("CTRL", 0)
    build.records = []
    build.sweep(row(30, (6.0,)))
    model.records(build.records)
    assert len(model.plots) == 2 and model.counters["CNT_RECORDS"] == 6


def full_queue(opened, plot_max=8):
    """PLOT_MAX + 2 closes into a stalled sink, with `opened` plots left open."""
    model = Extractor(plot_max)
    model.write("GAP_AZ", 0)
    model.write("CTRL", regs.CTRL_ENABLE)
    build = StreamBuilder(seq=0)
    build.sweep([])
    model.records(build.records)
    model.stall_sink(True)
    for k in range(plot_max + 2):
        build.records = []
        build.sweep(row(100 + 8 * k, (6.0,)))
        model.records(build.records)
    build.records = []
    build.sweep([cell for k in range(opened) for cell in row(600 + 10 * k, (6.0,))])
    model.records(build.records)
    assert len(model.queue) == plot_max and model.held == 2 and len(model.open) == opened
    return model


@pytest.mark.parametrize("lag, opened, queued", [
    (0, 2, None), (0, 3, None), (1, 1, None), (1, 4, None), (2, 1, None), (2, 2, None),
    (2, 3, 2), (2, 4, 2), (3, 1, None), (3, 4, 1), (4, 1, 0), (4, 3, 0), (5, 2, 0)])
def test_flush_against_queue_free(lag, opened, queued):
    """A flush with closes before and in cycle 2 after the freeing tlast beat keeps the queue full.

    Otherwise the head entry is freed at the end of cycle 3, and a close in
    cycle 4 takes the entry.
    """
    model = full_queue(opened)
    model.send_one(lag)
    model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    flushed = [plot.low for plot in model.closes[-opened:]]
    queued_lows = [entry[0].low for entry in model.queue]
    expected = [] if queued is None else [600 + 10 * queued]
    assert [low for low in flushed if low in queued_lows] == expected
    assert model.counters["CNT_DROPPED"] == opened - len(expected)
    assert len(model.queue) == 7 + len(expected) and model.held == 2


def test_flush_past_known_free():
    """A flush that still closes into a full queue after cycle 10 has no outcome to model."""
    model = full_queue(4)
    model.send_one(8)
    with pytest.raises(ValueError):
        model.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)


def test_configuration_range_checks():
    model = Extractor()
    assert model.write("GAP_R", 4) == 1 and model.settings["GAP_R"] == 1
    assert model.write("EXT_AZ", 0) == 1
    assert model.write("MIN_SWEEPS", 17) == 1
    assert model.write("SPLIT_DROP", 0x10000) == 1
    assert model.write("MIN_CELLS", 255) == 0


def test_input_errors():
    model = extractor()
    build = StreamBuilder(seq=0)
    build.sweep([])
    build.unknown_type()
    build.tlast_early(5, q610(6.0), THRESHOLD)
    build.tlast_late(5, q610(6.0), THRESHOLD)
    build.detection(10, q610(6.0), THRESHOLD)
    build.detection(10, q610(6.0), THRESHOLD)
    build.detection(12, q610(4.0), THRESHOLD)
    build.detection(0, q610(6.0), THRESHOLD, seq=0)
    model.records(build.records)
    assert model.counters["CNT_INPUT_ERR"] == 6
    assert model.counters["CNT_RECORDS"] == 2


# -----------------------------------------------------------------------------
# Scenes
# -----------------------------------------------------------------------------
SMALL = {"plx_band": dict(length=1000, sweeps=8),
         "plx_flush_full": dict(plot_max=16, length=256)}


def scene_model(name, **sizes):
    scene = scenes.SCENES[name](**(sizes or SMALL.get(name, {})))
    folder, model = scene_folder(scene)
    return scene, model


def test_scene_merge_late():
    _, model = scene_model("plx_merge_late")
    (plot,) = model.plots
    assert plot.flags == pf.MERGED and plot.sweeps == 6 and plot.cells == 57


def test_scene_capacity():
    scene, model = scene_model("plx_capacity")
    assert len(model.plots) == scene.plot_max
    assert model.counters["CNT_PLOT_FULL"] == 4 * 4


def test_scene_malformed():
    _, model = scene_model("plx_malformed")
    assert model.counters["CNT_INPUT_ERR"] == 5


def test_scene_azimuth_and_wrap():
    _, model = scene_model("plx_azimuth_wrap")
    crossing = [p for p in model.plots if p.azimuth_first > 0xF000 and p.azimuth_last < 0x1000]
    assert crossing and all(p.cells > 10 for p in crossing)
    _, model = scene_model("plx_seq_wrap")
    assert any(p.sweeps >= 12 for p in model.plots)


def test_scene_overflow_merged_marks_incomplete():
    _, model = scene_model("plx_overflow_merged")
    assert any(p.flags & pf.INCOMPLETE and p.sweeps > 1 for p in model.plots)


def test_scene_gap_r_limits():
    _, model = scene_model("plx_gap_r_limits")
    spans = [(p.range_min, p.range_max, p.sweeps) for p in model.plots]
    assert (100, 103, 2) in spans and (200, 204, 3) in spans and (206, 206, 1) in spans
    assert (300, 300, 1) in spans and (305, 305, 1) in spans and (100, 116, 3) in spans


def test_scene_gap_az_limits():
    _, model = scene_model("plx_gap_az_limits")
    assert [(p.cells // 2, p.sweeps) for p in model.plots] == \
        [(2, 2), (1, 1), (2, 2), (2, 17), (2, 17), (3, 17)]


def test_scene_split_drop():
    _, model = scene_model("plx_split_drop")
    plain, split = model.plots[:3], model.plots[3:]
    assert not any(p.flags & pf.SPLIT for p in plain)
    assert [p.cells for p in plain] == [3, 3, 110]
    at_limit = [p for p in split if 200 <= p.range_min < 300]
    short = [p for p in split if 300 <= p.range_min < 400]
    assert [p.cells for p in at_limit] == [2, 1] and [p.cells for p in short] == [3]
    assert len([p for p in split if p.range_max <= 110]) == 2


def test_scene_flush_midsweep():
    _, model = scene_model("plx_flush_midsweep")
    assert all(p.flags == pf.FLUSHED for p in model.plots)
    assert [p.sweeps for p in model.plots] == [3, 3, 2, 2, 3, 3]


def test_scene_record_stall_changes_nothing():
    scene, model = scene_model("plx_record_stall")
    free = Extractor(scene.plot_max)
    for name, value in scene.settings.items():
        free.write(name, value)
    free.write("CTRL", regs.CTRL_ENABLE)
    free.records(scene.records)
    free.write("CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)
    assert model.plots == free.plots and model.counters == free.counters
    assert scene.ready_pct < 100


def test_scene_close_queue_full():
    scene, model = scene_model("plx_close_queue_full")
    assert model.counters["CNT_DROPPED"] == 4
    assert [p.lost for p in model.plots] == [0] * 11 + [4] + [0] * 3
    kept = [p.range_min for p in model.plots]
    assert kept[:11] == [20, 28] + [100 + 8 * k for k in range(scene.plot_max + 1)]


@pytest.mark.parametrize("name", sorted(scenes.SCENES))
def test_scene_folder_writes(name, tmp_path):
    scene = scenes.SCENES[name](**SMALL.get(name, {}))
    folder, model = scene_folder(scene)
    folder.write(str(tmp_path))
    lines = [l for l in open(tmp_path / "plot_exp.txt") if not l.startswith("#")]
    assert len(lines) == 5 * len(model.plots)
    reads = [l for l in open(tmp_path / "apb.txt") if l.startswith("R end")]
    closing = sum(name == "READ" for name, _ in scene.closing)
    assert len(reads) == len(regs.COUNTERS) + 2 + closing
    params = [l.split() for l in open(tmp_path / "params.txt") if not l.startswith("#")]
    assert all(len(f) == 2 and f[1].lstrip("-").isdigit() for f in params)
