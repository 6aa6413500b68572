# =============================================================================
# block.py : transaction-level model of the whole detector block
# =============================================================================
from . import readings, regs
from .arith import POW_MAX, levels
from .detector import DetectorSet, combine_map, detect_sweep
from .report import ReportQueues
from .timing import P, SLOT, Ambiguous, Thread, barrier, before, order



class History:
    """Values written by one thread and sampled by another."""

    def __init__(self, initial):
        self.initial = initial
        self.entries = []

    def add(self, event, value):
        current = self.entries[-1][1] if self.entries else self.initial
        if value != current:
            self.entries.append((event, value))

    def at(self, event, ignore=None):
        value = self.initial
        for source, v in self.entries:
            if source is ignore:
                continue
            if order(source, event) < 0:
                value = v
            else:
                break
        return value


class Group:
    def __init__(self, **fields):
        self.seq = None
        self.flags = 0
        self.drops = 0
        self.sweeps = 0
        self.discarded = False
        self.free_event = None
        self.blind = []
        self.release = None
        self.start_det = None
        self.end = None
        self.__dict__.update(fields)


class Commit:
    def __init__(self, request, snapshot, previous):
        self.request = request
        self.snapshot = snapshot
        self.previous = previous
        self.group = None
        self.tags = []
        self.copy = None
        self.since = request
        self.idle = None


def pack_iq(i, q, junk=None):
    """Pack one sample. Lane bits above the 18-bit value are sign or junk."""
    if junk is None:
        upper_i = 0x3F if i < 0 else 0
        upper_q = 0x3F if q < 0 else 0
    else:
        upper_i = junk & 0x3F
        upper_q = (junk >> 6) & 0x3F
    lane_i = (i & 0x3FFFF) | (upper_i << 18)
    lane_q = (q & 0x3FFFF) | (upper_q << 18)
    return lane_i | (lane_q << 24)


