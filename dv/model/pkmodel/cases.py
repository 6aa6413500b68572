# =============================================================================
# cases.py : named test cases
# =============================================================================
import math
import os

import numpy as np

from . import readings, regs, stimulus
from .case import NOISE, Case, FrontEnd, Instances
from .detector import DetectorSet
from .timing import MARGIN, P, Ambiguous

CA, GO, SO, OS, ACOSD, ACCAD, EXC = range(7)
FWD, BWD = regs.FORWARD, regs.BACKWARD


def q610(value):
    """Q6.10 code of a level offset in log2 units."""
    return int(round(value * 1024))


def q812(value):
    return int(round(value * 4096))


def offsets(ca=3.0, go=3.0, so=3.5, os_=2.5, c0=2.25, gam=2.0, edge_extra=0.5):
    """Scalar constants of both rows; the edge row is a little higher."""
    full = [ca, go, so, os_, c0, gam]
    out = {}
    for k, v in enumerate(full):
        out[regs.OFF_CA_FULL + 4 * k] = q610(v)
        out[regs.OFF_CA_FULL + regs.EDGE_DELTA + 4 * k] = q610(v + edge_extra)
    return out


def censor_tables(n, cen_full, thr_full, cen_edge, thr_edge):
    """Per-depth tables, constant over depth, for windows up to n."""
    k_half = n // 2
    out = {}
    for k in range(1, n):
        out[regs.cen_full(k)] = cen_full
    for d in range(1, n + 1):
        out[regs.thr_full(d)] = thr_full
    for k in range(1, k_half):
        out[regs.cen_edge(k)] = cen_edge
    for d in range(1, k_half + 1):
        out[regs.thr_edge(d)] = thr_edge
    return out


def acosd_tables(n):
    # censor above 1.0 log2 units of step, threshold X(1) + 2 (X(d) - X(1))
    return censor_tables(n, q610(1.0), q812(2.0), q610(1.25), q812(2.5))


def accad_tables(n):
    # censor beyond 3 deviations, threshold mean + 3 deviations
    return censor_tables(n, q812(9.0), q812(3.0), q812(12.0), q812(3.5))


def end_targets(length, n, g):
    """Targets near both sweep ends and in the middle."""
    reach = g + n // 2
    return [(1, 25), (reach - 1, 18), (length // 2, 15), (length - reach, 18),
            (length - 2, 25)]


# -----------------------------------------------------------------------------
# smoke_ca
# -----------------------------------------------------------------------------
def smoke_ca(seed):
    c = Case("smoke_ca", seed)
    c.configure(mode=CA, n=16, p=8, g=2, m=1, length=64, scalars=offsets())
    c.sync()
    for sweep in range(2):
        i, q = c.scene(64, targets=[(10 + 7 * sweep, 25), (40, 20)])
        c.sweep(i, q, azim=0x100 + sweep)
    c.sync()
    c.model.apb_wait(1)
    c.model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.SUM_SEQ, regs.SUM_CELLS,
                 regs.SUM_DETS, regs.SUM_AZIM, regs.SUM_FLAGS):
        c.model.read(addr)
    return c


# -----------------------------------------------------------------------------
# ca_family
# -----------------------------------------------------------------------------
FAMILY = [(8, 4, 0, 6), (10, 5, 1, 7), (24, 16, 2, 20), (48, 24, 4, 36), (36, 24, 3, 30)]


def ca_family(seed):
    c = Case("ca_family", seed)
    step = 0
    for n, p, g, kos in FAMILY:
        for mode in (CA, GO, SO, OS):
            length = (64, 200)[step % 2]
            m = 1 + step % 3
            sweeps = [c.scene(length, targets=end_targets(length, n, g)) for _ in range(m)]
            c.step([(sweeps, 0x200 + step)], mode=mode, n=n, p=p, g=g, kos=kos, m=m,
                   length=length, scalars=offsets(ca=2.5 + 0.25 * (step % 3)))
            step += 1
    length = 4096
    sweeps = [c.scene(length, targets=end_targets(length, 48, 4))]
    c.step([(sweeps, 0x2FF)], mode=CA, n=48, p=24, g=4, kos=36, m=1, length=length,
           scalars=offsets())
    c.model.apb_wait(len(c.model.completed) - 1)
    c.model.idle(8)
    c.model.read(regs.CNT_GROUPS)
    c.model.read(regs.CNT_SWEEPS)
    c.model.read(regs.ACT_CFG)
    return c


# -----------------------------------------------------------------------------
# integ_m
# -----------------------------------------------------------------------------
def integ_m(seed):
    c = Case("integ_m", seed)
    model = c.model
    length = 64
    # M = 1 and M = 8 in noise, Swerling 2 targets
    c.step([([c.scene(length, targets=[(5, 15), (33, 12)])], 0x300)],
           mode=CA, n=16, p=8, g=1, m=1, length=length, scalars=offsets())
    sweeps = [c.scene(length, targets=[(5, 8), (33, 6), (60, 10)], swerling=2)
              for _ in range(8)]
    c.step([(sweeps, 0x310)], mode=OS, n=16, p=8, g=1, kos=12, m=8, length=length,
           scalars=offsets())

    # M = 16: full scale, zero power and equal cells, censoring mode
    full_i, full_q = stimulus.full_scale(length)
    i = np.array(full_i)
    q = np.array(full_q)
    i[20:40] = 0
    q[20:40] = 0
    i[40:] = 1000
    q[40:] = -1000
    sweeps = [(i, q)] * 16
    c.step([(sweeps, 0x320)], mode=ACOSD, n=8, p=4, g=0, kos=6, m=16, length=length,
           tables=censor_tables(8, 0, q812(2.0), 0, q812(2.0)), scalars=offsets())

    # M = 16 below saturation, ACCAD on equal and noisy cells
    small = []
    for k in range(16):
        si, sq = c.scene(length, power=1.0e6, targets=[(30, 10)])
        si[:12] = 300
        sq[:12] = 0
        small.append((si, sq))
    c.step([(small, 0x330)], mode=ACCAD, n=8, p=4, g=0, kos=6, m=16, length=length,
           tables=accad_tables(8), scalars=offsets())

    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.SUM_FLAGS, regs.SUM_DETS, regs.CNT_PROTO,
                 regs.CNT_LENGTH, regs.CNT_OVERRUN):
        model.read(addr)
    return c


# -----------------------------------------------------------------------------
# input_errors
# -----------------------------------------------------------------------------
def input_errors(seed):
    c = Case("input_errors", seed)
    model = c.model
    rng = c.rng
    length = 64

    def samples(count, **kw):
        i, q = c.scene(length, **kw)
        return i[:count], q[:count]

    def raw(i, q, tlast_at=None, gaps=None, junk=False):
        for k in range(len(i)):
            if gaps is not None and gaps[k]:
                model.gap(int(gaps[k]))
            model.sample(int(i[k]), int(q[k]), tlast=(k == tlast_at),
                         junk=int(rng.integers(0, 4096)) if junk else None)

    # ENABLE clear: every beat dropped without counting
    model.write(regs.SWEEP_LEN, length)
    c.sync()
    model.trig_pulse()
    model.header(0x400)
    raw(*samples(length), tlast_at=length - 1)
    raw(*samples(3))
    c.sync()
    c.configure(mode=CA, n=8, p=4, g=1, m=2, length=length, scalars=offsets(), poll=False)
    c.sync()

    # samples with no open sweep
    raw(*samples(2))

    # group 0 (M = 2): header with the trigger in its own acceptance cycle,
    # a one-beat sweep, then the next header at once, junk upper lane bits
    model.header(0x401, trig=True)
    raw(*samples(1), tlast_at=0, junk=True)
    model.header(0x402, junk=0x5A5A)                  # no trigger: NO_TRIG
    i, q = samples(length)
    raw(i, q, tlast_at=length - 1, gaps=rng.integers(0, 4, length), junk=True)

    # group 1 (M = 2): short sweep ended by a header, irregular gaps
    model.trig_pulse()
    model.gap(3)
    model.header(0x410)
    i, q = samples(9)
    raw(i, q, gaps=rng.integers(0, 3, 9))
    model.header(0x411)
    i, q = samples(length)
    raw(i, q, tlast_at=length - 1, gaps=rng.integers(0, 2, length))

    # group 2 (M = 2): long first sweep, then a sweep ending exactly at L
    model.stim_wait(0)
    model.trig_pulse()
    model.header(0x420)
    i, q = samples(length)
    raw(i, q)
    raw(*samples(5), tlast_at=4)                      # LONG, one count
    model.trig_pulse()
    model.header(0x421)
    raw(*samples(length))                             # ends at L, no extras
    model.trig_pulse()

    # group 3 (M = 2): L-th sample without tlast then a header (not LONG),
    # then a short sweep by tlast
    model.stim_wait(1)
    model.header(0x430)
    raw(*samples(length))
    model.trig_pulse()
    model.header(0x431, trig=True)
    raw(*samples(20), tlast_at=19)

    # overrun: two groups fill both banks, the third header finds none. The
    # commit is copied when group 3 drains, so no group carries its tag.
    c.sync()
    c.configure(mode=CA, n=8, p=4, g=1, m=1, length=length, scalars=offsets())
    model.poll_commit_done()
    c.sync()
    model.stim_wait(3)
    for k in range(3):
        model.trig_pulse()
        model.gap(2)
        model.header(0x440 + k)
        raw(*samples(length), tlast_at=length - 1)
    # the overrun sweep is dropped whole; after the detector catches up the
    # next group carries OVERRUN
    seq = len(model.completed)
    model.stim_wait(seq - 2)
    model.trig_pulse()
    model.header(0x450)
    raw(*samples(length), tlast_at=length - 1)

    # ENABLE cleared mid-group and set again
    model.stim_wait(seq - 1)
    c.sync()
    c.configure(mode=CA, n=8, p=4, g=1, m=2, length=length, scalars=offsets())
    c.sync()
    model.trig_pulse()
    model.header(0x460)
    raw(*samples(length), tlast_at=length - 1)
    model.trig_pulse()
    model.header(0x461)
    raw(*samples(10))
    c.sync()
    c.ctrl(enable=0)
    c.sync()
    raw(*samples(length - 10), tlast_at=length - 11)  # rest of the sweep, dropped
    raw(*samples(4))                                  # dropped, not counted
    c.sync()
    c.ctrl(enable=1)
    c.sync()
    model.trig_pulse()
    model.header(0x470)
    raw(*samples(length), tlast_at=length - 1)
    model.trig_pulse()
    model.header(0x471)
    raw(*samples(length), tlast_at=length - 1)

    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_PROTO, regs.CNT_LENGTH, regs.CNT_OVERRUN,
                 regs.IRQ_STATUS, regs.CNT_SWEEPS, regs.SUM_FLAGS):
        model.read(addr)
    model.write(regs.IRQ_STATUS, 0x7F)
    model.read(regs.IRQ_STATUS)
    return c


