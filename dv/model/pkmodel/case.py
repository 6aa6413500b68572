# =============================================================================
# case.py : test case builder and file writer
# =============================================================================
import os

import numpy as np

from . import regs, stimulus
from .block import Block

NOISE = 2.0e6
CTRL_ENABLE = 1
CTRL_COMMIT = 2
CTRL_HOLD = 4


class Case:
    def __init__(self, name, seed, sink_ready_pct=100, watchdog=60000,
                 stall=None):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.params = {"seed": seed, "sink_ready_pct": sink_ready_pct,
                       "watchdog": watchdog, "instances": 1}
        if stall is not None:
            self.params["sink_stall_from"] = stall[0]
            self.params["sink_stall_until"] = stall[1]
        self.model = Block(sink_ready_pct, stall)
        self.labels = 0
        self.hold = 0
        self.enabled = 0

    # -------------------------------------------------------------------------
    # Synchronization
    # -------------------------------------------------------------------------
    def sync(self, tag="s"):
        self.labels += 1
        label = "%s%d" % (tag, self.labels)
        self.model.barrier(label)
        return label

    def wait_both(self, seq):
        """Both threads wait for the last decision of a group."""
        self.model.stim_wait(seq)
        self.model.apb_wait(seq)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def ctrl(self, enable=None, commit=False, hold=None):
        if enable is not None:
            self.enabled = enable
        if hold is not None:
            self.hold = hold
        value = (CTRL_ENABLE if self.enabled else 0) | (CTRL_HOLD if self.hold else 0)
        if commit:
            value |= CTRL_COMMIT
        return self.model.write(regs.CTRL, value)

    def configure(self, mode=regs.CA, n=48, p=None, kos=None, g=2,
                  direction=regs.FORWARD, m=None, scalars=None, tables=None,
                  length=None, commit=True, poll=True, settle=False,
                  cmap=regs.CMAP_CFAR):
        """Write a shadow set (and SWEEP_LEN), then request a commit."""
        model = self.model
        if poll:
            model.poll_commit_done()
        word = regs.det_cfg(mode, direction, g, n, p, kos, cmap)
        assert model.write(regs.DET_CFG, word) == 0
        if m is not None:
            assert model.write(regs.INTEG, m) == 0
        for addr, value in sorted((scalars or {}).items()):
            assert model.write(addr, value) == 0
        for addr, value in sorted((tables or {}).items()):
            assert model.write(addr, value) == 0
        if length is not None:
            assert model.write(regs.SWEEP_LEN, length) == 0
        if settle:
            model.poll_idle()
        if commit:
            self.ctrl(enable=1, commit=True)

    # -------------------------------------------------------------------------
    # Input
    # -------------------------------------------------------------------------
    def sweep(self, i, q, azim=0, trig="pulse", lead_gap=4, tlast=True,
              gaps=None, junk=None):
        """One header and its samples. trig is 'pulse', 'beat' or None."""
        model = self.model
        if trig == "pulse":
            model.trig_pulse()
            model.gap(2)
        model.gap(lead_gap)
        model.header(azim, trig=(trig == "beat"))
        count = len(i)
        for k in range(count):
            if gaps is not None and gaps[k]:
                model.gap(int(gaps[k]))
            last = tlast and k == count - 1
            model.sample(int(i[k]), int(q[k]), tlast=last,
                         junk=None if junk is None else int(junk[k]))

    def noise_sweep(self, length, power=2.0e6, kind="gaussian", shape=None,
                    targets=(), edge=None):
        z = stimulus.clutter(self.rng, length, kind, power, shape)
        if edge is not None:
            z = stimulus.edge(z, edge[0], edge[1])
        z = stimulus.add_targets(z, [(c, stimulus.target_amplitude(self.rng, p, s))
                                     for c, p, s in targets])
        return stimulus.quantize(z)

    def group(self, sweeps, azim=0, gap=20, throttle=True, **kw):
        """Send a list of (i, q) sweeps as one group.

        With throttle set, the driver first waits for the last decision of
        the group two before, so that a bank is always free.
        """
        seq = len(self.model.completed)
        if throttle and seq >= 2 and self.model.group is None:
            self.model.stim_wait(seq - 2)
        for k, (i, q) in enumerate(sweeps):
            self.sweep(i, q, azim=azim + k, lead_gap=gap, **kw)

    def scene(self, length, kind="gaussian", power=NOISE, shape=None,
              targets=(), edge=None, swerling=0):
        """Noise or clutter plus targets given as (cell, SNR in dB)."""
        return self.noise_sweep(length, power, kind, shape,
                                [(cell, power * stimulus.db(snr), swerling)
                                 for cell, snr in targets], edge)

    def step(self, groups, **config):
        """Commit a configuration, then send its groups."""
        self.configure(**config)
        self.sync("c")
        for sweeps, azim in groups:
            self.group(sweeps, azim=azim)
        self.sync("d")

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    def write(self, outdir):
        self.model.verify()
        self.model.end()
        os.makedirs(outdir, exist_ok=True)

        def dump(name, lines, header=None):
            with open(os.path.join(outdir, name), "w") as f:
                if header:
                    f.write("# %s\n" % header)
                for line in lines:
                    f.write(line + "\n")

        dump("params.txt", ["%s %d" % kv for kv in self.params.items()],
             "case %s" % self.name)
        dump("stim.txt", self.model.stim_lines)
        dump("apb.txt", self.model.apb_lines)
        dump("dec_exp.txt", self.model.dec_lines)
        dump("rpt_exp.txt", self.model.rpt_lines)
        dump("tap_exp.txt", self.model.tap_lines())
        dump("map.txt", self.model.map_lines)