class Block:
    def __init__(self, sink_ready_pct=100, stall=None):
        self.stim = Thread("stim")
        self.apb = Thread("apb")
        self.det = Thread("det")
        self.queue = Thread("queue")
        self.copier = Thread("copy")
        self.last = {"stim": None, "apb": None}
        self.in_run = False
        self.backpressure = sink_ready_pct < 100
        self.stall = stall
        self.stall_queues = None
        self.stall_records = 0
        self.stall_release = None

        # registers
        self.shadow = regs.reset_shadow()
        self.next_set = dict(self.shadow)
        self.active = History(dict(self.shadow))
        self.enable = History(0)
        self.hold = History(0)
        self.length = History(regs.L_MAX)
        self.irq_enable = History(0)
        self.irq_events = []
        self.irq_clears = []
        self.counts = {a: [] for a in regs.COUNTERS}
        self.commits = []
        self.discarding = None

        # ingest
        self.trig_count = 0
        self.last_trig = -1
        self.trig_since_header = False
        self.group = None
        self.sweep_open = False
        self.pos = 0
        self.drop = None
        self.drop_pos = 0
        self.drop_len = 0
        self.long_count = 0
        self.long_group = None
        self.held_flags = 0
        self.observed = []
        self.groups = []
        self.completed = []

        # outputs
        self.stim_lines = []
        self.apb_lines = []
        self.dec_lines = []
        self.rpt_lines = []
        self.map_lines = []

        # clutter map return: a callable taking a completed group and its CFAR
        # decisions and giving (valid, threshold) for each cell, or None
        self.map_source = None
        self.sweeps = []

    # -------------------------------------------------------------------------
    # Event bookkeeping
    # -------------------------------------------------------------------------
    def _event(self, thread, what):
        e = thread.event(what)
        other = "apb" if thread.name == "stim" else "stim"
        seen = self.last[other]
        if seen is not None and before(e, seen):
            raise Ambiguous("%r written after %r but happens earlier" % (e, seen))
        self.last[thread.name] = e
        self._settle(e)
        return e

    def _observe(self, event, outcome):
        """Outcome of an event that depends on another thread's history.

        The outcome is taken now and taken again by verify() once every
        event is known, so that an event written later that changes it (or
        is unordered with it) is caught.
        """
        value = outcome()
        self.observed.append((event, value, outcome))
        return value

    def verify(self):
        for event, value, outcome in self.observed:
            if outcome() != value:
                raise Ambiguous("outcome at %r changed by a later event" % event)
        for c in self.commits:
            if c.idle is None or c.copy is not c.idle:
                continue
            for g in self.groups:
                if g.start is c.since or order(g.start, c.since) < 0:
                    continue
                if order(c.idle, g.start) > 0:
                    raise Ambiguous("%r starts before the idle copy %r" % (g.start, c.idle))

    def _commits_before(self, e):
        return tuple(k for k, c in enumerate(self.commits) if order(c.request, e) < 0)

    def _count(self, addr, event):
        self.counts[addr].append(event)

    def _irq(self, bits, event):
        self.irq_events.append((bits, event))

    def pending_at(self, event):
        """Commit record pending at an event, or None."""
        for c in self.commits:
            if c.copy is c.request or c.request is event:
                continue
            if order(c.request, event) > 0:
                continue
            copy = self._copy_event(c)
            if copy is None or order(copy, event) > 0:
                return c
        return None

    # -------------------------------------------------------------------------
    # Copy of a commit that no group has tagged
    # -------------------------------------------------------------------------
    # It happens once the detector is idle and both banks are free, unless a
    # group starts first and takes the tag. Its time is known when every
    # group in flight at the request, or at the discard that returned the
    # tag, has ended or been discarded. Only the newest commit can still be
    # pending, because a COMMIT write while one is pending has no effect.
    def _idle_event(self, c):
        if c.idle is not None:
            return c.idle
        since = c.since
        ends = []
        for g in self.groups:
            if g.start is since or order(g.start, since) > 0:
                continue
            done = g.free_event if g.discarded else g.end
            if done is since:
                continue
            if done is None:
                return None
            if order(done, since) > 0:
                ends.append(done)
        copier = self.copier
        copier.join(since, 1)
        for done in ends:
            copier.join(done)
        copier.advance(P["idle"])
        c.idle = copier.event("idle copy")
        return c.idle

    def _copy_event(self, c):
        if c.copy is not None:
            return c.copy
        if c.group is not None:
            return None
        return self._idle_event(c)

    def _apply_idle(self, c, idle):
        c.copy = idle
        self.next_set = dict(c.snapshot)
        self.active.add(idle, dict(c.snapshot))
        self._irq(regs.IRQ_COMMIT_DONE, idle)

    def _settle(self, e):
        """Apply an idle copy that certainly happens before e."""
        if not self.commits:
            return
        c = self.commits[-1]
        if c.copy is not None or c.group is not None:
            return
        idle = self._idle_event(c)
        if idle is not None and before(idle, e):
            self._apply_idle(c, idle)

    # -------------------------------------------------------------------------
    # Input driver
    # -------------------------------------------------------------------------
    def _beat_event(self, what):
        if self.in_run:
            self.stim.advance(1)
        else:
            self.stim.advance(P["slip"])
        e = self._event(self.stim, what)
        self.stim.advance(1)
        self.in_run = True
        return e

    def _trigger(self):
        index = self.trig_count
        self.trig_count += 1
        self.last_trig = index
        self.trig_since_header = True
        return index

    def trig_pulse(self):
        self.in_run = False
        self._event(self.stim, "trig")
        self.stim.advance(1)
        self._trigger()
        self.stim_lines.append("T")

    def gap(self, cycles):
        if cycles <= 0:
            return
        self.in_run = False
        self.stim.advance(cycles)
        self.stim_lines.append("G %d" % cycles)

    def header(self, azim, trig=False, junk=0):
        data = (azim & 0xFFFF) | ((junk & 0xFFFFFFFF) << 16)
        self.stim_lines.append("S 1 0 %d %012x" % (int(trig), data))
        e = self._beat_event("header")
        if trig:
            self._trigger()
        enabled = self.enable.at(e)
        no_trig = not self.trig_since_header
        self.trig_since_header = False

        if self.drop == "long":
            self._finish_long(e)
        self.drop = None
        if self.group is not None and self.sweep_open:
            self.group.flags |= regs.FLAG_SHORT
            self._count(regs.CNT_LENGTH, e)
            self._irq(regs.IRQ_LENGTH, e)
            self._end_sweep(e)

        self._observe(e, lambda: (self.enable.at(e), self.length.at(e),
                                  self._commits_before(e)))
        if not enabled:
            self._drop_sweep(e)
            return
        overrun = self.group is None and not self._bank_free(e)
        if no_trig and not (overrun and readings.NO_TRIG_ON_OVERRUN == "silent"):
            self._count(regs.CNT_PROTO, e)
            self._irq(regs.IRQ_PROTO, e)

        if self.group is not None:
            self.group.flags |= regs.FLAG_NO_TRIG if no_trig else 0
            self.sweep_open = True
            self.pos = 0
            return

        if overrun:
            self._count(regs.CNT_OVERRUN, e)
            self._irq(regs.IRQ_OVERRUN, e)
            self.held_flags |= regs.FLAG_OVERRUN
            self._drop_sweep(e)
            return

        # group start
        length = self.length.at(e)
        commit = None
        last = self.commits[-1] if self.commits else None
        if last is not None and last.copy is None and last.group is None \
                and order(last.request, e) < 0:
            idle = self._idle_event(last)
            if idle is not None and order(idle, e) < 0:
                self._apply_idle(last, idle)
            else:
                commit = last
        tagged = commit is not None
        if tagged:
            self.next_set = dict(commit.snapshot)
        m = self.next_set[regs.INTEG]
        g = Group(start=e, length=length, m=m, tag=commit if tagged else None,
                  dset=DetectorSet(self.next_set), trig=self.last_trig,
                  azim=azim & 0xFFFF, power=[0] * length)
        if tagged:
            commit.group = g
            commit.tags.append(g)
            g.flags |= regs.FLAG_COMMIT
        g.held = self.held_flags
        g.flags |= self.held_flags
        self.held_flags = 0
        if no_trig:
            g.flags |= regs.FLAG_NO_TRIG
        self.groups.append(g)
        self.group = g
        self.sweep_open = True
        self.pos = 0

    def _drop_sweep(self, e):
        self.drop = "sweep"
        self.drop_pos = 0
        self.drop_len = self.length.at(e)

    def _bank_free(self, e):
        return self._observe(e, lambda: self._banks_free_at(e))

    def _banks_free_at(self, e):
        busy = 0
        for g in self.groups:
            if g.start is e or order(g.start, e) > 0:
                continue
            free = g.free_event if g.discarded else g.release
            if free is None or order(free, e) > 0:
                busy += 1
        return busy < 2

    def sample(self, i, q, tlast=False, trig=False, junk=None):
        data = pack_iq(i, q, junk)
        self.stim_lines.append("S 0 %d %d %012x" % (int(tlast), int(trig), data))
        e = self._beat_event("sample")
        if trig:
            self._trigger()
        power = i * i + q * q

        if self.group is not None and self.sweep_open:
            g = self.group
            if len(self.enable.entries) > 1:
                self._observe(e, lambda: self._beat_enable(e, g))
            total = g.power[self.pos] + power
            if total > POW_MAX:
                total = POW_MAX
                g.flags |= regs.FLAG_SATURATED
            g.power[self.pos] = total
            self.pos += 1
            if tlast and self.pos < g.length:
                g.flags |= regs.FLAG_SHORT
                self._count(regs.CNT_LENGTH, e)
                self._irq(regs.IRQ_LENGTH, e)
                self._end_sweep(e)
            elif self.pos == g.length:
                if not tlast:
                    self.drop = "long"
                    self.long_count = 0
                    self.long_group = g
                self._end_sweep(e)
        elif self.drop == "long":
            self.long_count += 1
            if tlast:
                self._finish_long(e)
                self.drop = None
        elif self.drop == "sweep":
            self.drop_pos += 1
            if tlast or self.drop_pos >= self.drop_len:
                self.drop = None
                if not tlast and readings.RUN_ON_AFTER_DROP == "length":
                    self.drop = "long"
                    self.long_count = 0
                    self.long_group = None
        elif self._observe(e, lambda: self.enable.at(e)):
            self._count(regs.CNT_PROTO, e)
            self._irq(regs.IRQ_PROTO, e)

    def _beat_enable(self, e, g):
        """ENABLE as a beat of the open group g sees it.

        The write that discards g may race the beat, because the beat is
        lost with the group whichever of the two comes first.
        """
        return self.enable.at(e, ignore=g.free_event if g.discarded else None)

    def _finish_long(self, e):
        if self.long_count == 0:
            return
        if not self._observe(e, lambda: self.enable.at(e)):
            return
        g = self.long_group
        if g is not None and g.seq is None:
            g.flags |= regs.FLAG_LONG
        elif readings.LONG_ON_FINAL_SWEEP == "next":
            self.held_flags |= regs.FLAG_LONG
        self._count(regs.CNT_LENGTH, e)
        self._irq(regs.IRQ_LENGTH, e)

    def _end_sweep(self, e):
        self.sweep_open = False
        g = self.group
        g.sweeps += 1
        if g.sweeps == g.m:
            self.group = None
            self._complete(g, e)

    # -------------------------------------------------------------------------
    # Group completion and detection
    # -------------------------------------------------------------------------
    def _complete(self, g, e):
        g.seq = len(self.completed) & 0xFFFF
        g.complete = e

        # the group is queued a few cycles after its last beat, and the
        # count follows the queueing rather than the beat
        self.queue.join(e)
        ready = self.queue.event("ready %d" % g.seq, e.t + P["ready"])
        self._count(regs.CNT_GROUPS, ready)
        previous = self.completed[-1] if self.completed else None
        self.completed.append(g)

        det = self.det
        det.join(ready)
        if previous is not None:
            det.join(previous.end, 1)
        det.advance(P["start"])
        g.start_det = self._det_event("start %d" % g.seq)
        last_slot = det.t + P["prologue"] + SLOT * (g.length - 1)
        end = last_slot + P["decision"]
        release = last_slot + 1 + (SLOT - 1) * P["release"]
        g.release = self._det_event("release %d" % g.seq, release)
        det.t = end
        g.end = self._det_event("end %d" % g.seq)

        dset = g.dset
        if g.tag is not None:
            g.tag.copy = g.start_det
            dset = DetectorSet(g.tag.snapshot)
            self.active.add(g.start_det, dict(g.tag.snapshot))
            self._irq(regs.IRQ_COMMIT_DONE, g.start_det)

        cell_levels = [int(v) for v in levels(g.power)]
        g.levels = cell_levels
        cfar = detect_sweep(cell_levels, dset)
        returns = self.map_source(g, cfar) if self.map_source is not None else None
        if returns is not None:
            assert len(returns) == g.length
            for r, (valid, map_thr) in enumerate(returns):
                self.map_lines.append("%d %d %d %04x" % (g.seq, r, int(valid), map_thr))
        decisions = combine_map(cfar, dset.cmap, returns)
        hits = 0
        hist = [0] * (regs.WIN_MAX + 1)
        for r, (hit, x0, thr, depth, from_map) in enumerate(decisions):
            first = int(r == 0)
            last = int(r == g.length - 1)
            self.dec_lines.append("%d %d %d %04x %04x %d %d %d" % (
                g.seq, r, hit, x0, thr, depth, first, last))
            hist[depth] += 1
            if hit:
                hits += 1
                self.rpt_lines.append("D %d %d %d %d %04x %04x %d %04x %d" % (
                    g.seq, r, dset.mode, depth, x0, thr, g.trig, g.azim, from_map))
        self.rpt_lines.append("U %d %04x %d %d %d %04x" % (
            g.seq, g.flags, hits, g.length, g.trig, g.azim))
        g.decisions = decisions
        g.hits = hits
        g.hist = hist
        self._count(regs.CNT_SWEEPS, g.end)
        self._irq(regs.IRQ_SWEEP_DONE, g.end)
        if self.stall is not None and not self.backpressure:
            self._stalled_sink(g, hits)

    # -------------------------------------------------------------------------
    # Sink stalled over a run of groups
    # -------------------------------------------------------------------------
    # The sink holds tready low from the first decision of group `first`
    # until the last decision of group `last` and is always ready otherwise,
    # so nothing is sent during the stall and the queues drain before and
    # after it. A record stays in its FIFO until its third beat is loaded, so
    # the record stuck on the port counts among the 16. Every summary of the
    # run is queued in the cycle of its last decision. The
    # first summary cannot leave until the detection records of its sweep
    # ahead of it have been sent, which takes three beats each, so a run
    # whose first group fills the FIFO also queues the last summary before
    # any summary leaves. Drops are known once the stall is over.
    def _stalled_sink(self, g, hits):
        first, last = self.stall
        if not first <= g.seq <= last:
            return
        if g.seq == first:
            self.stall_queues = ReportQueues()
            if hits < self.stall_queues.fifo_depth:
                raise Ambiguous("stalled run starts with %d detections, fewer than the FIFO" % hits)
        queues = self.stall_queues
        self.stall_records += hits
        for _ in range(hits):
            queues.push_detection({"seq": g.seq})
        g.drops = queues.dropped.get(g.seq, 0)
        if not queues.push_summary({"seq": g.seq, "flags": g.flags}):
            self._count(regs.CNT_SUM_LOST, g.end)
            self._irq(regs.IRQ_SUM_LOST, g.end)
        if g.seq == last:
            self.stall_release = g.end
            if self.stall_records > queues.fifo_depth:
                self._irq(regs.IRQ_OVERFLOW, g.end)

    def _after_stall(self, e):
        return self.stall_release is not None and order(self.stall_release, e) < 0

    def _sink_known(self, e):
        """Bits of IRQ_STATUS that do not depend on when records were dropped."""
        if self.backpressure:
            return ~(regs.IRQ_OVERFLOW | regs.IRQ_SUM_LOST)
        if self.stall is None or self._after_stall(e):
            return ~0
        return ~regs.IRQ_OVERFLOW

    def _drops_known(self, e):
        """Whether drop counts and OVERFLOW flags are known at a read."""
        if self.backpressure:
            return False
        if self.stall is None:
            return True
        return self._after_stall(e)

    def _det_event(self, what, t=None):
        e = self.det.event(what, t)
        seen = self.last["apb"]
        if seen is not None and before(e, seen):
            raise Ambiguous("detector event %r modelled after %r" % (e, seen))
        return e

    # -------------------------------------------------------------------------
    # Shared commands
    # -------------------------------------------------------------------------
    def barrier(self, label):
        self._apb_command()
        barrier(self.stim, self.apb)
        self.in_run = False
        self.stim_lines.append("B %s" % label)
        self.apb_lines.append("B %s" % label)

    def stim_wait(self, seq):
        g = self._group_by_seq(seq)
        self.in_run = False
        self.stim.join(g.end, 2)
        self.stim_lines.append("D %d" % seq)

    def apb_wait(self, seq):
        self._apb_command()
        g = self._group_by_seq(seq)
        self.apb.join(g.end, 2)
        self.apb_lines.append("D %d" % seq)

    def _group_by_seq(self, seq):
        for g in self.completed:
            if g.seq == seq:
                return g
        raise Ambiguous("wait for group %d that is not complete yet" % seq)

    def end(self):
        self.stim_lines.append("E")
        self.apb_lines.append("E")

    # -------------------------------------------------------------------------
    # APB host
    # -------------------------------------------------------------------------
    def idle(self, cycles):
        self._apb_command()
        self.apb.advance(cycles)
        self.apb_lines.append("I %d" % cycles)

    def write(self, addr, data, strb=0xF):
        self._apb_command()
        self.apb.advance(P["access"] - 1)
        e = self._event(self.apb, "write %03x" % addr)
        self.apb.advance(1)
        err = self._write(addr, data, strb, e)
        if strb == 0xF:
            self.apb_lines.append("W %03x %08x %d" % (addr, data & 0xFFFFFFFF, err))
        else:
            self.apb_lines.append("X %03x %08x %x %d" % (addr, data & 0xFFFFFFFF, strb, err))
        return err

    def _write(self, addr, data, strb, e):
        if addr not in regs.MAPPED or addr in regs.READ_ONLY or strb != 0xF:
            return 1
        if addr in regs.SHADOW:
            if self._observe(e, lambda: self.pending_at(e) is not None):
                return 1
            legal, value = regs.write_check(addr, data)
            if not legal:
                return 1
            self.shadow[addr] = value
            return 0
        legal, value = regs.write_check(addr, data)
        if not legal:
            return 1
        if addr == regs.SWEEP_LEN:
            self.length.add(e, value)
        elif addr == regs.IRQ_ENABLE:
            self.irq_enable.add(e, value)
        elif addr == regs.IRQ_STATUS:
            self.irq_clears.append((value, e))
        elif addr == regs.CTRL:
            self._write_ctrl(value, e)
        return 0

    def _write_ctrl(self, value, e):
        enable = value & 1
        if self.enable.at(e) and not enable:
            self._discard(e)
        self.enable.add(e, enable)
        self.hold.add(e, (value >> 2) & 1)
        if not value & 2 or self._observe(e, lambda: self.pending_at(e) is not None):
            return
        if self._observe(e, lambda: self._idle_at(e)):
            snapshot = dict(self.shadow)
            c = Commit(e, snapshot, None)
            c.copy = e
            self.commits.append(c)
            self.next_set = dict(snapshot)
            self.active.add(e, dict(snapshot))
            self._irq(regs.IRQ_COMMIT_DONE, e)
        else:
            self.commits.append(Commit(e, dict(self.shadow), dict(self.next_set)))

    def _idle_at(self, e):
        for g in self.groups:
            if order(g.start, e) > 0:
                continue
            if g.discarded:
                if g.free_event is e or order(g.free_event, e) > 0:
                    return False
            elif g.end is None or order(g.end, e) > 0:
                return False
        return True

    def _open_at(self, e):
        for g in self.groups:
            if order(g.start, e) > 0:
                continue
            if g.discarded and g.free_event is not e and order(g.free_event, e) < 0:
                continue
            if g.seq is not None and order(g.complete, e) < 0:
                continue
            return g
        return None

    def _discard(self, e):
        g = self.group
        if self._observe(e, lambda: self._open_at(e)) is not g:
            raise Ambiguous("discard at %r races the open group" % e)
        if g is None:
            return
        g.discarded = True
        g.free_event = e
        self.discarding = g
        self.group = None
        if self.sweep_open:
            self.sweep_open = False
            self.drop = "sweep"
            self.drop_pos = self.pos
            self.drop_len = g.length
        if g.tag is not None:
            g.tag.group = None
            g.tag.since = e
            g.tag.idle = None
            self.next_set = dict(g.tag.previous)
        if readings.HELD_FLAGS_ON_DISCARD == "pass":
            self.held_flags |= g.held

    # The block acts on a cleared ENABLE in the cycle after the write's access
    # cycle, which is the setup cycle of the next access when the host goes
    # on at once. A read set up there still sees the discarded group.
    def _apb_command(self):
        g = self.discarding
        self.discarding = None
        return g

    def _freed(self, g, e):
        """Whether the discard of g is seen by an event of another thread."""
        if not g.discarded or g.free_event is e or e in g.blind:
            return False
        return order(g.free_event, e) < 0

    def poll_commit_done(self):
        self._apb_command()
        self.apb.advance(P["access"] - 1)
        if self.commits:
            copy = self._copy_event(self.commits[-1])
            if copy is None:
                raise Ambiguous("poll on a commit whose copy time is not known yet")
            self.apb.join(copy, 3)
        e = self._event(self.apb, "poll commit")
        self._observe(e, lambda: self.pending_at(e) is None)
        self.apb.advance(1)
        self.apb_lines.append("P %03x %08x %08x" % (regs.CTRL, 2, 0))
        return e

    def poll_tagged(self):
        """Poll STATUS until the pending commit's tag is on a started group."""
        self._apb_command()
        self.apb.advance(P["access"] - 1)
        commit = self.commits[-1] if self.commits else None
        if commit is None or commit.copy is commit.request or commit.group is None:
            raise Ambiguous("poll for a tag that no started group carries")
        self.apb.join(commit.group.start, 3)
        e = self._event(self.apb, "poll tagged")
        if self._observe(e, lambda: self._commit_bits(e)) != 0x40:
            raise Ambiguous("tag poll at %r misses the tagged window" % e)
        self.apb.advance(1)
        self.apb_lines.append("P %03x %08x %08x" % (regs.STATUS, 0x60, 0x40))
        return e

    def poll_idle(self):
        if self.group is not None:
            raise Ambiguous("idle poll while a group is open")
        self._apb_command()
        self.apb.advance(P["access"] - 1)
        live = [g for g in self.groups if not g.discarded]
        if live:
            self.apb.join(live[-1].end, 3)
        e = self._event(self.apb, "poll idle")
        self._observe(e, lambda: self._idle_at(e))
        self.apb.advance(1)
        self.apb_lines.append("P %03x %08x %08x" % (regs.STATUS, 0x1F, 0))

    def read(self, addr, mask=0xFFFFFFFF):
        discarded = self._apb_command()
        self.apb.advance(P["access"] - 1)
        e = self._event(self.apb, "read %03x" % addr)
        self.apb.advance(1)
        if discarded is not None:
            discarded.blind.append(e)
        if addr not in regs.MAPPED:
            self.apb_lines.append("R %03x %08x %08x 1" % (addr, 0, mask))
            return 0
        value, known = self._read(addr, e)
        if addr not in regs.SHADOW:
            self._observe(e, lambda: self._read(addr, e))
        mask &= known
        self.apb_lines.append("R %03x %08x %08x 0" % (addr, value & mask, mask))
        return value

    def _count_at(self, addr, e):
        return sum(1 for source in self.counts[addr] if order(source, e) < 0)

    def _readable_copy(self, e):
        copy = None
        for g in self.completed:
            if order(g.end, e) > 0:
                break
            if not self.hold.at(g.end):
                copy = g
        return copy

    def _irq_status(self, e):
        status = 0
        for bit in range(regs.IRQ_MASK.bit_length()):
            cleared = None
            for mask, c in self.irq_clears:
                if mask >> bit & 1 and order(c, e) < 0:
                    cleared = c
            for bits, source in self.irq_events:
                if not bits >> bit & 1:
                    continue
                if order(source, e) > 0:
                    continue
                if cleared is None or order(source, cleared) >= 0:
                    status |= 1 << bit
        return status

    def _read(self, addr, e):
        full = 0xFFFFFFFF
        if addr == regs.ID:
            return regs.ID_VALUE, full
        if addr == regs.CTRL:
            pending = self.pending_at(e) is not None
            return self.enable.at(e) | int(pending) << 1 | self.hold.at(e) << 2, full
        if addr == regs.STATUS:
            return self._status(e)
        if addr in regs.SHADOW:
            return self.shadow[addr], full
        if addr == regs.SWEEP_LEN:
            return self.length.at(e), full
        if addr == regs.ACT_CFG:
            return self.active.at(e)[regs.DET_CFG], full
        if addr == regs.ACT_INTEG:
            m = 1
            for c in self.commits:
                if order(c.request, e) < 0:
                    m = c.snapshot[regs.INTEG]
            return m, full
        if addr == regs.IRQ_ENABLE:
            return self.irq_enable.at(e), full
        if addr == regs.IRQ_STATUS:
            return self._irq_status(e), full & self._sink_known(e)
        if addr in regs.COUNTERS:
            if self.backpressure and addr in (regs.CNT_RPT_DROP, regs.CNT_SUM_LOST):
                return 0, 0
            if self.stall is not None and addr == regs.CNT_RPT_DROP:
                if not self._drops_known(e):
                    return 0, 0
                return sum(g.drops for g in self.completed if order(g.end, e) < 0), full
            return self._count_at(addr, e) & full, full
        copy = self._readable_copy(e)
        if addr in regs.HISTS:
            b = (addr - regs.HIST) // 4
            return (copy.hist[b] if copy else 0), full
        if addr in regs.SUMMARY:
            if copy is None:
                return 0, full
            if addr == regs.SUM_SEQ:
                return copy.seq, full
            if addr in (regs.SUM_TIME_LO, regs.SUM_TIME_HI):
                return 0, (full if copy.trig < 0 else 0)
            if addr == regs.SUM_AZIM:
                return copy.azim, full
            if addr == regs.SUM_CELLS:
                return copy.length, full
            if addr == regs.SUM_DETS:
                return copy.hits, full
            known = self._drops_known(e)
            drops = copy.drops if self.stall is not None else 0
            if addr == regs.SUM_DROPS:
                return drops, (full if known else 0)
            if addr == regs.SUM_FLAGS:
                flags = copy.flags | (regs.FLAG_OVERFLOW if drops else 0)
                return flags, (full if known else full & ~regs.FLAG_OVERFLOW)
        raise KeyError(addr)

    def _status(self, e):
        value = 0
        known = 0xFFFFFFFF
        in_flight = False
        busy = False
        for g in self.groups:
            if order(g.start, e) > 0:
                continue
            if g.discarded:
                freed = self._freed(g, e)
            else:
                freed = g.release is not None and order(g.release, e) < 0
            if not freed:
                in_flight = True
            if g.start_det is not None and order(g.start_det, e) < 0 \
                    and order(g.end, e) > 0:
                busy = True
        if in_flight:
            known &= ~0xF
        value |= int(busy) << 4
        value |= self._commit_bits(e)
        value |= self.hold.at(e) << 7
        return value, known

    def _commit_bits(self, e):
        commit = self.pending_at(e)
        if commit is None:
            return 0
        tagged = False
        for g in commit.tags:
            if order(g.start, e) > 0:
                continue
            if not self._freed(g, e):
                tagged = True
        return 1 << (6 if tagged else 5)

    # -------------------------------------------------------------------------
    # Clutter map tap
    # -------------------------------------------------------------------------
    def tap_lines(self):
        """Group fields of the tap, one line per group that reached the detector."""
        lines = []
        for g in self.completed:
            short = int(bool(g.flags & regs.FLAG_SHORT))
            lost = int(bool(g.flags & (regs.FLAG_NO_TRIG | regs.FLAG_OVERRUN)))
            lines.append("%d %d %d %04x %d %d" % (g.seq, g.length, g.m, g.azim, short, lost))
        return lines
