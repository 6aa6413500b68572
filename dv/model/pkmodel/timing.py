# =============================================================================
# timing.py : event ordering between testbench threads
# =============================================================================
# Two testbench threads (input driver and APB host) and the detector run
# concurrently. Cycle counts that the specification leaves open (decision
# latency, sweep start, the input phase, APB access length) are fixed but
# unknown, so every event carries its time at each corner of those
# unknowns. Two events are ordered when one causally precedes the other
# (barriers, decision waits) or when one is earlier by a margin at every
# corner. An outcome that would depend on an unordered pair raises
# Ambiguous, so no case is written whose expectations hold for one timing
# only.
import itertools

import numpy as np

THREADS = ("stim", "apb", "det", "queue", "copy")
MARGIN = 16
SLOT = 8

# Unknown constants, each at its two extremes (cycles). The specification
# queues a group exactly 5 cycles after its completing beat and frees a bank
# after its last read in the slot of cell L-1. Both stay ranges that hold the
# exact figure, because narrowing them would move the gaps that some cases
# derive from the latest corner.
UNKNOWNS = {
    "ready": (1, 8),        # last beat to bank ready
    "start": (1, 4),        # bank ready to sweep start
    "prologue": (32, 32),   # sweep start to slot 0
    "decision": (61, 61),   # slot start to its decision
    "release": (0, 1),      # bank freed 1 or 8 cycles after the last slot starts
    "slip": (0, 1),         # input phase at the start of a run of beats
    "access": (2, 3),       # APB access length
    "idle": (0, 3),         # block idle to the copy of an untagged commit
}
_CORNERS = list(itertools.product(*UNKNOWNS.values()))
P = {name: np.array([c[k] for c in _CORNERS], dtype=np.int64)
     for k, name in enumerate(UNKNOWNS)}
NCORNERS = len(_CORNERS)


class Ambiguous(Exception):
    pass


class Event:
    __slots__ = ("thread", "index", "clock", "t", "what")

    def __init__(self, thread, index, clock, t, what):
        self.thread = thread
        self.index = index
        self.clock = clock
        self.t = t
        self.what = what

    def __repr__(self):
        return "<%s#%d %s [%d,%d]>" % (self.thread, self.index, self.what,
                                      self.t.min(), self.t.max())


def before(a, b):
    """True when a certainly happens before b."""
    if a is b:
        return False
    if a.index <= b.clock[a.thread]:
        return True
    return bool(np.all(a.t + MARGIN < b.t))


def order(a, b):
    """-1 when a is before b, +1 when after, Ambiguous otherwise."""
    if before(a, b):
        return -1
    if before(b, a):
        return 1
    raise Ambiguous("unordered events %r and %r" % (a, b))


class Thread:
    def __init__(self, name):
        self.name = name
        self.clock = {t: 0 for t in THREADS}
        self.t = np.zeros(NCORNERS, dtype=np.int64)
        self.count = 0

    def advance(self, amount):
        self.t = self.t + amount

    def event(self, what, t=None):
        self.count += 1
        self.clock[self.name] = self.count
        return Event(self.name, self.count, dict(self.clock),
                     self.t.copy() if t is None else t, what)

    def join(self, event, extra=0):
        """Wait for an event of another thread."""
        for t in THREADS:
            self.clock[t] = max(self.clock[t], event.clock[t])
        self.t = np.maximum(self.t, event.t + extra)


def barrier(a, b):
    for t in THREADS:
        m = max(a.clock[t], b.clock[t])
        a.clock[t] = m
        b.clock[t] = m
    a.t = b.t = np.maximum(a.t, b.t)
