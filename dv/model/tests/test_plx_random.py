# =============================================================================
# test_plx_random.py : constrained random scenes of the plot extractor
# =============================================================================
import pytest

from plxmodel import random_scenes
from plxmodel.casefile import scene_folder
from plxmodel.records import stream_beats


@pytest.mark.parametrize("name", random_scenes.THEMES)
def test_scene_repeats_from_its_seed(name):
    first = random_scenes.SCENES[name]()
    second = random_scenes.SCENES[name]()
    assert stream_beats(first.records) == stream_beats(second.records)
    assert first.events == second.events


@pytest.mark.parametrize("name", random_scenes.THEMES)
def test_scene_drops_only_under_a_stalled_sink(name):
    scene = random_scenes.SCENES[name]()
    _, model = scene_folder(scene)
    stalled = any(event[2] == "SINK" for event in scene.events)
    assert model.plots
    assert stalled or model.counters["CNT_DROPPED"] == 0


def test_kept_seed_is_its_theme_at_that_seed():
    kept = random_scenes.SCENES["plx_random_errors_s8"]()
    theme = random_scenes.plx_random_errors(8)
    assert kept.name == "plx_random_errors_s8"
    assert stream_beats(kept.records) == stream_beats(theme.records)
