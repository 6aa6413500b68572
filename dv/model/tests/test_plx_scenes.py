# =============================================================================
# test_plx_scenes.py : plot extractor scenes and record streams
# =============================================================================
import os

import pytest

from pkmodel import regs
from pkmodel.case import Case
from plxmodel import records, scenes
from plxmodel.casefile import CaseFolder
from plxmodel.records import Detection, Raw, StreamBuilder, Summary
from plxmodel.scene import CircularScan, Scene, SectorScan, Target, TimeBase, cfar_set

SMALL = {"plx_band": dict(length=256, sweeps=6),
         "plx_flush_full": dict(plot_max=16, length=256)}


def build(name):
    return scenes.SCENES[name](**SMALL.get(name, {}))


def sweeps_of(stream):
    """Detections grouped by sweep, as (seq, [records], summary or None)."""
    out = []
    current = None
    for record in stream:
        if isinstance(record, Raw):
            continue
        if current is None or current[0] != record.seq:
            current = [record.seq, [], None]
            out.append(current)
        if isinstance(record, Detection):
            current[1].append(record)
        else:
            current[2] = record
            current = None
    return out


# -----------------------------------------------------------------------------
# Record format
# -----------------------------------------------------------------------------
def test_detection_beats():
    record = Detection(range=0xABC, level=0x5123, threshold=0x4F00,
                       trigger_time=0x0123456789ABCDEF, seq=0xFFFE,
                       azimuth=0x8001, mode=regs.OS, depth=33)
    beats = record.beats()
    word0 = (1 << 60) | (3 << 56) | (0xABC << 44) | (33 << 38) | (0x5123 << 16) | 0x4F00
    assert beats == [(word0, 0),
                     (0x0123456789ABCDEF, 0), (0xFFFE800100000000, 1)]
    assert records.unpack(beats) == record


def test_summary_beats():
    record = Summary(seq=7, azimuth=0x1234, trigger_time=99, flags=0x41,
                     lost=300, dropped=70000, detections=4096, cells=4096)
    word0, _, word2 = (w for w, _ in record.beats())
    assert word0 == (2 << 60) | (255 << 48) | (0x41 << 32) | (0xFFFF << 16)
    assert word2 == (7 << 48) | (0x1234 << 32) | (4096 << 16) | 4096


def test_malformed_beats():
    build = StreamBuilder()
    build.unknown_type()
    build.tlast_early(3, 100, 50)
    build.tlast_late(3, 100, 50)
    tlasts = [[t for _, t in r.beats()] for r in build.records]
    assert tlasts == [[0, 0, 1], [0, 1], [0, 0, 0, 1]]
    assert all(isinstance(r, Raw) for r in records.split_beats(records.stream_beats(build.records)))


