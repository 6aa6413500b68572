# =============================================================================
# test_block.py : trigger, commit, error and merge rules of the block model
# =============================================================================
import numpy as np
import pytest

from pkmodel import cases, readings, regs
from pkmodel.block import Block
from pkmodel.case import Case
from pkmodel.report import ReportQueues
from pkmodel.timing import Ambiguous


def send(block, length, azim=0, trig=None, power=100, tlast=True, count=None):
    block.gap(4)
    block.header(azim, trig=(trig == "beat"))
    count = length if count is None else count
    for k in range(count):
        block.sample(power, 0, tlast=tlast and k == count - 1)


def enabled_block(length=64):
    b = Block()
    b.write(regs.SWEEP_LEN, length)
    b.write(regs.CTRL, 1)
    b.barrier("go")
    return b


def summary(block, seq):
    for line in block.rpt_lines:
        f = line.split()
        if f[0] == "U" and int(f[1]) == seq:
            return {"flags": int(f[2], 16), "dets": int(f[3]), "cells": int(f[4]),
                    "trig": int(f[5]), "azim": int(f[6], 16)}
    raise KeyError(seq)


def test_trigger_rule():
    b = enabled_block()
    send(b, 64)                      # no trigger since reset
    b.trig_pulse()
    b.trig_pulse()
    send(b, 64)                      # takes the second pulse
    b.trig_pulse()
    b.stim_wait(0)
    send(b, 64, trig="beat")         # the beat's own trigger wins
    b.stim_wait(1)
    send(b, 64)                      # nothing new since the last header
    s = [summary(b, k) for k in range(4)]
    assert s[0]["trig"] == -1 and s[0]["flags"] & regs.FLAG_NO_TRIG
    assert s[1]["trig"] == 1 and not s[1]["flags"] & regs.FLAG_NO_TRIG
    assert s[2]["trig"] == 3 and not s[2]["flags"] & regs.FLAG_NO_TRIG
    assert s[3]["trig"] == 3 and s[3]["flags"] & regs.FLAG_NO_TRIG
    b.barrier("end")
    b.apb_wait(3)
    b.read(regs.CNT_PROTO)
    assert b.apb_lines[-1].split()[2] == "00000002"


def test_disabled_sweep_consumes_trigger():
    b = Block()
    b.write(regs.SWEEP_LEN, 64)
    b.barrier("a")
    b.trig_pulse()
    send(b, 64)                      # dropped, ENABLE clear
    b.barrier("b")
    b.write(regs.CTRL, 1)
    b.barrier("c")
    send(b, 64)
    assert summary(b, 0)["flags"] & regs.FLAG_NO_TRIG
    assert len(b.completed) == 1


def test_commit_rule_new_set_for_groups_started_after():
    c = Case("t", 1)
    c.configure(regs.CA, n=16, p=8, g=2, m=1, length=64)
    c.sync()
    model = c.model
    send(model, 64, azim=1)          # group 0, old set
    c.sync()
    model.trig_pulse()
    model.gap(4)
    model.header(2)                  # group 1 opens
    c.sync()
    # commit while group 1 integrates: pending, group 1 keeps the old M
    c.configure(regs.OS, n=8, p=4, kos=6, g=0, m=2, poll=False)
    c.sync()
    assert model.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 2, 16, 8, 12)) == 1
    for k in range(64):
        model.sample(100, 0, tlast=(k == 63))
    model.stim_wait(0)
    send(model, 64, azim=3)          # group 2 sweep 1, tagged, M = 2
    send(model, 64, azim=4)
    assert len(model.completed) == 3
    g0, g1, g2 = model.completed
    assert g1.m == 1 and g1.dset.mode == regs.CA and not g1.flags & regs.FLAG_COMMIT
    assert g2.m == 2 and g2.flags & regs.FLAG_COMMIT
    assert model.active.entries[-1][1][regs.DET_CFG] == regs.det_cfg(regs.OS, 0, 0, 8, 4, 6)
    assert summary(model, 2)["azim"] == 3


def test_commit_at_once_when_idle():
    c = Case("t", 1)
    c.configure(regs.OS, n=8, p=4, kos=6, g=0, m=1, length=64)
    assert c.model.commits[-1].copy is c.model.commits[-1].request
    c.model.read(regs.ACT_CFG)
    assert int(c.model.apb_lines[-1].split()[2], 16) == regs.det_cfg(regs.OS, 0, 0, 8, 4, 6)


