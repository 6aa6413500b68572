# =============================================================================
# timing.py : event ordering between testbench threads
# =============================================================================
# Two testbench threads (input driver and APB host) and the detector run
# concurrently. Every model event carries a time window in cycles and a
# vector clock. Two events are ordered when one causally precedes the other
# (barriers, decision waits) or when their windows do not overlap. An outcome
# that would depend on an unordered pair raises Ambiguous, so a case is never
# written with expectations that hold for one timing only.
INF = float("inf")
THREADS = ("stim", "apb", "det")

# detector schedule bounds (cycles)
READY_DELAY = (1, 8)
START_DELAY = (1, 4)
PROLOGUE = (32, 40)
SLOT = 8
DECISION_DELAY = (16, 200)


class Ambiguous(Exception):
    pass


class Event:
    __slots__ = ("thread", "index", "clock", "lo", "hi", "what")

    def __init__(self, thread, index, clock, lo, hi, what):
        self.thread = thread
        self.index = index
        self.clock = clock
        self.lo = lo
        self.hi = hi
        self.what = what

    def __repr__(self):
        return "<%s#%d %s [%s,%s]>" % (self.thread, self.index, self.what, self.lo, self.hi)


def before(a, b):
    """True when a certainly happens before b."""
    if a is b:
        return False
    if a.index <= b.clock[a.thread]:
        return True
    return a.hi < b.lo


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
        self.lo = 0
        self.hi = 0
        self.count = 0

    def advance(self, lo, hi):
        self.lo += lo
        self.hi += hi

    def event(self, what):
        self.count += 1
        self.clock[self.name] = self.count
        return Event(self.name, self.count, dict(self.clock), self.lo, self.hi, what)

    def join(self, event, extra=(0, 0)):
        """Wait for an event of another thread."""
        for t in THREADS:
            self.clock[t] = max(self.clock[t], event.clock[t])
        self.lo = max(self.lo, event.lo + extra[0])
        self.hi = max(self.hi, event.hi + extra[1])


def barrier(a, b):
    for t in THREADS:
        m = max(a.clock[t], b.clock[t])
        a.clock[t] = m
        b.clock[t] = m
    a.lo = b.lo = max(a.lo, b.lo)
    a.hi = b.hi = max(a.hi, b.hi)