# -----------------------------------------------------------------------------
# overrun
# -----------------------------------------------------------------------------
def overrun(seed):
    gaps = [40, 60, 30, 900, 45, 2500, 35, 50, 70, 1600, 40, 25, 3000]
    for attempt in range(20):
        try:
            return _overrun(seed, gaps)
        except Ambiguous as err:
            index = int(str(err).split("@")[1]) if "@" in str(err) else None
            if index is None:
                raise
            gaps[index] += 150
    raise RuntimeError("no unambiguous overrun schedule")


def _overrun(seed, gaps):
    c = Case("overrun", seed)
    model = c.model
    length = 128
    c.configure(mode=CA, n=16, p=8, g=2, m=1, length=length, scalars=offsets())
    c.sync()
    for k, gap in enumerate(gaps):
        i, q = c.scene(length, targets=[(k % 100 + 3, 15)])
        model.gap(gap)
        try:
            c.sweep(i, q, azim=0x500 + k, lead_gap=0)
        except Ambiguous as err:
            raise Ambiguous("%s @%d" % (err, k))
    c.sync()
    model.poll_idle()
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_OVERRUN, regs.CNT_SWEEPS, regs.CNT_PROTO,
                 regs.SUM_FLAGS, regs.IRQ_STATUS):
        model.read(addr)
    return c


# -----------------------------------------------------------------------------
# sink_stall
# -----------------------------------------------------------------------------
def sink_stall(seed):
    c = Case("sink_stall", seed, sink_ready_pct=30, stall=(1, 4))
    model = c.model
    length = 64
    c.configure(mode=CA, n=8, p=4, g=0, m=1, length=length,
                scalars=offsets(ca=0.5, edge_extra=0.0))
    c.sync()
    for k in range(8):
        i, q = c.scene(length, targets=[(3 * j + k % 3, 15) for j in range(1, 20)])
        c.group([(i, q)], azim=0x600 + k)
    c.sync()
    model.apb_wait(7)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_RPT_DROP, regs.CNT_SUM_LOST):
        model.read(addr)
    return c


# -----------------------------------------------------------------------------
# reset_defaults
# -----------------------------------------------------------------------------
def reset_defaults(seed):
    c = Case("reset_defaults", seed)
    c.ctrl(enable=1)
    c.sync()
    i, q = c.scene(regs.L_MAX, targets=[(0, 25), (2000, 20), (4095, 25)])
    c.sweep(i, q, azim=0x700)
    c.sync()
    c.model.apb_wait(0)
    c.model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.SUM_CELLS, regs.SUM_DETS, regs.SUM_FLAGS,
                 regs.hist(48), regs.hist(24), regs.ACT_CFG, regs.ACT_INTEG):
        c.model.read(addr)
    return c


# -----------------------------------------------------------------------------
# config_steps
# -----------------------------------------------------------------------------
def config_steps(seed):
    c = Case("config_steps", seed)
    model = c.model
    length = 64

    def one(azim, n, g):
        return [([c.scene(length, targets=end_targets(length, n, g))], azim)]

    c.step(one(0x800, 48, 2), mode=CA, n=48, p=24, g=2, kos=36, m=1, length=length,
           scalars=offsets())
    # (48, 24) to (16, 8) in one write
    c.step(one(0x801, 16, 2), mode=CA, n=16, p=8, g=2, kos=12)
    c.step(one(0x802, 48, 4), mode=OS, n=48, p=44, g=4, kos=48)
    c.step(one(0x803, 8, 0), mode=SO, n=8, p=4, g=0, kos=4)

    # refused writes, each read back unchanged
    model.poll_commit_done()
    good = regs.det_cfg(SO, 0, 0, 8, 4, 4)
    bad_cfgs = [regs.det_cfg(CA, 0, 2, 50, 25, 30), regs.det_cfg(CA, 0, 2, 6, 3, 3),
                regs.det_cfg(CA, 0, 2, 15, 8, 10), regs.det_cfg(CA, 0, 2, 16, 7, 12),
                regs.det_cfg(CA, 0, 2, 16, 13, 12), regs.det_cfg(CA, 0, 2, 16, 8, 7),
                regs.det_cfg(CA, 0, 2, 16, 8, 17), regs.det_cfg(CA, 0, 5, 16, 8, 12),
                regs.det_cfg(7, 0, 2, 16, 8, 12), 0]
    for word in bad_cfgs:
        assert model.write(regs.DET_CFG, word) == 1
    model.read(regs.DET_CFG)
    assert model.read(regs.DET_CFG) == good
    for m in (0, 17, 31):
        assert model.write(regs.INTEG, m) == 1
    model.read(regs.INTEG)
    for value in (0, 63, 4097, 8191):
        assert model.write(regs.SWEEP_LEN, value) == 1
    model.read(regs.SWEEP_LEN)
    for strb in (0x0, 0x1, 0x7, 0xE):
        assert model.write(regs.DET_CFG, regs.det_cfg(CA, 0, 2, 16, 8, 12), strb) == 1
        assert model.write(regs.OFF_CA_FULL, 0x1234, strb) == 1
        assert model.write(regs.CTRL, 0, strb) == 1
    model.read(regs.DET_CFG)
    model.read(regs.OFF_CA_FULL)
    model.read(regs.CTRL)
    for addr in (regs.ID, regs.STATUS, regs.ACT_CFG, regs.ACT_INTEG, regs.CNT_GROUPS,
                 regs.SUM_SEQ, regs.hist(0), regs.hist(48)):
        assert model.write(addr, 0xFFFFFFFF) == 1
        model.read(addr)
    for addr in (0x038, 0x03C, 0x058, 0x05C, 0x068, 0x09C, 0x0C0, 0x0FC, 0x100, 0x1C0,
                 0x200, 0x2C4, 0x300, 0x360, 0x380, 0x3E4, 0x4C4, 0xFFC):
        assert model.write(addr, 0x5A5A5A5A) == 1
        model.read(addr)

    # a commit while pending: shadow writes refused, a second COMMIT ignored
    c.sync()
    c.configure(mode=GO, n=24, p=12, g=1, kos=18, m=2, scalars=offsets(go=2.0), poll=False)
    assert model.write(regs.DET_CFG, regs.det_cfg(CA, 0, 2, 16, 8, 12)) == 1
    assert model.write(regs.OFF_GO_FULL, 0) == 1
    assert model.write(regs.INTEG, 3) == 1
    c.ctrl(enable=1, commit=True)
    model.read(regs.CTRL)
    model.read(regs.ACT_INTEG)
    c.sync()
    sweeps = [c.scene(length, targets=end_targets(length, 24, 1)) for _ in range(2)]
    c.group(sweeps, azim=0x810)
    c.sync()
    model.poll_commit_done()
    model.read(regs.ACT_CFG)
    model.read(regs.DET_CFG)
    # back to the widest window in one write
    c.step(one(0x820, 48, 4), mode=ACOSD, n=48, p=24, g=4, kos=36, m=1,
           tables=acosd_tables(48))
    c.step(one(0x821, 8, 0), mode=EXC, n=8, p=4, g=0, kos=8)
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    model.read(regs.CNT_GROUPS)
    model.read(regs.ACT_CFG)
    return c