def busy_commit(length=64):
    """Group 0 complete, then a commit of an OS set with M = 2 while it is detected."""
    c = Case("t", 1)
    c.configure(regs.CA, n=16, p=8, g=2, m=1, length=length)
    c.sync()
    send(c.model, length, azim=1)
    c.sync()
    c.configure(regs.OS, n=8, p=4, kos=6, g=0, m=2, poll=False)
    return c


def last_read(model):
    return int(model.apb_lines[-1].split()[2], 16)


def test_untagged_commit_copied_when_idle():
    c = busy_commit()
    model = c.model
    commit = model.commits[-1]
    assert commit.copy is None and model.read(regs.CTRL) & 2
    assert model.write(regs.OFF_CA_FULL, 5) == 1
    model.poll_commit_done()
    assert commit.copy is commit.idle
    assert np.all(commit.idle.t > model.completed[0].end.t - 1)
    model.read(regs.ACT_CFG)
    assert last_read(model) == regs.det_cfg(regs.OS, 0, 0, 8, 4, 6)
    model.read(regs.IRQ_STATUS)
    assert last_read(model) & regs.IRQ_COMMIT_DONE
    assert model.write(regs.OFF_CA_FULL, 5) == 0
    c.sync()
    send(model, 64, azim=2)
    send(model, 64, azim=3)
    g = model.completed[1]
    assert g.m == 2 and g.dset.mode == regs.OS and g.tag is None
    assert not g.flags & regs.FLAG_COMMIT
    model.verify()


def test_group_before_idle_takes_tag():
    c = busy_commit()
    model = c.model
    c.sync()
    send(model, 64, azim=2)          # starts while group 0 is detected
    send(model, 64, azim=3)
    g = model.completed[1]
    assert g.m == 2 and g.flags & regs.FLAG_COMMIT
    assert model.commits[-1].copy is g.start_det
    model.verify()


def test_group_start_near_idle_copy_is_ambiguous():
    c = busy_commit()
    model = c.model
    c.sync()
    end = model.completed[0].end
    model.gap(int((end.t - model.stim.t).min()))
    with pytest.raises(Ambiguous):
        model.header(2)


def test_returned_tag_copied_when_idle():
    c = busy_commit()
    model = c.model
    c.sync()
    model.trig_pulse()
    model.gap(4)
    model.header(2)                  # tagged group opens
    for k in range(5):
        model.sample(100, 0)
    commit = model.commits[-1]
    assert commit.group is model.group
    c.sync()
    c.ctrl(enable=0)                 # discarded, the tag returns
    model.idle(100)
    model.read(regs.STATUS, 0x60)
    assert last_read(model) & 0x60 == 0x20
    model.poll_commit_done()
    assert commit.copy is commit.idle and commit.group is None
    assert np.all(commit.idle.t > model.completed[0].end.t - 1)
    c.ctrl(enable=1)
    c.sync()
    send(model, 64, azim=4)
    send(model, 64, azim=5)
    g = model.completed[1]
    assert g.m == 2 and not g.flags & regs.FLAG_COMMIT and g.dset.mode == regs.OS
    model.verify()


def test_discard_after_the_write_cycle():
    c = busy_commit()
    model = c.model
    c.sync()
    model.trig_pulse()
    model.gap(4)
    model.header(2)                  # tagged group opens
    for k in range(5):
        model.sample(100, 0)
    c.sync()
    model.idle(100)
    c.ctrl(enable=0)
    model.read(regs.STATUS, 0x60)    # set up in the cycle of the discard
    assert last_read(model) & 0x60 == 0x40
    model.read(regs.STATUS, 0x60)
    assert last_read(model) & 0x60 == 0x20
    model.verify()


def test_refused_read_is_zero():
    b = Block()
    for addr in (0x038, 0x1C0, 0x009):
        assert b.read(addr) == 0
        assert b.apb_lines[-1] == "R %03x 00000000 ffffffff 1" % addr


def test_length_errors():
    b = enabled_block()
    b.write(regs.INTEG, 2)
    b.write(regs.CTRL, 3)
    b.barrier("x")
    b.trig_pulse()
    send(b, 64, count=10)            # tlast early: SHORT
    b.trig_pulse()
    send(b, 64, tlast=False)         # runs to L: group done
    assert summary(b, 0)["flags"] & regs.FLAG_SHORT
    b.trig_pulse()
    b.header(5)
    for k in range(3):
        b.sample(7, 7)               # header while open: SHORT
    b.trig_pulse()
    b.header(6)
    for k in range(64):
        b.sample(7, 7, tlast=(k == 63))
    assert summary(b, 1)["flags"] & regs.FLAG_SHORT
    b.sample(1, 1, tlast=True)       # after the group: no open sweep
    b.barrier("y")
    b.apb_wait(1)
    b.read(regs.CNT_LENGTH)
    b.read(regs.CNT_PROTO)
    assert b.apb_lines[-2].split()[2] == "00000002"
    assert b.apb_lines[-1].split()[2] == "00000001"