# -----------------------------------------------------------------------------
# Front end against the detector block model
# -----------------------------------------------------------------------------
def test_scene_matches_block_model():
    """The scene's records equal the block model's report lines."""
    scene = Scene("match", 11, cells=64, integration=2,
                  cfar=cfar_set(n=16, g=2, integration=2),
                  scan=CircularScan(0xFFC0, 32), timebase=TimeBase(start=0))
    scene.add(Target(20, 0x0000, 22.0, extent=3, beamwidth=200))
    stream = scene.run(5)

    case = Case("match", 11)
    shadow = scene.cfar.regs
    scalars = {a: shadow[a] for a in regs.SCALARS}
    case.configure(mode=regs.CA, n=16, g=2, m=2, length=64, scalars=scalars)
    case.sync()
    for index, (azimuth, i, q) in enumerate(scene.samples):
        if index % 2 == 0 and index >= 4:
            case.model.stim_wait(index // 2 - 2)
        case.sweep(i, q, azim=azimuth)
    case.sync()
    case.model.verify()

    expected = []
    for line in case.model.rpt_lines:
        f = line.split()
        if f[0] == "D":
            expected.append(("D", int(f[1]), int(f[2]), int(f[3]), int(f[4]),
                             int(f[5], 16), int(f[6], 16), int(f[8], 16)))
        else:
            expected.append(("U", int(f[1]), int(f[2], 16), int(f[3]), int(f[4]),
                             int(f[6], 16)))
    got = []
    for r in stream:
        if isinstance(r, Detection):
            got.append(("D", r.seq, r.range, r.mode, r.depth, r.level,
                        r.threshold, r.azimuth))
        else:
            got.append(("U", r.seq, r.flags, r.detections, r.cells, r.azimuth))
    assert got == expected
    assert sum(isinstance(r, Detection) for r in stream) >= 10


def test_scan_wraps_and_reverses():
    assert CircularScan(0xFFC0, 0x20).tags(4) == [0xFFC0, 0xFFE0, 0x0000, 0x0020]
    tags = SectorScan(0xFFE0, 0x0020, 0x20, start=0x0000).tags(6)
    assert tags == [0x0000, 0x0020, 0x0000, 0xFFE0, 0x0000, 0x0020]


# -----------------------------------------------------------------------------
# Named scenes
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name", sorted(scenes.SCENES))
def test_scene_stream_is_legal(name):
    scene = build(name)
    assert scene.seed == scenes.SEEDS[name]
    assert set(scenes.DEFAULTS) <= set(scene.settings)
    if name in ("plx_malformed", "plx_err_level", "plx_irq", "plx_count_read"):
        return
    for seq, detections, summary in sweeps_of(scene.records):
        ranges = [d.range for d in detections]
        assert ranges == sorted(set(ranges))
        assert all(d.weight > 0 for d in detections)
        if summary is not None and not summary.flags & records.FLAG_MERGED:
            assert summary.detections == len(detections) + summary.dropped


def test_scene_features():
    seqs = [r.seq for r in build("plx_seq_wrap").records if isinstance(r, Summary)]
    assert 0xFFFF in seqs and 0 in seqs

    tags = [r.azimuth for r in build("plx_azimuth_wrap").records if isinstance(r, Summary)]
    assert any(a > 0xF000 for a in tags) and any(a < 0x1000 for a in tags)

    tags = [r.azimuth for r in build("plx_sector_reverse").records if isinstance(r, Summary)]
    steps = {(b - a) & 0xFFFF for a, b in zip(tags, tags[1:])}
    assert steps == {64, 0xFFFF - 63}

    summaries = [r for r in build("plx_overflow_merged").records if isinstance(r, Summary)]
    assert any(s.flags & records.FLAG_MERGED and s.lost for s in summaries)
    assert any(s.flags & records.FLAG_OVERFLOW and s.dropped for s in summaries)
    seqs = [s.seq for s in summaries]
    assert seqs != list(range(seqs[0], seqs[0] + len(seqs)))

    stream = build("plx_malformed").records
    assert sum(isinstance(r, Raw) for r in stream) == 4


def test_band_is_full_size():
    scene = scenes.plx_band(length=4096, sweeps=3)
    lead, first = sweeps_of(scene.records)[:2]
    assert not lead[1]
    assert len(first[1]) == 4096 - 21 and all(d.weight == 0xFFFF for d in first[1])


# -----------------------------------------------------------------------------
# Case folder
# -----------------------------------------------------------------------------
def test_case_folder_round_trip(tmp_path):
    scene = build("plx_flush_full")
    folder = CaseFolder(scene.name, scene.seed, scene.records,
                        {"plot_max": scene.plot_max})
    folder.write_register("r0", 0x004, 1)
    folder.write(str(tmp_path))
    beats = []
    cycles = []
    with open(os.path.join(str(tmp_path), "rec_in.txt")) as f:
        for line in f:
            if line.startswith("#"):
                continue
            fields = line.split()
            if fields[0] == "@":
                cycles.append(int(fields[1]))
            else:
                assert len(fields[0]) == 16
                beats.append((int(fields[0], 16), int(fields[1])))
    assert records.split_beats(beats) == [records.unpack(r.beats()) for r in scene.records]
    assert cycles == sorted(cycles)
    params = open(os.path.join(str(tmp_path), "params.txt")).read().split("\n")
    assert "plot_max 16" in params and "beats %d" % len(beats) in params


def test_every_review_row_has_a_scene():
    rows = {row for covered in scenes.REVIEW.values() for row in covered}
    assert rows == {"X%d" % n for n in range(1, 19)}
    assert set(scenes.REVIEW) <= set(scenes.SCENES) == set(scenes.SEEDS)


def test_scene_names():
    assert all(name.startswith("plx_") for name in scenes.SCENES)
    assert len(set(scenes.SEEDS.values())) == len(scenes.SEEDS)