# -----------------------------------------------------------------------------
# review_edges
# -----------------------------------------------------------------------------
def review_edges(seed):
    c = Case("review_edges", seed)
    length = 64
    points = [(8, 0), (16, 1), (24, 2), (48, 4), (10, 0), (48, 0)]
    modes = [(OS, FWD), (ACOSD, FWD), (ACCAD, BWD), (EXC, FWD), (ACOSD, BWD),
             (ACCAD, FWD)]
    for idx, ((n, g), (mode, direction)) in enumerate(zip(points, modes)):
        k_half = n // 2
        groups = []
        for b in range(2):
            i, q = c.scene(length, power=4.0e6, targets=[(k_half + g, 12), (length - 3, 12)])
            # low cells in the incomplete subwindow near each end
            for cell in (b, g + 1 + b, length - 1 - b, length - 2 - g - b):
                if 0 <= cell < length:
                    i[cell] = 3
                    q[cell] = 0
            groups.append(([(i, q)], 0x900 + 2 * idx + b))
        tables = acosd_tables(n) if mode == ACOSD else accad_tables(n)
        c.step(groups, settle=True, mode=mode, direction=direction, n=n, p=(n // 2 + n - 4) // 2,
               g=g, kos=(3 * n) // 4, m=1, length=length, scalars=offsets(),
               tables=tables)
    # OS at every (N, G), back to back
    for idx, (n, g) in enumerate(points):
        groups = []
        for b in range(2):
            i, q = c.scene(length, power=4.0e6)
            i[g + 1:g + 1 + n // 2] = 5
            i[length - g - 1 - n // 2:length - g - 1] = 5
            groups.append(([(i, q)], 0x980 + 2 * idx + b))
        c.step(groups, settle=True, mode=OS, n=n, p=n // 2, g=g, kos=n // 2 + 1, m=1, length=length)
    return c


# -----------------------------------------------------------------------------
# registers
# -----------------------------------------------------------------------------
def registers(seed):
    c = Case("registers", seed)
    model = c.model
    everything = sorted(regs.MAPPED)
    for addr in everything:
        model.read(addr)

    # every writable register, upper bits ignored
    for addr in regs.SCALARS + regs.TABLES:
        value = int(c.rng.integers(0, 1 << 32, dtype=np.uint64))
        assert model.write(addr, value) == 0
        model.read(addr)
    assert model.write(regs.DET_CFG, 0x80C08080 | regs.det_cfg(ACCAD, BWD, 3, 20, 14, 11)) == 0
    model.read(regs.DET_CFG)
    assert model.write(regs.INTEG, 0xFFFFFFE3) == 0
    model.read(regs.INTEG)
    assert model.write(regs.SWEEP_LEN, 0xFFFFE050) == 0
    model.read(regs.SWEEP_LEN)
    assert model.write(regs.IRQ_ENABLE, 0xFFFFFFFF) == 0
    model.read(regs.IRQ_ENABLE)
    model.write(regs.CTRL, 0xFFFFFFF9)
    model.read(regs.CTRL)
    model.write(regs.CTRL, 0)
    model.read(regs.CTRL)
    model.read(regs.ACT_CFG)
    model.read(regs.ACT_INTEG)

    # a working set, committed while idle
    length = 64
    scalars = offsets()
    c.configure(mode=CA, n=16, p=8, g=1, kos=12, m=1, length=length, scalars=scalars,
                tables=accad_tables(48), poll=False)
    model.read(regs.CTRL)
    model.read(regs.ACT_CFG)
    model.read(regs.ACT_INTEG)
    model.read(regs.IRQ_STATUS)
    model.read(regs.STATUS)
    c.sync()
    for k in range(2):
        i, q = c.scene(length, targets=[(9, 20), (30 + k, 20)])
        c.group([(i, q)], azim=0xA00 + k)
    c.sync()
    model.apb_wait(1)
    model.idle(8)
    everything = regs.COUNTERS + regs.SUMMARY + regs.HISTS + (regs.IRQ_STATUS, regs.STATUS)
    for addr in everything:
        model.read(addr)

    # W1C: clear two bits, then all
    model.write(regs.IRQ_STATUS, regs.IRQ_SWEEP_DONE | regs.IRQ_PROTO)
    model.read(regs.IRQ_STATUS)
    model.write(regs.IRQ_STATUS, 0x7F)
    model.read(regs.IRQ_STATUS)
    model.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_DONE)

    # HOLD: the readable copy stays at group 1 through group 2
    c.ctrl(hold=1)
    model.read(regs.STATUS)
    c.sync()
    i, q = c.scene(length, targets=[(50, 20)])
    c.group([(i, q)], azim=0xA10, throttle=False)
    c.sync()
    model.apb_wait(2)
    model.idle(8)
    for addr in regs.SUMMARY + (regs.hist(16), regs.hist(8), regs.CNT_SWEEPS,
                                regs.IRQ_STATUS):
        model.read(addr)
    c.ctrl(hold=0)
    c.sync()
    i, q = c.scene(length, targets=[(20, 20), (21, 20), (40, 20)])
    c.group([(i, q)], azim=0xA11, throttle=False)
    c.sync()
    model.apb_wait(3)
    model.idle(8)
    for addr in regs.SUMMARY + (regs.hist(16), regs.hist(8), regs.CNT_SWEEPS):
        model.read(addr)
    model.poll_idle()
    model.read(regs.STATUS)

    # refused reads, past the end of each table and unaligned, read as 0
    for addr in (0x03C, 0x09C, 0x100, 0x1C0, 0x2C4, 0x360, 0x3E4, 0x4C4, 0x800, 0xFFC,
                 0x009, 0x0A3, 0x206, 0x401):
        model.read(addr)
    return c


# -----------------------------------------------------------------------------
# timing_4096
# -----------------------------------------------------------------------------
def timing_4096(seed):
    c = Case("timing_4096", seed)
    c.configure(mode=CA, n=48, p=24, g=4, kos=36, m=1, length=4096, scalars=offsets())
    c.sync()
    i, q = c.scene(4096, targets=[(0, 20), (4095, 20), (1000, 15)])
    c.sweep(i, q, azim=0xB00)
    return c


# -----------------------------------------------------------------------------
# acosd_accad
# -----------------------------------------------------------------------------
def acosd_accad(seed):
    c = Case("acosd_accad", seed)
    length = 200
    scenes = [("lognormal", 0.355), ("lognormal", 0.7), ("weibull", 1.5), ("weibull", 3.0)]
    step = 0
    for n, p in ((24, 16), (36, 24)):
        for mode in (ACOSD, ACCAD):
            for direction in (FWD, BWD):
                kind, shape = scenes[step % 4]
                interferers = (4, 6, 10)[step % 3]
                cells = list(range(30, 30 + 3 * interferers, 3))
                targets = [(x, 12) for x in cells] + [(1, 15), (length - 2, 15),
                                                      (150, 8), (152, 20)]
                sweeps = [c.scene(length, kind=kind, shape=shape, targets=targets)]
                tables = acosd_tables(n) if mode == ACOSD else accad_tables(n)
                c.step([(sweeps, 0xC00 + step)], mode=mode, direction=direction, n=n, p=p,
                       g=2, kos=3 * n // 4, m=1, length=length, scalars=offsets(),
                       tables=tables)
                step += 1
    return c


# -----------------------------------------------------------------------------
# excision
# -----------------------------------------------------------------------------
def excision(seed):
    c = Case("excision", seed)
    length = 160
    points = [(8, 8, 2.25), (20, 16, 3.0)]
    for idx, (n, m, c0) in enumerate(points):
        for direction in (FWD, BWD):
            sweeps = []
            for _ in range(m):
                z = stimulus.clutter(c.rng, length, "gaussian", NOISE)
                z = stimulus.edge(z, 80, 5.0)
                i, q = stimulus.quantize(z)
                # a strong block that wholly excises a subwindow, both ends
                for cell in list(range(2, 8)) + list(range(40, 40 + n // 2 + 2)) + \
                        list(range(length - 7, length - 1)):
                    i[cell] = 60000
                sweeps.append((i, q))
            c.step([(sweeps, 0xD00 + 2 * idx + direction)], mode=EXC, direction=direction,
                   n=n, p=n // 2, g=1 + idx, kos=n // 2, m=m, length=length,
                   scalars=offsets(c0=c0, gam=1.5 + idx))
    return c


# -----------------------------------------------------------------------------
# excision_paper
# -----------------------------------------------------------------------------
# C0 of "Adaptive CFAR Processor For Nonhomogeneous Environments" (Sections
# II, V and VI) is a difference of integrated log video. There the square-law
# output x of each pulse passes a log amplifier z = a log10(x) + b with
# a = 0.8, and M such pulses are summed, so the integrated sample is
# Z = a sum(log10 x) + M b. Its spread grows with M (Section VI.C), which
# rules out a mean, and b cancels in B_E - V_G = C0. Scaling every pulse
# power by s moves Z by a M log10(s) and the block's level (1024 log2 of the
# power summed over the M sweeps) by 1024 log2(s), so the same threshold ratio
# s = 10^(C0 / (a M)) is
#     C0 code = round(1024 C0 / (a M log10 2)),
# 1196 for C0 = 2.25 at M = 8 and 797 for C0 = 3.00 at M = 16. The two
# integrators differ (sum of logs against log of the sum), so the excision
# probability at a given C0 differs from the paper's figures.
PAPER_LOG_SLOPE = 0.8
PAPER_CNR_DB = 5.0


def paper_c0(c0, m):
    return int(round(1024 * c0 / (PAPER_LOG_SLOPE * m * math.log10(2.0))))


class PaperPoint:
    """A design point of the excision paper in the block's units.

    gam and go are the full-row and edge-row excision and GO offsets for a
    false-alarm probability of 1e-3 in Gaussian noise, from `edge_far.py
    calibrate` with 60,000 groups at k4m8 and 30,000 at k10m16.
    """

    def __init__(self, name, k, m, c0, length, gam, go):
        self.name = name
        self.n = 2 * k
        self.k = k
        self.m = m
        self.c0 = paper_c0(c0, m)
        self.length = length
        self.gam = gam
        self.go = go

    def scalars(self):
        out = {}
        for delta, row in ((0, 0), (regs.EDGE_DELTA, 1)):
            out[regs.EXC_C0_FULL + delta] = self.c0
            out[regs.EXC_GAM_FULL + delta] = self.gam[row]
            out[regs.OFF_GO_FULL + delta] = self.go[row]
        return out

    def config(self, mode):
        return dict(mode=mode, n=self.n, p=self.k, kos=self.k, g=0, m=self.m,
                    length=self.length, scalars=self.scalars())


PAPER_POINTS = {
    "k4m8": PaperPoint("k4m8", 4, 8, 2.25, 96, gam=(1446, 1758), go=(1435, 1709)),
    "k10m16": PaperPoint("k10m16", 10, 16, 3.00, 200, gam=(1027, 1133), go=(1015, 1108)),
}


PAPER_BASE = 20 * 1024
PAPER_STRONG = PAPER_BASE + 10 * 1024
END_SEARCH_SEED = 5
END_SEARCH_STEPS = [0, 512, 1024, 2048, 3072, 4096, 5120, 5632, 6144, 7168, 8192]


def levels_to_iq(targets, m):
    """One sweep's I and Q such that M equal sweeps integrate to the levels."""
    targets = np.asarray(targets, dtype=np.float64)
    power = np.where(targets > 0, 2.0 ** (targets / 1024.0) / m, 0.0)
    i = np.rint(np.sqrt(power)).astype(np.int64)
    return i, np.zeros_like(i)


def excised_cells(point, targets):
    """Cells whose window has a wholly excised subwindow."""
    from .arith import levels
    from .detector import detect_sweep
    i, q = levels_to_iq(targets, point.m)
    shadow = regs.reset_shadow()
    shadow.update(point.scalars())
    shadow[regs.DET_CFG] = regs.det_cfg(EXC, FWD, 0, point.n, point.k, point.k)
    dset = DetectorSet(shadow)
    trace = []
    detect_sweep([int(v) for v in levels(point.m * (i * i + q * q))], dset, trace)
    return {r for r, entry in enumerate(trace) if entry[1]}


def excision_corners(point):
    """Levels with wholly excised subwindows at chosen cells.

    The lagging subwindow is wholly excised at the first cell after the
    start edge (a zero-power cell drags the first mean down), at a strong
    block in mid-sweep, and twice in a row around the cell after that, where
    the second strong cell only just clears the excision threshold so that
    the mean taken while excision is disabled stays low. The end of the sweep
    is a fixed-seed search for a wholly excised leading subwindow where the
    lagging one is no longer in use.
    """
    k, length = point.k, point.length
    base = [PAPER_BASE] * length
    base[1] = 0
    base[2:k + 2] = [PAPER_STRONG] * k
    middle = length // 4
    base[middle:middle + k] = [PAPER_STRONG] * k
    twice = length // 2
    base[twice:twice + k + 2] = [PAPER_STRONG] * (k + 2)
    base[twice + 1] = PAPER_BASE + point.c0 + 256
    wanted = {1, middle - 1, twice - 1, twice + 1}

    rng = np.random.default_rng(END_SEARCH_SEED)
    span = 3 * k + 2
    for _ in range(20000):
        targets = list(base)
        targets[length - span:] = [PAPER_BASE + int(rng.choice(END_SEARCH_STEPS))
                                   for _ in range(span)]
        cells = excised_cells(point, targets)
        if wanted <= cells and any(r >= length - k for r in cells):
            return targets
    raise RuntimeError("no end pattern with a wholly excised leading subwindow")


def paper_edge_scene(c, point, rising=True, length=None):
    """M sweeps of noise with the paper's clutter edge and two targets."""
    length = point.length if length is None else length
    edge = length // 2
    sweeps = []
    targets = [(length // 4, 10.0), (3 * length // 4, 10.0)]
    for _ in range(point.m):
        z = stimulus.gaussian(c.rng, length, NOISE)
        clutter = stimulus.gaussian(c.rng, length, NOISE * stimulus.db(PAPER_CNR_DB))
        if rising:
            clutter[:edge] = 0
        else:
            clutter[edge:] = 0
        z = stimulus.add_targets(z + clutter, [(cell, stimulus.target_amplitude(
            c.rng, NOISE * stimulus.db(snr))) for cell, snr in targets])
        sweeps.append(stimulus.quantize(z))
    return sweeps


def excision_paper(seed):
    c = Case("excision_paper", seed)
    for idx, point in enumerate(PAPER_POINTS.values()):
        corners = levels_to_iq(excision_corners(point), point.m)
        groups = [([corners] * point.m, 0xE00 + 4 * idx),
                  (paper_edge_scene(c, point, rising=True), 0xE01 + 4 * idx),
                  (paper_edge_scene(c, point, rising=False), 0xE02 + 4 * idx)]
        c.step(groups, **point.config(EXC))
    c.model.apb_wait(len(c.model.completed) - 1)
    c.model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.SUM_DETS, regs.ACT_CFG, regs.hist(10)):
        c.model.read(addr)
    return c


# -----------------------------------------------------------------------------
# midsweep_reprogram
# -----------------------------------------------------------------------------
def shadow_burst(model, err, n, mode, g, m, tables, scalars):
    """Write a whole detector set; every write must give pslverr = err."""
    writes = [(regs.DET_CFG, regs.det_cfg(mode, FWD, g, n, (3 * n - 8) // 4, 3 * n // 4)),
              (regs.INTEG, m)]
    writes += sorted(scalars.items()) + sorted(tables.items())
    for addr, value in writes:
        assert model.write(addr, value) == err, hex(addr)
    return writes


def midsweep_reprogram(seed):
    c = Case("midsweep_reprogram", seed, sink_ready_pct=80)
    model = c.model
    length = 128
    targets = [(3, 18), (40, 15), (41, 15), (90, 12), (126, 18)]

    def sweeps(count, **kw):
        return [c.scene(length, targets=targets, **kw) for _ in range(count)]

    model.write(regs.IRQ_ENABLE, regs.IRQ_MASK)
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=2, length=length,
                scalars=offsets(), tables=acosd_tables(48))
    c.sync()

    # group 0 integrates, then the detector runs it while the host writes a
    # whole new set into the shadow registers and reads it back
    c.group(sweeps(2), azim=0xF00)
    c.sync()
    model.idle(120)
    model.read(regs.CNT_GROUPS)
    model.read(regs.STATUS)
    written = shadow_burst(model, 0, 24, ACOSD, 1, 1, acosd_tables(24),
                           offsets(ca=1.0, os_=1.5))
    for addr, _ in written[:4] + written[-3:]:
        model.read(addr)
    model.read(regs.ACT_CFG)
    model.read(regs.ACT_INTEG)

    # group 1 opens under the old set, then COMMIT arrives mid-sweep
    c.sync()
    c.model.trig_pulse()
    c.sweep(*c.scene(length, targets=targets), azim=0xF10, trig="beat")
    i, q = c.scene(length, targets=targets)
    c.model.trig_pulse()
    c.model.gap(4)
    c.model.header(0xF11)
    for k in range(40):
        c.model.sample(int(i[k]), int(q[k]))
    c.sync()
    c.ctrl(enable=1, commit=True)
    model.read(regs.CTRL)
    model.read(regs.STATUS)
    shadow_burst(model, 1, 8, OS, 0, 3, {regs.cen_full(5): 7}, {regs.OFF_OS_FULL: 9})
    c.ctrl(enable=1, commit=True)
    model.read(regs.ACT_INTEG)
    model.read(regs.DET_CFG)
    model.read(regs.SUM_SEQ)
    c.sync()
    for k in range(40, length):
        c.model.sample(int(i[k]), int(q[k]), tlast=(k == length - 1))

    # group 2 starts after the COMMIT, so it carries the tag and the new M;
    # group 1, still waiting for the detector, keeps the old set
    model.stim_wait(0)
    i, q = c.scene(length, targets=targets)
    model.trig_pulse()
    model.gap(4)
    model.header(0xF20)
    for k in range(2):
        model.sample(int(i[k]), int(q[k]))
    model.poll_tagged()
    assert model.write(regs.OFF_CA_FULL, 0x123) == 1
    assert model.write(regs.thr_edge(4), 0x4567) == 1
    for k in range(2, length):
        model.sample(int(i[k]), int(q[k]), tlast=(k == length - 1))
    model.poll_commit_done()
    model.read(regs.ACT_CFG)
    model.read(regs.ACT_INTEG)
    model.read(regs.IRQ_STATUS)
    model.write(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)
    model.read(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)

    # group 2 runs while a third set is written and committed
    shadow_burst(model, 0, 8, OS, 0, 3, {}, offsets(os_=2.0))
    c.ctrl(enable=1, commit=True)
    c.sync()
    model.apb_wait(1)
    model.read(regs.SUM_SEQ)
    model.read(regs.hist(16))
    c.ctrl(hold=1)
    model.write(regs.IRQ_STATUS, regs.IRQ_SWEEP_DONE)
    model.read(regs.IRQ_STATUS, regs.IRQ_SWEEP_DONE)
    c.sync()
    c.group(sweeps(3), azim=0xF30)
    c.sync()
    model.apb_wait(3)
    model.read(regs.SUM_SEQ)
    model.read(regs.CNT_SWEEPS)
    model.read(regs.ACT_CFG)
    model.read(regs.IRQ_STATUS, regs.IRQ_SWEEP_DONE | regs.IRQ_COMMIT_DONE)
    c.ctrl(hold=0)

    # ENABLE and a header: cleared first, the header is dropped
    c.ctrl(enable=0)
    c.sync()
    c.group(sweeps(1), azim=0xF40, throttle=False)
    c.sync()
    c.ctrl(enable=1)
    c.sync()
    c.group(sweeps(3), azim=0xF50)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.SUM_SEQ, regs.SUM_FLAGS,
                 regs.CNT_PROTO, regs.STATUS):
        model.read(addr)
    return c


# -----------------------------------------------------------------------------
# quad_instances
# -----------------------------------------------------------------------------
# Every lane sends one sweep per trigger period and the periods are equal, so
# the trigger pulses of all four lanes fall in the same cycle. Gaps and beat
# counts per period differ only by even amounts, which keeps every run of
# beats on the same input phase in every lane.
QUAD_START = 600
QUAD_PERIOD = 1600
QUAD_PERIODS = 12
QUAD_LANES = [
    # mode, N, p, G, kos, M, L, stagger
    (CA, 48, 24, 2, 36, 1, 160, 0),
    (GO, 24, 12, 1, 18, 2, 200, 40),
    (OS, 16, 8, 0, 12, 4, 256, 80),
    (ACOSD, 36, 24, 3, 27, 3, 100, 120),
]


def quad_lane(index, seed):
    mode, n, p, g, kos, m, length, stagger = QUAD_LANES[index]
    c = Case("quad_instances", seed + 101 * index)
    model = c.model
    tables = acosd_tables(n) if mode == ACOSD else {}
    c.configure(mode=mode, n=n, p=p, g=g, kos=kos, m=m, length=length,
                scalars=offsets(ca=2.5 + 0.25 * index), tables=tables, poll=False)
    model.gap(QUAD_START)
    for period in range(QUAD_PERIODS):
        if index == 3 and period == 5:
            # reprogram between groups: the group that starts at period 6
            # takes the ACCAD set
            model.idle(int((QUAD_START + 4.5 * QUAD_PERIOD - model.apb.t.max())))
            c.configure(mode=ACCAD, direction=BWD, n=n, p=p, g=g, kos=kos, m=m,
                        tables=accad_tables(n), poll=False)
            model.read(regs.STATUS, 0x60)
        i, q = c.scene(length, targets=[(period * 7 % length, 15),
                                        (length - 1 - period % 5, 20)])
        model.trig_pulse()
        model.gap(stagger)
        model.header(0x1000 * (index + 1) + period)
        for k in range(length):
            model.sample(int(i[k]), int(q[k]), tlast=(k == length - 1))
        model.gap(QUAD_PERIOD - 1 - stagger - 2 * (length + 1))
    last = len(model.completed) - 1
    model.apb_wait(last)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_OVERRUN, regs.SUM_SEQ, regs.ACT_CFG, regs.SUM_FLAGS):
        model.read(addr)
    for g in model.completed:
        assert not g.flags & (regs.FLAG_OVERRUN | regs.FLAG_NO_TRIG), g.seq
    return c


def quad_instances(seed):
    return Instances("quad_instances", [quad_lane(k, seed) for k in range(4)],
                     watchdog=20000)


# -----------------------------------------------------------------------------
# full_scenario
# -----------------------------------------------------------------------------
CONSTANTS = os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, os.pardir,
                         "tests", "cases", "constants")
CLUTTER_TAGS = {("lognormal", 0.355): "logn0355", ("lognormal", 0.7): "logn0700",
                ("weibull", 1.5): "weib1500", ("weibull", 3.0): "weib3000"}
SCENE_SCALE = 2000.0
INTERVALS = (2400, 2700, 2550)
RANGE_GATE = 60
INTERFERER_ICR_DB = 25.0
PRIMARY_SCR_DB = 25.0


def censor_constants(mode, direction, n, p, kind, shape):
    """Per-depth tables of the committed Monte Carlo constants."""
    name = "%s_%s_n%dp%d_%s.txt" % ("acosd" if mode == ACOSD else "accad",
                                     "fwd" if direction == FWD else "bwd", n, p,
                                     CLUTTER_TAGS[(kind, shape)])
    tables = {}
    with open(os.path.join(CONSTANTS, name)) as f:
        for line in f:
            fields = line.split()
            if fields and fields[0] == "W" and int(fields[1], 16) >= regs.CEN_FULL:
                tables[int(fields[1], 16)] = int(fields[2], 16)
    return tables


def clutter_scene(c, length, kind, shape, targets=(), edge=None):
    """Amplitude-shaped clutter, an optional edge (cell, dB) and targets.

    Targets are (cell, dB above the mean clutter power), Swerling 1.
    """
    z = stimulus.clutter_amplitude(c.rng, length, kind, shape, SCENE_SCALE)
    mean_power = float(np.mean(np.abs(stimulus.clutter_amplitude(
        np.random.default_rng(0), 20000, kind, shape, SCENE_SCALE)) ** 2))
    if edge is not None:
        z = stimulus.edge(z, edge[0], edge[1])
    z = stimulus.add_targets(z, [(cell, stimulus.target_amplitude(
        c.rng, mean_power * stimulus.db(snr), 1)) for cell, snr in targets])
    return stimulus.quantize(z)


def interferers(count, cell, k, g):
    """The primary target at cell and count interferers around it."""
    near = [cell + sign * (g + 1 + j) for j in range(k) for sign in (1, -1)]
    picked = near[1:2 * count:2][:count // 2] + near[0:2 * count:2][:count - count // 2]
    return [(cell, PRIMARY_SCR_DB)] + [(x, INTERFERER_ICR_DB) for x in picked]


def full_scenario(seed):
    c = Case("full_scenario", seed, sink_ready_pct=60, watchdog=100000)
    model = c.model
    front = FrontEnd(c, INTERVALS, RANGE_GATE)
    length = 256
    mid = length // 2

    def run(kind, shape, m, groups, targets=(), edge=None):
        return [[clutter_scene(c, length, kind, shape, targets, edge) for _ in range(m)]
                for _ in range(groups)]

    steps = [
        (dict(mode=CA, n=32, p=16, g=2, kos=24, m=2, scalars=offsets(ca=2.0)),
         run("lognormal", 0.355, 2, 2, [(40, 15), (mid + 30, 20)], (mid, 10.0))),
        (dict(mode=GO, n=24, p=12, g=1, kos=18, m=1, scalars=offsets(go=2.0)),
         run("weibull", 1.5, 1, 2, [(30, 15), (mid + 20, 18)], (mid, 10.0))),
        (dict(mode=SO, n=16, p=8, g=1, kos=12, m=3, scalars=offsets(so=2.5)),
         run("lognormal", 0.7, 3, 1, [(60, 12), (61, 12)])),
        (dict(mode=OS, n=36, p=24, g=2, kos=27, m=2, scalars=offsets(os_=2.0)),
         run("weibull", 3.0, 2, 2, interferers(6, mid, 18, 2), (200, 8.0))),
    ]
    clutters = [("lognormal", 0.355), ("lognormal", 0.7), ("weibull", 1.5), ("weibull", 3.0)]
    step = 0
    for mode in (ACOSD, ACCAD):
        for count in (4, 6, 10):
            # ten interferers need N - p >= 10
            n, p = ((24, 16), (36, 24))[step % 2] if count < 10 else (36, 24)
            direction = (FWD, BWD)[(step // 2) % 2]
            kind, shape = clutters[step % 4]
            config = dict(mode=mode, direction=direction, n=n, p=p, g=2, kos=3 * n // 4, m=1,
                          scalars=offsets(), tables=censor_constants(mode, direction, n, p,
                                                                     kind, shape))
            steps.append((config, run(kind, shape, 1, 1, interferers(count, mid, n // 2, 2))))
            step += 1
    point = PAPER_POINTS["k4m8"]
    paper = dict(point.config(EXC))
    paper["length"] = length
    steps.append((paper, [paper_edge_scene(c, point, length=length)]))

    model.write(regs.IRQ_ENABLE, regs.IRQ_MASK)
    for index, (config, groups) in enumerate(steps):
        if index:
            c.sync()
        c.configure(poll=index > 0, **dict(config, length=length))
        if not index:
            c.sync()
        for number, sweeps in enumerate(groups):
            azim = 0x2000 + 0x100 * index + 0x10 * number
            for k, (i, q) in enumerate(sweeps):
                front.sweep(i, q, azim + k, beat_trigger=(index + number + k) % 5 == 4)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_OVERRUN, regs.CNT_PROTO,
                 regs.CNT_LENGTH, regs.SUM_SEQ, regs.ACT_CFG, regs.IRQ_STATUS):
        model.read(addr)
    for g in model.completed:
        assert not g.flags & (regs.FLAG_OVERRUN | regs.FLAG_NO_TRIG), g.seq
    return c


# -----------------------------------------------------------------------------
# backward_interferers
# -----------------------------------------------------------------------------
# Backward ACOSD and ACCAD at N = 36, p = 24 with six Swerling I interferers
# at ICR 35 dB in every full reference window, on the committed constants
# for lognormal sigma 0.355.
BACKWARD_ICR_DB = 35.0
BACKWARD_SCALE = 500.0
BACKWARD_MIN_SHARE = 0.9


def interferer_cells(rng, length, per_half, half):
    """Cells of per_half interferers in every half consecutive cells.

    Every run of half cells holds the same count only when the pattern
    repeats every half cells, so one random pattern is drawn per sweep.
    """
    pattern = rng.choice(half, per_half, replace=False)
    return sorted(int(start + x) for start in range(0, length, half) for x in pattern
                  if start + x < length)


def backward_interferers(seed):
    c = Case("backward_interferers", seed)
    n, p, g, length, count = 36, 24, 2, 1024, 6
    half = n // 2
    kind, shape = "lognormal", 0.355
    mean_power = float(np.mean(np.abs(stimulus.clutter_amplitude(
        np.random.default_rng(0), 20000, kind, shape, BACKWARD_SCALE)) ** 2))
    for step, mode in enumerate((ACOSD, ACCAD)):
        sweeps = []
        for _ in range(2):
            z = stimulus.clutter_amplitude(c.rng, length, kind, shape, BACKWARD_SCALE)
            cells = interferer_cells(c.rng, length, count // 2, half)
            z = stimulus.add_targets(z, [(x, stimulus.target_amplitude(
                c.rng, mean_power * stimulus.db(BACKWARD_ICR_DB), 1)) for x in cells])
            sweeps.append(stimulus.quantize(z))
        c.step([([sweep], 0x1800 + 2 * step + k) for k, sweep in enumerate(sweeps)],
               mode=mode, direction=BWD, n=n, p=p, g=g, kos=3 * n // 4, m=1, length=length,
               scalars=offsets(), tables=censor_constants(mode, BWD, n, p, kind, shape))

    # most full windows must have all six interferers censored
    reach = g + half
    for group in c.model.completed:
        depths = [d for r, (_, _, _, d, _) in enumerate(group.decisions)
                  if reach <= r <= length - 1 - reach]
        share = sum(n - d >= count for d in depths) / len(depths)
        assert share >= BACKWARD_MIN_SHARE, (group.seq, share)
    return c


# -----------------------------------------------------------------------------
# sink_merge
# -----------------------------------------------------------------------------
# The sink stalls from the first decision of group 1 to the last of group 7.
# Summaries 1 to 4 fill their queue and summaries 5, 6 and 7 merge into
# summary 4, each with a flag of its own.
MERGE_FIRST = 1
MERGE_LAST = 7


def sink_merge(seed):
    c = Case("sink_merge", seed, stall=(MERGE_FIRST, MERGE_LAST))
    model = c.model
    length = 64
    model.write(regs.IRQ_ENABLE, regs.IRQ_MASK)
    c.configure(mode=CA, n=8, p=4, g=0, m=1, length=length,
                scalars=offsets(ca=2.0, edge_extra=0.0))
    c.sync()
    for k in range(MERGE_LAST + 2):
        i, q = c.scene(length, targets=[(3 * j + k % 3, 25) for j in range(1, 21)])
        azim = 0x1100 + k
        if k == MERGE_FIRST + 4:
            c.group([(i, q)], azim=azim, trig=None)
        elif k == MERGE_FIRST + 5:
            c.group([(i[:40], q[:40])], azim=azim)
        elif k == MERGE_FIRST + 6:
            model.stim_wait(k - 2)
            c.sync()
            c.ctrl(enable=1, commit=True)
            c.sync()
            c.group([(i, q)], azim=azim)
        else:
            c.group([(i, q)], azim=azim)
    c.sync()
    model.apb_wait(MERGE_LAST + 1)
    model.idle(8)
    for addr in (regs.IRQ_STATUS, regs.CNT_SUM_LOST, regs.CNT_RPT_DROP, regs.CNT_GROUPS,
                 regs.CNT_SWEEPS, regs.CNT_PROTO, regs.CNT_LENGTH, regs.SUM_SEQ, regs.SUM_DROPS,
                 regs.SUM_FLAGS):
        model.read(addr)
    model.write(regs.IRQ_STATUS, regs.IRQ_MASK)
    model.read(regs.IRQ_STATUS)
    flags = [g.flags for g in model.completed[MERGE_FIRST + 4:MERGE_LAST + 1]]
    assert flags == [regs.FLAG_NO_TRIG, regs.FLAG_SHORT, regs.FLAG_COMMIT], flags
    return c


# -----------------------------------------------------------------------------
# apb_errors
# -----------------------------------------------------------------------------
# Addresses that are not a multiple of four are unmapped, including those
# inside a mapped word. Each write would change the word it falls in.
UNALIGNED_WRITES = [
    (0x005, 0x00000003),                       # CTRL: ENABLE and COMMIT
    (0x006, 0x00000001),
    (0x007, 0x00000001),
    (0x00E, regs.det_cfg(OS, 0, 0, 8, 4, 6)),  # DET_CFG
    (0x011, 0x00000004),                       # INTEG
    (0x015, 0x00000040),                       # SWEEP_LEN
    (0x021, 0x00001234),                       # OFF_CA_FULL
    (0x061, 0x0000007F),                       # IRQ_STATUS
    (0x066, 0x0000007F),                       # IRQ_ENABLE
    (0x107, 0x00012345),                       # CEN_FULL[1]
    (0x386, 0x00054321),                       # THR_EDGE[1]
]
UNALIGNED_READS = [0x001, 0x002, 0x003, 0x005, 0x00D, 0x062, 0x081, 0x0A2, 0x0BF,
                   0x102, 0x203, 0x401, 0x4C1]


def apb_errors(seed):
    c = Case("apb_errors", seed)
    model = c.model
    length = 64
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, length=length, scalars=offsets(),
                tables=censor_tables(16, 0x111, 0x222, 0x333, 0x444), commit=False)
    c.ctrl(enable=0, commit=True)
    model.read(regs.IRQ_STATUS)
    for addr in UNALIGNED_READS:
        model.read(addr)
    for addr, value in UNALIGNED_WRITES:
        assert model.write(addr, value) == 1
    for addr in (regs.CTRL, regs.STATUS, regs.DET_CFG, regs.INTEG, regs.SWEEP_LEN,
                 regs.OFF_CA_FULL, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.cen_full(1),
                 regs.thr_edge(1), regs.ACT_CFG, regs.ACT_INTEG):
        model.read(addr)

    # ENABLE is still clear, so this sweep is dropped
    c.sync()
    i, q = c.scene(length, targets=[(20, 20)])
    c.sweep(i, q, azim=0x1200)
    c.sync()
    model.idle(200)
    model.read(regs.CNT_GROUPS)
    model.read(regs.STATUS)

    # the same accesses with the block running
    c.ctrl(enable=1)
    c.sync()
    i, q = c.scene(length, targets=[(20, 20), (45, 20)])
    c.sweep(i, q, azim=0x1201)
    c.sync()
    for addr in UNALIGNED_READS[:4]:
        model.read(addr)
    for addr, value in UNALIGNED_WRITES[:2]:
        assert model.write(addr, value) == 1
    model.apb_wait(0)
    model.idle(8)
    for addr in (regs.CTRL, regs.CNT_GROUPS, regs.SUM_AZIM, regs.SUM_DETS, regs.ACT_CFG,
                 regs.IRQ_STATUS):
        model.read(addr)
    return c


# -----------------------------------------------------------------------------
# enable_midsweep
# -----------------------------------------------------------------------------
# ENABLE is cleared while the samples of a sweep arrive without gaps. The
# beats around the write may fall on either side of it, which changes
# nothing, because a beat is lost with the discarded group or dropped. Both
# threads leave the last decision of the previous group in the same cycle,
# so the write falls on one input phase in the first run of a pair and on
# the other in the second, and one of them has a beat accepted in the first
# cycle with ENABLE clear.
MIDSWEEP_IDLE = 60


def race_write(c, i, q, write):
    """Send one sweep without gaps and make the APB write among its beats."""
    model = c.model
    planned = model.apb.t + P["access"] - 1
    done = False
    for k in range(len(i)):
        if not done and model.stim.t.mean() + 1 >= planned.mean():
            write()
            done = True
        model.sample(int(i[k]), int(q[k]), tlast=(k == len(i) - 1))
    assert done


def enable_midsweep(seed):
    c = Case("enable_midsweep", seed)
    model = c.model
    length = 64
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, length=length, scalars=offsets())
    c.sync()
    c.group([c.scene(length, targets=[(12, 20)])], azim=0x1300)
    for run in range(4):
        m = 1 + run // 2
        if run == 2:
            c.wait_both(len(model.completed) - 1)
            c.sync()
            c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=2, length=length,
                        scalars=offsets())
        c.wait_both(len(model.completed) - 1)
        c.sync()
        model.idle(MIDSWEEP_IDLE + run % 2)
        for sweep in range(m):
            i, q = c.scene(length, targets=[(20 + run, 20)])
            model.trig_pulse()
            model.gap(3)
            model.header(0x1310 + 0x10 * run + sweep)
            if sweep < m - 1:
                for k in range(length):
                    model.sample(int(i[k]), int(q[k]), tlast=(k == length - 1))
                model.idle(2 * length + 8)
            else:
                race_write(c, i, q, lambda: c.ctrl(enable=0))
        # beats with ENABLE clear are dropped without counting
        for k in range(3):
            model.sample(100, 100, tlast=(k == 2))
        c.sync()
        c.ctrl(enable=1)
        c.sync()
        sweeps = [c.scene(length, targets=[(30 + run, 20)]) for _ in range(m)]
        c.group(sweeps, azim=0x1318 + 0x10 * run, throttle=False)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_PROTO, regs.CNT_LENGTH,
                 regs.CNT_OVERRUN, regs.SUM_SEQ, regs.SUM_AZIM, regs.SUM_FLAGS,
                 regs.IRQ_STATUS, regs.STATUS):
        model.read(addr)
    assert len(model.completed) == 5
    return c


# -----------------------------------------------------------------------------
# long_last
# -----------------------------------------------------------------------------
# A group whose last sweep runs past L is complete at its L-th sample, and
# the LONG flag of the dropped run-on goes to the next group that starts.
# Every long group completes while the detector is busy with the group
# before, so the sweep start is never measured from a run-on tlast.
def long_last(seed):
    c = Case("long_last", seed)
    model = c.model
    length = 64
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, length=length, scalars=offsets())
    c.sync()

    # group 1 ends at its 64th sample and the two samples after it are dropped
    c.sweep(*c.scene(length, targets=[(20, 20)]), azim=0x1400)
    i, q = c.scene(length + 2, targets=[(10, 20), (63, 20), (64, 25), (65, 25)])
    c.sweep(i, q, azim=0x1401)
    c.sync()
    model.apb_wait(1)
    model.idle(8)
    for addr in (regs.SUM_FLAGS, regs.CNT_LENGTH, regs.CNT_PROTO, regs.CNT_GROUPS,
                 regs.IRQ_STATUS):
        model.read(addr)
    model.write(regs.IRQ_STATUS, regs.IRQ_MASK)
    c.sync()

    # group 2, a normal sweep, carries the LONG of group 1
    c.sweep(*c.scene(length, targets=[(40, 20)]), azim=0x1402)

    # M = 2: a long first sweep, a long last sweep, then a normal group
    c.sync()
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=2, length=length, scalars=offsets())
    c.sync()
    c.group([c.scene(length + 1, targets=[(7, 20)]), c.scene(length, targets=[(52, 20)])],
            azim=0x1410)
    c.group([c.scene(length, targets=[(5, 20)]), c.scene(length + 5, targets=[(50, 20)])],
            azim=0x1420)
    c.group([c.scene(length, targets=[(9, 20)])] * 2, azim=0x1430)

    # a LONG passed on is lost with a discarded group
    c.group([c.scene(length, targets=[(11, 20)]), c.scene(length + 3, targets=[(12, 20)])],
            azim=0x1440)
    model.stim_wait(len(model.completed) - 2)
    c.sweep(*c.scene(length, targets=[(13, 20)]), azim=0x1442)
    c.sync()
    c.ctrl(enable=0)
    c.sync()
    c.sweep(*c.scene(length, targets=[(14, 20)]), azim=0x1443)
    c.sync()
    c.ctrl(enable=1)
    c.sync()
    c.group([c.scene(length, targets=[(15, 20)])] * 2, azim=0x1450, throttle=False)

    # a run past L that ends with ENABLE clear is not counted
    i, q = c.scene(length + 4, targets=[(16, 20)])
    c.model.stim_wait(len(model.completed) - 2)
    c.sweep(i[:length], q[:length], azim=0x1460, tlast=False)
    model.gap(2)
    c.sweep(i, q, azim=0x1461, trig=None, lead_gap=0, tlast=False)
    for k in range(2):
        model.sample(int(i[k]), int(q[k]))
    c.sync()
    c.ctrl(enable=0)
    c.sync()
    for k in range(2):
        model.sample(int(i[k]), int(q[k]), tlast=(k == 1))
    c.sync()
    c.ctrl(enable=1)
    c.sync()
    c.group([c.scene(length, targets=[(17, 20)])] * 2, azim=0x1470)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.SUM_FLAGS, regs.CNT_LENGTH, regs.CNT_PROTO, regs.CNT_GROUPS,
                 regs.IRQ_STATUS):
        model.read(addr)
    flags = [g.flags & regs.FLAG_LONG for g in model.completed]
    assert flags == [0, 0, regs.FLAG_LONG, regs.FLAG_LONG, 0, regs.FLAG_LONG, 0, 0, 0,
                     0], flags
    return c


# -----------------------------------------------------------------------------
# two_ready
# -----------------------------------------------------------------------------
# Group 0 is detected while group 1 completes in the other bank. After the
# last bank read of group 0 and before its last decision, a one-beat group 2
# completes in the bank just freed, so both banks are ready when group 0
# ends. Group 1 must be detected before group 2.
# Sweep start after the completing beat with the detector idle, and the
# latest queueing of a completed group after its last beat, in cycles
TWO_READY_START = 5
TWO_READY_QUEUE = 8


def two_ready(seed):
    c = Case("two_ready", seed)
    model = c.model
    length = 64
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, length=length, scalars=offsets())
    c.sync()
    for pair in range(2):
        first = len(model.completed)
        c.sweep(*c.scene(length, targets=[(10 + pair, 20)]), azim=0x1500 + 0x10 * pair)
        detected = model.completed[first]
        c.sweep(*c.scene(length, targets=[(40 + pair, 20)]), azim=0x1501 + 0x10 * pair,
                lead_gap=2)

        # the header of group 2 comes just after the bank of group 0 is free
        model.trig_pulse()
        model.gap(int((detected.release.t + MARGIN - model.stim.t).max()) + 1 + pair)
        model.header(0x1502 + 0x10 * pair)
        model.sample(30000, -30000, tlast=True)
        # with the design's own figures group 2 is queued before group 0 ends
        figures = P["ready"] + P["start"] == TWO_READY_START
        queued = model.completed[-1].complete.t + TWO_READY_QUEUE
        assert np.all((queued < detected.end.t)[figures]), (queued, detected.end.t)
        model.stim_wait(first + 2)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_OVERRUN, regs.CNT_LENGTH,
                 regs.SUM_SEQ, regs.SUM_AZIM, regs.SUM_FLAGS):
        model.read(addr)
    order = [(g.seq, g.azim) for g in model.completed]
    assert order == [(0, 0x1500), (1, 0x1501), (2, 0x1502),
                     (3, 0x1510), (4, 0x1511), (5, 0x1512)], order
    return c


# -----------------------------------------------------------------------------
# recip_depths
# -----------------------------------------------------------------------------
# Windows and depths that use the reciprocal entries 37 to 44: CA at N = 40,
# 42 and 44, and ACCAD forward at N = 48 with runs of 5 to 11 strong
# interferers, each censored, so that the depth is 48 less their count.
def recip_depths(seed):
    c = Case("recip_depths", seed)
    length = 160
    for step, n in enumerate((40, 42, 44)):
        sweeps = [c.scene(length, targets=end_targets(length, n, 2))]
        c.step([(sweeps, 0x1600 + step)], mode=CA, n=n, p=n // 2, g=2, kos=3 * n // 4, m=1,
               length=length, scalars=offsets(ca=2.0 + 0.25 * step))
    length = 256
    groups = []
    for count in range(5, 12):
        start = 40 + 2 * count
        cells = [start + 2 * j for j in range(count)]
        targets = [(x, 30) for x in cells] + [(length - 40, 15)]
        groups.append(([c.scene(length, targets=targets)], 0x1610 + count))
    c.step(groups, mode=ACCAD, direction=FWD, n=48, p=24, g=2, kos=36, m=1, length=length,
           scalars=offsets(), tables=accad_tables(48))
    depths = set()
    for g in c.model.completed[3:]:
        depths.update(d for _, _, _, d, _ in g.decisions)
    assert set(range(37, 44)) <= depths, sorted(depths)
    return c


# -----------------------------------------------------------------------------
# thr_saturation
# -----------------------------------------------------------------------------
# Offsets and factors at their largest values, so every threshold saturates
# at 0xFFFF, which no level reaches.
def thr_saturation(seed):
    c = Case("thr_saturation", seed)
    length = 96
    full = 0xFFFF
    scalars = {}
    for base in (regs.OFF_CA_FULL, regs.OFF_GO_FULL, regs.OFF_SO_FULL, regs.OFF_OS_FULL,
                 regs.EXC_GAM_FULL):
        scalars[base] = full
        scalars[base + regs.EDGE_DELTA] = full
    scalars[regs.EXC_C0_FULL] = q610(2.0)
    scalars[regs.EXC_C0_FULL + regs.EDGE_DELTA] = q610(2.0)
    steps = [(CA, FWD, {}), (GO, FWD, {}), (SO, FWD, {}), (OS, FWD, {}),
             (ACCAD, FWD, censor_tables(24, q812(9.0), 0xFFFFF, q812(12.0), 0xFFFFF)),
             (ACCAD, BWD, censor_tables(24, q812(9.0), 0xFFFFF, q812(12.0), 0xFFFFF)),
             (ACOSD, FWD, censor_tables(24, q610(1.0), 0xFFFFF, q610(1.25), 0xFFFFF)),
             (EXC, FWD, {})]
    for step, (mode, direction, tables) in enumerate(steps):
        # noise, then full scale in every other cell so that no window is flat
        i, q = c.scene(length, power=NOISE, targets=[(30, 30), (31, 30)])
        full_i, full_q = stimulus.full_scale(length)
        i[60::2] = full_i[60::2]
        q[60::2] = full_q[60::2]
        c.step([([(i, q)], 0x1700 + step)], mode=mode, direction=direction, n=24, p=16, g=1,
               kos=18, m=1, length=length, scalars=scalars, tables=tables)
    for g in c.model.completed:
        assert all(thr == 0xFFFF and not hit for hit, _, thr, _, _ in g.decisions), g.seq
    return c


# -----------------------------------------------------------------------------
# commit_idle
# -----------------------------------------------------------------------------
# A COMMIT written while a group is in flight, with no header after it, is
# copied once the detector drains, and the next group runs with the new set
# but without the COMMIT flag. Twice more a group takes the tag and is then
# discarded by clearing ENABLE with no further input. The tag returns, and the
# copy happens when the detector drains, or at once when it is already idle.
def commit_idle(seed):
    c = Case("commit_idle", seed)
    model = c.model
    length = 128
    sets = [
        dict(mode=CA, n=16, p=8, g=2, kos=12, m=1, scalars=offsets()),
        dict(mode=OS, n=24, p=12, g=1, kos=18, m=2, scalars=offsets(os_=2.0)),
        dict(mode=GO, n=16, p=8, g=0, kos=12, m=3, scalars=offsets(go=2.5)),
        dict(mode=ACOSD, n=16, p=10, g=1, kos=12, m=1, scalars=offsets(),
             tables=acosd_tables(16)),
    ]

    def sweeps(count):
        return [c.scene(length, targets=[(4, 20), (40, 15), (90, 18), (125, 20)])
                for _ in range(count)]

    def clear_commit_done():
        model.write(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)
        model.read(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)

    def pending_commit(config):
        """Write a set and COMMIT while a group is in flight."""
        clear_commit_done()
        c.configure(poll=False, **config)
        for addr in (regs.CTRL, regs.STATUS, regs.ACT_CFG, regs.ACT_INTEG):
            model.read(addr)
        model.read(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)
        assert model.write(regs.DET_CFG, regs.det_cfg(CA, FWD, 2, 16, 8, 12)) == 1
        assert model.write(regs.OFF_OS_FULL, 0x155) == 1

    def tagged_open(azim):
        """A group opens with the tag and stays open."""
        i, q = sweeps(1)[0]
        model.trig_pulse()
        model.gap(4)
        model.header(azim)
        for k in range(10):
            model.sample(int(i[k]), int(q[k]))
        c.sync()
        model.poll_tagged()
        model.read(regs.ACT_INTEG)

    def copied(config):
        """Poll until the copy, then check the new set and the shadow port."""
        model.poll_commit_done()
        for addr in (regs.CTRL, regs.STATUS, regs.ACT_CFG, regs.ACT_INTEG, regs.IRQ_STATUS,
                     regs.CNT_SWEEPS):
            model.read(addr)
        word = regs.det_cfg(config["mode"], FWD, config["g"], config["n"], config["p"],
                            config["kos"])
        assert model.write(regs.DET_CFG, word) == 0
        assert model.write(regs.OFF_CA_FULL, config["scalars"][regs.OFF_CA_FULL]) == 0
        model.read(regs.DET_CFG)

    model.write(regs.IRQ_ENABLE, regs.IRQ_MASK)
    c.configure(length=length, **sets[0])
    c.sync()

    # the detector drains group 0 and nothing follows
    c.group(sweeps(1), azim=0x1800)
    c.sync()
    pending_commit(sets[1])
    copied(sets[1])
    c.sync()
    c.group(sweeps(2), azim=0x1810)
    c.sync()

    # the tagged group is discarded while group 1 is still being detected
    pending_commit(sets[2])
    c.sync()
    tagged_open(0x1820)
    c.ctrl(enable=0)
    model.read(regs.STATUS)
    model.read(regs.CTRL)
    assert model.write(regs.OFF_GO_FULL, 0) == 1
    copied(sets[2])
    c.ctrl(enable=1)
    c.sync()
    c.group(sweeps(3), azim=0x1830)
    c.sync()

    # the tagged group is discarded after group 2 has drained
    pending_commit(sets[3])
    c.sync()
    tagged_open(0x1840)
    model.apb_wait(2)
    model.read(regs.STATUS)
    model.read(regs.ACT_CFG)
    c.ctrl(enable=0)
    copied(sets[3])
    c.ctrl(enable=1)
    c.sync()
    c.group(sweeps(1), azim=0x1850)
    c.sync()
    model.apb_wait(3)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_PROTO, regs.SUM_SEQ,
                 regs.SUM_FLAGS, regs.ACT_CFG, regs.IRQ_STATUS, regs.STATUS, regs.CTRL):
        model.read(addr)
    got = [(g.azim, g.m, g.dset.mode, g.flags & regs.FLAG_COMMIT) for g in model.completed]
    assert got == [(0x1800, 1, CA, 0), (0x1810, 2, OS, 0), (0x1830, 3, GO, 0),
                   (0x1850, 1, ACOSD, 0)], got
    assert all(c.copy is c.idle for c in model.commits[1:])
    return c


# -----------------------------------------------------------------------------
# dropped_tail
# -----------------------------------------------------------------------------
# Sweeps dropped by overrun and by ENABLE clear at their first header still
# end at tlast or at their L-th sample. Beats after that end and before the
# next header have no open sweep, so each counts in CNT_PROTO once ENABLE is
# set. A dropped sweep counts no length error of its own. The counters are
# read after every step, and a group after each overrun carries OVERRUN.
def dropped_tail(seed):
    c = Case("dropped_tail", seed)
    model = c.model
    length = 64
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, length=length, scalars=offsets())
    c.sync()

    def raw(count, tlast_at=None):
        i, q = c.scene(count)
        for k in range(count):
            model.sample(int(i[k]), int(q[k]), tlast=(k == tlast_at))

    def header(azim):
        model.trig_pulse()
        model.gap(2)
        model.header(azim)

    def counters():
        c.sync()
        model.idle(16)
        for addr in (regs.CNT_PROTO, regs.CNT_LENGTH, regs.CNT_OVERRUN):
            model.read(addr)

    def set_enable(enable):
        c.sync()
        c.ctrl(enable=enable)
        c.sync()

    def overrun(azim):
        """Two groups hold both banks, then a header finds none."""
        first = len(model.completed)
        if first:
            model.stim_wait(first - 1)
        c.sweep(*c.scene(length, targets=[(20, 20)]), azim=azim)
        c.sweep(*c.scene(length, targets=[(40, 20)]), azim=azim + 1, lead_gap=2)
        header(azim + 2)
        return first

    # overrun, tlast at the 20th sample, then three strays
    first = overrun(0x1900)
    raw(20, tlast_at=19)
    model.gap(6)
    raw(3, tlast_at=2)
    model.stim_wait(first)
    c.sweep(*c.scene(length, targets=[(30, 20)]), azim=0x1903)
    counters()

    # ENABLE clear at the header and set again within the sweep, which stays
    # dropped up to its tlast at the 24th sample, then two strays
    set_enable(0)
    header(0x1910)
    raw(10)
    set_enable(1)
    raw(14, tlast_at=13)
    raw(2)
    counters()

    # ENABLE set after the tlast of a disabled sweep, then three strays and a
    # normal group
    set_enable(0)
    header(0x1920)
    raw(30, tlast_at=29)
    set_enable(1)
    raw(3)
    c.group([c.scene(length, targets=[(50, 20)])], azim=0x1921)
    counters()

    # overrun that reaches L without tlast, then three beats up to a tlast
    first = overrun(0x1930)
    raw(length)
    raw(3, tlast_at=2)
    model.stim_wait(first)
    c.sweep(*c.scene(length, targets=[(35, 20)]), azim=0x1933)
    counters()

    # ENABLE clear at the header of a sweep that reaches L without tlast,
    # set again, then two beats up to a tlast and a normal group
    set_enable(0)
    header(0x1940)
    raw(length)
    set_enable(1)
    raw(2, tlast_at=1)
    c.group([c.scene(length, targets=[(45, 20)])], azim=0x1941)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    for addr in (regs.CNT_GROUPS, regs.CNT_SWEEPS, regs.CNT_PROTO, regs.CNT_LENGTH,
                 regs.CNT_OVERRUN, regs.SUM_AZIM, regs.SUM_FLAGS, regs.IRQ_STATUS):
        model.read(addr)
    got = [(g.azim, g.flags) for g in model.completed]
    assert got == [(0x1900, 0), (0x1901, 0), (0x1903, regs.FLAG_OVERRUN), (0x1921, 0),
                   (0x1930, 0), (0x1931, 0), (0x1933, regs.FLAG_OVERRUN), (0x1941, 0)] or \
        readings.RUN_ON_AFTER_DROP != "proto", got
    return c