def test_merge_rule():
    q = ReportQueues(fifo_depth=2, summary_depth=2)
    assert q.push_detection({"seq": 0, "range": 1})
    assert q.push_detection({"seq": 0, "range": 2})
    assert not q.push_detection({"seq": 0, "range": 3})
    q.push_summary({"seq": 0, "flags": regs.FLAG_SHORT})
    q.push_summary({"seq": 1, "flags": 0})
    q.push_summary({"seq": 2, "flags": regs.FLAG_NO_TRIG, "lost": 0})
    q.push_summary({"seq": 3, "flags": regs.FLAG_LONG, "lost": 0})
    out = []
    while True:
        r = q.pop()
        if r is None:
            break
        out.append(r)
    assert [r["type"] for r in out] == ["D", "D", "U", "U"]
    s0, s1 = out[2], out[3]
    assert s0["seq"] == 0 and s0["dropped"] == 1 and s0["flags"] & regs.FLAG_OVERFLOW
    assert s1["seq"] == 1 and s1["lost"] == 2
    assert s1["flags"] == regs.FLAG_MERGED | regs.FLAG_NO_TRIG | regs.FLAG_LONG
    assert q.lost_total == 2


def test_summary_before_later_detection():
    q = ReportQueues()
    q.push_detection({"seq": 0, "range": 4})
    q.push_summary({"seq": 0, "flags": 0})
    q.push_detection({"seq": 1, "range": 2})
    assert q.pop()["type"] == "D"
    assert q.pop()["type"] == "U"
    assert q.pop()["seq"] == 1


def test_refused_writes():
    b = Block()
    assert b.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 2, 16, 7, 12)) == 1
    assert b.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 2, 16, 13, 12)) == 1
    assert b.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 5, 16, 8, 12)) == 1
    assert b.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 2, 18, 9, 17)) == 0
    assert b.write(regs.DET_CFG, regs.det_cfg(7, 0, 2, 16, 8, 12)) == 1
    assert b.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 2, 50, 25, 30)) == 1
    assert b.write(regs.DET_CFG, regs.det_cfg(regs.CA, 0, 2, 15, 8, 12)) == 1
    assert b.write(regs.INTEG, 0) == 1
    assert b.write(regs.INTEG, 17) == 1
    assert b.write(regs.SWEEP_LEN, 63) == 1
    assert b.write(regs.SWEEP_LEN, 4097) == 1
    assert b.write(regs.ID, 0) == 1
    assert b.write(0x038, 0) == 1
    assert b.write(regs.OFF_CA_FULL, 5, strb=0x3) == 1
    assert b.shadow[regs.OFF_CA_FULL] == 0
    assert b.shadow[regs.DET_CFG] == regs.det_cfg(regs.CA, 0, 2, 18, 9, 17)


# -----------------------------------------------------------------------------
# Settled readings, each against the other reading
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("reading", ["next", "drop"])
def test_long_on_final_sweep(monkeypatch, reading):
    monkeypatch.setattr(readings, "LONG_ON_FINAL_SWEEP", reading)
    b = enabled_block()
    b.trig_pulse()
    send(b, 64, tlast=False)         # group 0 complete at the 64th sample
    for k in range(3):
        b.sample(5, 5, tlast=(k == 2))
    b.trig_pulse()
    send(b, 64)
    assert not summary(b, 0)["flags"] & regs.FLAG_LONG
    assert bool(summary(b, 1)["flags"] & regs.FLAG_LONG) == (reading == "next")
    b.barrier("end")
    b.apb_wait(1)
    b.read(regs.CNT_LENGTH)
    assert b.apb_lines[-1].split()[2] == "00000001"


def fill_banks(b, m=1):
    """Two groups that hold both banks, then an overrunning header."""
    for k in range(2 * m):
        b.trig_pulse()
        send(b, 64, azim=k)
    b.gap(4)
    b.header(9)                      # no trigger, no free bank
    for k in range(64):
        b.sample(5, 5, tlast=(k == 63))


