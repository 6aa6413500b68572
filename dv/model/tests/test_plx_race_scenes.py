# =============================================================================
# test_plx_race_scenes.py : scenes that race requests in one cycle
# =============================================================================
import dataclasses

import pytest

from plxmodel import casefile, regs, scenes
from plxmodel import plot as plot_fields
from plxmodel.casefile import RaceAnchor, scene_folder
from plxmodel.model import QUEUE_FREE_LAG
from plxmodel.records import BEATS


def outcome(scene):
    folder, model = scene_folder(scene)
    beats = [beat for plot in model.plots for beat in plot.beats()]
    return beats, dict(model.counters), folder


def race_events_of(scene):
    return [scene.events[index] for index in race_events(scene)]


def race_events(scene):
    return [index for index, event in enumerate(scene.events) if isinstance(event[1], RaceAnchor)]


# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("offset, side", [(-1, 0), (0, 1), (1, 1)])
def test_start_write_side(offset, side):
    records = scenes.plx_start_write().records
    opening = 5
    position, anchor, _, _ = scenes.start_write(records, opening, offset, "GAP_R", 2)
    assert position == opening + side
    assert isinstance(anchor, RaceAnchor)
    access = int(anchor[1:]) + scenes.ACCESS_LAG
    assert access == records[opening].cycle + casefile.SWEEP_START_LAG + offset


def test_start_write_counts():
    scene = scenes.plx_start_write()
    assert len(race_events(scene)) == 3 * len(scenes.START_RACED)
    for key in ("start_cfg_before", "start_cfg_at", "start_cfg_after"):
        assert scene.params[key] == len(scenes.START_RACED)


def test_start_enable_counts():
    scene = scenes.plx_start_enable()
    assert len(race_events(scene)) == scene.params["start_enable_at"] == 4


def test_start_flush_placement():
    scene = scenes.plx_start_flush()
    openings = scenes.sweep_starts(scene.records)
    for (position, anchor, name, _), offset in zip(race_events_of(scene), scenes.RACE_OFFSETS):
        access = int(anchor[1:]) + scenes.ACCESS_LAG
        opening = position if offset < 0 else position - 1
        assert opening in openings and name == "CTRL"
        assert access == scene.records[opening].cycle + casefile.SWEEP_START_LAG + offset


def test_start_flush_outcome():
    """A write before the start flushes a one-sweep plot, one in or after it a two-sweep plot."""
    plots = outcome(scenes.plx_start_flush())[2].plots
    flushed = [plot for plot in plots if plot.flags & plot_fields.FLUSHED]
    assert [plot.sweeps for plot in flushed[:3]] == [1, 2, 2]


def test_stall_beat_at_the_stall():
    scene = scenes.plx_stall_beat()
    gaps = [later.cycle - (earlier.cycle + BEATS - 1)
            for earlier, later in zip(scene.records, scene.records[1:])]
    assert max(gaps) == casefile.STALL_IDLE + 1


# -----------------------------------------------------------------------------
# Each race decides the result
# -----------------------------------------------------------------------------
def flipped(scene, index):
    """The scene with race write `index` taken on the other side of its record."""
    events = list(scene.events)
    position, anchor, name, value = events[index]
    at_opening = scene.records[position].cycle < int(anchor[1:])
    events[index] = (position + 1 if at_opening else position - 1, anchor, name, value)
    return dataclasses.replace(scene, events=events)


@pytest.mark.parametrize("name", ["plx_start_write", "plx_start_enable", "plx_start_flush"])
def test_every_start_race_shows(name):
    scene = scenes.SCENES[name]()
    reference = outcome(scene)[:2]
    for index in race_events(scene):
        assert outcome(flipped(scene, index))[:2] != reference, scene.events[index]


# -----------------------------------------------------------------------------
# Counter reads and queue frees
# -----------------------------------------------------------------------------
def count_reads(scene):
    return [event for event in scene.events
            if event[2] == "READ" and isinstance(event[1], RaceAnchor)
            and event[3][0] != "CNT_REPORTED"]


def test_count_read_placement():
    scene = scenes.plx_count_read()
    reads = count_reads(scene)
    assert len(reads) == 3 * len(scenes.RACE_OFFSETS)
    for index, (position, anchor, _, _) in enumerate(reads):
        offset = scenes.RACE_OFFSETS[index // 3]
        record = position - 1 if offset > 0 else position
        last_beat = scene.records[record].cycle + BEATS - 1
        assert int(anchor[1:]) == last_beat + casefile.COUNT_LAG + offset


def test_count_read_sides():
    """Each raced read returns the value before its record unless it comes after the increment."""
    scene = scenes.plx_count_read()
    folder = outcome(scene)[2]
    values = {}
    for line in folder.accesses:
        kind, anchor, address, data = line.split()[:4]
        if kind == "R" and anchor.startswith("c"):
            values.setdefault(int(address, 16), []).append(int(data, 16))
    counter = {name: regs.address(name) for name in ("CNT_RECORDS", "CNT_INPUT_ERR", "CNT_SWEEPS")}
    # before, in and after: each sweep adds 3 records, 1 error and 1 sweep
    assert values[counter["CNT_RECORDS"]] == [2, 5, 9]
    assert values[counter["CNT_INPUT_ERR"]] == [0, 1, 3]
    assert values[counter["CNT_SWEEPS"]] == [1, 2, 4]
    assert values[regs.address("CNT_REPORTED")] == [0, 1]


@pytest.mark.parametrize("name, offset, dropped", [("plx_close_before_free", -1, 1),
                                                   ("plx_close_at_free", 0, 1),
                                                   ("plx_close_after_free", 1, 0),
                                                   ("plx_flush_many_early", -2, 4),
                                                   ("plx_flush_many_before_free", -1, 3),
                                                   ("plx_flush_many_at_free", 0, 3)])
def test_close_free_outcome(name, offset, dropped):
    scene = scenes.SCENES[name]()
    _, counters, folder = outcome(scene)
    assert counters["CNT_DROPPED"] == dropped
    assert sum(plot.lost for plot in folder.plots) == dropped
    assert scene.params["flush_tlast_gap"] == 1 + offset
    stall_until = folder.params["sink_stall_until"]
    write = next(int(event[1][1:]) for event in scene.events if event[2] == "CTRL")
    close = write + scenes.ACCESS_LAG + casefile.FLUSH_CLOSE_LAG
    assert close == stall_until + plot_fields.BEATS + QUEUE_FREE_LAG + offset
