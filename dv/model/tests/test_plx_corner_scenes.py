# =============================================================================
# test_plx_corner_scenes.py : level errors, extent at first run, interrupt
# =============================================================================
from plxmodel import plot as pf
from plxmodel import regs, scenes
from plxmodel.casefile import scene_folder
from plxmodel.records import Detection, Summary


def scene_model(name):
    scene = scenes.SCENES[name]()
    folder, model = scene_folder(scene)
    return scene, folder, model


def accesses(folder):
    return [line.split() for line in folder.accesses]


# -----------------------------------------------------------------------------
# Detection with X0 not above T
# -----------------------------------------------------------------------------
def test_level_errors_are_dropped():
    scene, _, model = scene_model("plx_err_level")
    bad = [r for r in scene.records if isinstance(r, Detection) and r.level <= r.threshold]
    assert len(bad) == 5
    assert any(r.level == r.threshold for r in bad)
    assert any(r.level == 0 and r.threshold == 0xFFFF for r in bad)

    assert model.counters["CNT_INPUT_ERR"] == len(bad)
    assert model.counters["CNT_RECORDS"] == len(scene.records) - len(bad)
    assert model.irq_status & regs.IRQ_INPUT_ERR

    # Neither the record with a later sequence number nor the repeat opens a sweep
    summaries = sum(isinstance(r, Summary) for r in scene.records)
    assert model.counters["CNT_SWEEPS"] == summaries


def test_level_errors_leave_the_plot_whole():
    _, _, model = scene_model("plx_err_level")
    (plot,) = model.plots
    assert plot.flags == 0
    assert plot.cells == 12 and plot.sweeps == 4
    assert (plot.range_min, plot.range_max) == (60, 62)
    assert plot.peak_range == 61


# -----------------------------------------------------------------------------
# Extent test at the arrival of the first run
# -----------------------------------------------------------------------------
def test_extent_first_plot_closes_when_run_joins():
    _, _, model = scene_model("plx_extent_first")
    low, high, low_next, high_next = model.plots
    assert all(p.flags == pf.TRUNCATED for p in model.plots)

    # The plots that reached EXT_AZ close in one pass, the leading plot first
    assert (low.range_min, low.range_max, low.sweeps, low.cells) == (100, 105, 4, 24)
    assert (high.range_min, high.range_max, high.sweeps, high.cells) == (300, 305, 4, 24)

    # The joining runs start new plots in the closing sweep
    assert low_next.azimuth_first == high_next.azimuth_first != low.azimuth_first
    assert (low_next.range_min, low_next.range_max, low_next.sweeps) == (103, 109, 3)
    assert (high_next.range_min, high_next.range_max, high_next.sweeps) == (298, 303, 3)


def test_extent_first_key_order():
    scene, _, _ = scene_model("plx_extent_first")
    seqs = sorted({r.seq for r in scene.records if isinstance(r, Detection)})
    closing = [r.range for r in scene.records
               if isinstance(r, Detection) and r.seq == seqs[4]]

    # The low plot leads its run in key order, and the high run leads its plot
    assert min(r for r in closing if r < 200) > 100
    assert min(r for r in closing if r > 200) < 300


# -----------------------------------------------------------------------------
# Interrupt registers and pin
# -----------------------------------------------------------------------------
def test_irq_sets_every_source():
    scene, _, model = scene_model("plx_irq")
    assert model.counters["CNT_PLOT_FULL"] == 1
    assert model.counters["CNT_INPUT_ERR"] == 1
    assert model.counters["CNT_DROPPED"] >= 1
    assert model.counters["CNT_REPORTED"] == len(model.plots) > scene.plot_max
    assert any(p.flags & pf.FLUSHED for p in model.plots)


def test_irq_reads_and_pin_levels():
    scene, folder, model = scene_model("plx_irq")
    lines = accesses(folder)
    param = [int(line[3], 16) for line in lines if line[0] == "R" and line[2] == "00c"]
    assert param == [scene.plot_max, scene.plot_max]

    # Every mid-run status read masks PLOT, whose timing follows the sink
    mid = [line for line in lines if line[0] == "R" and line[2] == "060" and line[1] != "end"]
    assert all(int(line[4], 16) == scenes.IRQ_EVENTS for line in mid)
    seen = 0
    for line in mid:
        seen |= int(line[3], 16)
    assert seen == scenes.IRQ_EVENTS

    pins = [int(line[2]) for line in lines if line[0] == "I"]
    assert pins == [0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1, 1, 0]

    # Unused enable bits are ignored, and every bit clears by writing 1
    assert lines[-2] == ["R", "end", "064", "00000000", "ffffffff"]
    assert model.irq_status == 0 and model.irq_enable == 0


def test_irq_pin_follows_enable():
    _, folder, _ = scene_model("plx_irq")
    lines = accesses(folder)
    masked = next(k for k, line in enumerate(lines)
                  if line[:3] == ["W", "r14", "064"] and line[3] == "%08x" % (
                      scenes.IRQ_EVENTS & ~regs.IRQ_INPUT_ERR))
    assert lines[masked + 1] == ["I", "r14", "0"]
    assert lines[masked + 3] == ["R", "r14", "060", "00000008", "0000001e"]
    assert lines[masked + 4] == ["I", "r14", "1"]