# -----------------------------------------------------------------------------
# Clutter map return
# -----------------------------------------------------------------------------
CMAP_CFAR, CMAP_MAX, CMAP_MAP = regs.CMAP_CFAR, regs.CMAP_MAX, regs.CMAP_MAP


def map_plan_source(c, plan):
    """Map return of each group, from a plan of azimuth tag to validity.

    Thresholds sit on, just above and just below both the CFAR threshold and
    the cell level, at the ends of the code range, or anywhere, so that every
    choice and compare outcome occurs. A group whose azimuth is not in the
    plan gets no return at all.
    """
    def source(g, cfar):
        if g.azim not in plan:
            return None
        valid = int(plan[g.azim])
        return [(valid, map_threshold(c, x0, thr)) for hit, x0, thr, depth in cfar]
    return source


def map_threshold(c, x0, thr):
    pick = int(c.rng.integers(0, 10))
    value = (thr, thr + 1, thr - 1, x0, x0 - 1, x0 + 1, 0xFFFF, 0,
             int(c.rng.integers(0, 1 << 16)), thr + 0x400)[pick]
    return min(max(value, 0), 0xFFFF)


def cmap_modes(seed):
    c = Case("cmap_modes", seed)
    model = c.model
    length = 64
    targets = [(2, 20), (20, 14), (33, 9), (45, 18), (62, 20)]
    plan = {0x500: 1, 0x501: 1, 0x510: 1, 0x511: 0, 0x512: 1, 0x520: 1, 0x521: 0,
            0x522: 1, 0x530: 1, 0x531: 1, 0x532: 1, 0x540: 1, 0x541: 1, 0x550: 1,
            0x551: 0}
    model.map_source = map_plan_source(c, plan)

    def groups(azims, m=1):
        return [([c.scene(length, targets=targets) for _ in range(m)], azim) for azim in azims]

    # CFAR alone, with and without a return, then each map mode
    c.step(groups([0x500, 0x501, 0x502]), mode=CA, n=16, p=8, g=2, kos=12, m=1, length=length,
           scalars=offsets(), cmap=CMAP_CFAR)
    c.step(groups([0x510, 0x511, 0x512]), mode=CA, n=16, p=8, g=2, kos=12, m=1,
           cmap=CMAP_MAX)
    c.step(groups([0x520, 0x521, 0x522], m=2), mode=OS, n=16, p=8, g=1, kos=12, m=2,
           cmap=CMAP_MAP)

    # CMAP_MODE 3 is refused and leaves both sets as they were
    model.poll_commit_done()
    assert model.write(regs.DET_CFG, regs.det_cfg(CA, FWD, 2, 16, 8, 12, 3)) == 1
    model.read(regs.DET_CFG)
    model.read(regs.ACT_CFG)

    # the longest threshold chain and excision under the map
    c.step(groups([0x540, 0x541]), mode=ACCAD, direction=BWD, n=16, p=10, g=2, kos=12, m=1,
           tables=accad_tables(16), cmap=CMAP_MAP)
    c.step(groups([0x550, 0x551]), mode=EXC, n=16, p=8, g=0, kos=12, m=1, cmap=CMAP_MAX)

    # COMMIT of a new mode while the detector runs a group under the old one
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, cmap=CMAP_MAP)
    c.sync()
    c.group(groups([0x530])[0][0], azim=0x530)
    c.sync()
    c.configure(mode=CA, n=16, p=8, g=2, kos=12, m=1, cmap=CMAP_MAX)
    model.read(regs.STATUS)
    model.read(regs.DET_CFG)
    model.read(regs.ACT_CFG)
    c.sync()
    for azim in (0x531, 0x532):
        c.group(groups([azim])[0][0], azim=azim)
    c.sync()
    model.apb_wait(len(model.completed) - 1)
    model.idle(8)
    model.read(regs.ACT_CFG)
    model.read(regs.CNT_SWEEPS)
    return c