class Instances:
    """Several cases on one clock and one time base, one file set each."""

    def __init__(self, name, lanes, sink_ready_pct=100, watchdog=60000):
        self.name = name
        self.lanes = lanes
        self.params = dict(lanes[0].params, sink_ready_pct=sink_ready_pct,
                           watchdog=watchdog, instances=len(lanes))

    def write(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "params.txt"), "w") as f:
            f.write("# case %s\n" % self.name)
            for kv in self.params.items():
                f.write("%s %d\n" % kv)
        for index, lane in enumerate(self.lanes):
            lane.model.verify()
            lane.model.end()
            model = lane.model
            for base, lines in (("stim", model.stim_lines), ("apb", model.apb_lines),
                                ("dec_exp", model.dec_lines), ("rpt_exp", model.rpt_lines),
                                ("tap_exp", model.tap_lines()), ("map", model.map_lines)):
                with open(os.path.join(outdir, "%s%d.txt" % (base, index)), "w") as f:
                    for line in lines:
                        f.write(line + "\n")


class FrontEnd:
    """Radar front end: trigger, range gate, samples and dead time.

    Repetition intervals follow a stagger pattern. The dead time of a sweep
    is sent before the next trigger, so that a barrier placed between sweeps
    leaves the other thread the whole dead time.
    """

    def __init__(self, case, intervals, gate):
        self.case = case
        self.intervals = intervals
        self.gate = gate
        self.count = 0
        self.dead = 0

    def sweep(self, i, q, azim, beat_trigger=False):
        model = self.case.model
        model.gap(self.dead)
        if beat_trigger:
            model.gap(self.gate)
            model.header(azim, trig=True)
        else:
            model.trig_pulse()
            model.gap(self.gate - 1)
            model.header(azim)
        for k in range(len(i)):
            model.sample(int(i[k]), int(q[k]), tlast=(k == len(i) - 1))
        interval = self.intervals[self.count % len(self.intervals)]
        self.count += 1
        self.dead = interval - self.gate - 2 * (len(i) + 1)
        assert self.dead > 0, "sweep longer than its repetition interval"