@pytest.mark.parametrize("reading", ["count", "silent"])
def test_overrun_header_without_trigger(monkeypatch, reading):
    monkeypatch.setattr(readings, "NO_TRIG_ON_OVERRUN", reading)
    b = enabled_block()
    fill_banks(b)
    b.stim_wait(1)
    b.trig_pulse()
    send(b, 64, azim=3)
    flags = summary(b, 2)["flags"]
    assert flags & regs.FLAG_OVERRUN and not flags & regs.FLAG_NO_TRIG
    b.barrier("end")
    b.apb_wait(2)
    b.read(regs.CNT_PROTO)
    b.read(regs.CNT_OVERRUN)
    assert b.apb_lines[-2].split()[2] == ("00000001" if reading == "count" else "00000000")
    assert b.apb_lines[-1].split()[2] == "00000001"


@pytest.mark.parametrize("reading", ["pass", "lose"])
def test_discarded_group_with_overrun(monkeypatch, reading):
    monkeypatch.setattr(readings, "HELD_FLAGS_ON_DISCARD", reading)
    b = enabled_block()
    b.write(regs.INTEG, 2)
    b.write(regs.CTRL, 3)
    b.barrier("m2")
    fill_banks(b, 2)
    b.stim_wait(1)
    b.trig_pulse()
    send(b, 64, azim=4)              # first sweep of a group that carries OVERRUN
    b.barrier("off")
    b.write(regs.CTRL, 0)
    b.write(regs.CTRL, 1)
    b.barrier("on")
    for k in range(2):
        b.trig_pulse()
        send(b, 64, azim=5 + k)
    flags = summary(b, 2)["flags"]
    assert bool(flags & regs.FLAG_OVERRUN) == (reading == "pass")
    b.verify()


@pytest.mark.parametrize("reading", ["proto", "length"])
def test_run_on_after_dropped_sweep(monkeypatch, reading):
    monkeypatch.setattr(readings, "RUN_ON_AFTER_DROP", reading)
    b = enabled_block()
    for k in range(2):
        b.trig_pulse()
        send(b, 64, azim=k)
    b.trig_pulse()
    send(b, 64, azim=2, tlast=False)  # overrun, L samples without tlast
    for k in range(3):
        b.sample(5, 5, tlast=(k == 2))
    b.stim_wait(0)
    b.trig_pulse()
    send(b, 64, azim=3)
    flags = summary(b, 2)["flags"]
    assert flags & regs.FLAG_OVERRUN
    assert bool(flags & regs.FLAG_LONG) == (reading == "length")
    b.barrier("end")
    b.apb_wait(2)
    b.read(regs.CNT_PROTO)
    b.read(regs.CNT_LENGTH)
    proto = 3 if reading == "proto" else 0
    assert b.apb_lines[-2].split()[2] == "%08x" % proto
    assert b.apb_lines[-1].split()[2] == "%08x" % (reading == "length")


def test_bank_free_after_last_read():
    # the one-beat group takes the bank freed in the last slot of the sweep
    case = cases.two_ready(1)
    assert [g.azim & 0xF for g in case.model.completed] == [0, 1, 2, 0, 1, 2]
    for detected, late in ((0, 2), (3, 5)):
        g, h = case.model.completed[detected], case.model.completed[late]
        assert (h.start.t > g.release.t).all() and (h.start.t < g.end.t).all()


def test_run_on_ended_while_disabled():
    b = enabled_block()
    b.trig_pulse()
    send(b, 64, tlast=False)         # group 0 complete at the 64th sample
    b.sample(5, 5)
    b.barrier("off")
    b.write(regs.CTRL, 0)
    b.barrier("tlast")
    b.sample(5, 5, tlast=True)       # the run ends with ENABLE clear
    b.barrier("on")
    b.write(regs.CTRL, 1)
    b.barrier("next")
    b.trig_pulse()
    send(b, 64)
    assert not summary(b, 1)["flags"] & regs.FLAG_LONG
    b.barrier("end")
    b.apb_wait(1)
    b.read(regs.CNT_LENGTH)
    assert b.apb_lines[-1].split()[2] == "00000000"
    b.verify()


def expected_read(case, addr):
    reads = [line.split() for line in case.model.apb_lines if line.startswith("R ")]
    return [int(f[2], 16) for f in reads if int(f[1], 16) == addr]


def test_stalled_sink_merges():
    case = cases.sink_merge(1)
    assert expected_read(case, regs.CNT_SUM_LOST) == [cases.MERGE_LAST - cases.MERGE_FIRST - 3]
    status = expected_read(case, regs.IRQ_STATUS)[0]
    assert status & regs.IRQ_SUM_LOST and status & regs.IRQ_OVERFLOW
    stalled = case.model.completed[cases.MERGE_FIRST:cases.MERGE_LAST + 1]
    kept = sum(g.hits for g in stalled) - sum(g.drops for g in stalled)
    assert kept == 16
    assert expected_read(case, regs.CNT_RPT_DROP) == [sum(g.drops for g in stalled)]