# -----------------------------------------------------------------------------
# cmap_idle_valid
# -----------------------------------------------------------------------------
# The responder holds map_valid high in every cycle that is not a return
# cycle, from reset on, and answers the return cycles with a valid bit and a
# threshold drawn per cell.
def cmap_idle_valid(seed):
    c = Case("cmap_idle_valid", seed)
    c.params["map_idle_valid"] = 1
    length = 64

    def source(g, cfar):
        return [(int(c.rng.random() < 0.75), map_threshold(c, x0, thr))
                for hit, x0, thr, depth in cfar]

    c.model.map_source = source
    targets = [(2, 20), (20, 14), (33, 9), (45, 18), (62, 20)]
    c.step([([c.scene(length, targets=targets)], 0x590)], mode=CA, n=16, p=8, g=2, kos=12,
           m=1, length=length, scalars=offsets(), cmap=CMAP_MAP)
    decisions = c.model.completed[0].decisions
    assert {d[4] for d in decisions} == {0, 1}
    return c


CASES = {
    "smoke_ca": smoke_ca,
    "ca_family": ca_family,
    "integ_m": integ_m,
    "input_errors": input_errors,
    "overrun": overrun,
    "sink_stall": sink_stall,
    "reset_defaults": reset_defaults,
    "config_steps": config_steps,
    "review_edges": review_edges,
    "registers": registers,
    "timing_4096": timing_4096,
    "acosd_accad": acosd_accad,
    "excision": excision,
    "excision_paper": excision_paper,
    "midsweep_reprogram": midsweep_reprogram,
    "quad_instances": quad_instances,
    "full_scenario": full_scenario,
    "backward_interferers": backward_interferers,
    "sink_merge": sink_merge,
    "apb_errors": apb_errors,
    "enable_midsweep": enable_midsweep,
    "long_last": long_last,
    "two_ready": two_ready,
    "recip_depths": recip_depths,
    "thr_saturation": thr_saturation,
    "commit_idle": commit_idle,
    "dropped_tail": dropped_tail,
    "cmap_modes": cmap_modes,
    "cmap_idle_valid": cmap_idle_valid,
}
