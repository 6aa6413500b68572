# =============================================================================
# model.py : transaction-level clutter map model
# =============================================================================
import numpy as np

from . import arith, regs

# With rst_n falling in cycle x and rising in cycle r, the block is in reset
# from cycle x + RESET_ASSERT until cycle r + RESET_RELEASE.
RESET_ASSERT = 2
RESET_RELEASE = 2

# The update takes at most a map cell per 4 cycles and a pipeline fill of
# 16. An update must start within START_SLACK cycles of the later of its
# visit's end and the unit becoming free, to allow for the last group's
# accumulator writes and the hand-over.
UPDATE_CYCLES_PER_WORD = 16
UPDATE_FILL = 16
START_SLACK = 24
ROW_BYTES = 2048
BURST_BYTES = 128
BURST_WORDS = 16


class Group:
    """One group seen on the tap, with what the probes said of it."""

    def __init__(self, seq, first, length, m, azim, short=0, lost=0):
        self.seq = seq
        self.first = first
        self.last = None
        self.length = length
        self.m = m
        self.azim = azim
        self.short = short
        self.lost = lost
        self.levels = []
        self.probe = None           # (cycle, bin, mapped, valid, accumulated)

        # filled by the model
        self.accepted = False
        self.oversize = False
        self.flagged = False
        self.bin = None
        self.cells = 0
        self.learn = 0
        self.offset = 0
        self.visit = None
        self.valid = False
        self.thresholds = None

    @property
    def mapped(self):
        return bool(self.probe and self.probe[2])

    @property
    def accumulated(self):
        return bool(self.probe and self.probe[4])


class Visit:
    def __init__(self, bin_index, start, epoch, era, geometry, cells):
        self.bin = bin_index
        self.start = start
        self.epoch = epoch
        self.era = era
        self.base, self.rs = geometry[0], geometry[1]
        self.cells = cells
        self.groups = []
        self.end = None             # 'update', 'none', 'drop' or None while open
        self.end_epoch = None
        self.end_cycle = None
        self.cleared_waiting = False
        self.held_until = None      # clear that dropped a visit ended before it
        self.k = 0
        self.probe_cycle = None
        self.read_error = 0
        self.write_error = None     # cycle of the write error of its row
        self.count = 0              # count taken at the start
        self.row = None             # row written by its update
        self.new_count = 0

    @property
    def accumulated(self):
        return sum(1 for g in self.groups if g.accumulated)

    @property
    def words(self):
        return (self.cells + 3) // 4

    @property
    def bursts(self):
        return (self.words + BURST_WORDS - 1) // BURST_WORDS

    @property
    def address(self):
        return arith.row_address(self.base, self.bin)

    @property
    def any_mapped(self):
        return any(g.mapped for g in self.groups)


class CmapModel:
    """Replays the events of one pk_cmap in cycle order.

    Events of one cycle must be given in this order: reset, tap_first
    beats (group), register writes, visit probes, memory errors. finish()
    then computes every row, return and memory word, and the counters.
    """

    def __init__(self, name="cmap", auto_visits=False):
        self.name = name
        self.auto_visits = auto_visits
        self.now = 0
        self.errors = []
        self.visits = []
        self.groups = []
        self.writes = []            # (probe cycle, address, words)
        self.resets = []
        self.era = 0
        self.bursts = []            # (end cycle, R or W, address, issue cycle, error)
        self._accesses = {}
        self.epoch_start = {}
        self._reset_state(None)

    def traffic(self, bursts):
        """Every burst of the run, from the testbench's Q lines."""
        self.bursts = sorted(bursts)
        self._accesses = {}

    def _fail(self, text):
        self.errors.append("%s: %s" % (self.name, text))

    # -------------------------------------------------------------------------
    # Reset and registers
    # -------------------------------------------------------------------------
    def _reset_state(self, cycle):
        self.values = dict(regs.RESET)
        self.counters = {name: 0 for name in regs.COUNTER_NAMES}
        self.epoch = 0
        self.open = None
        self.open_until = None
        self.enable_end = False
        self.drop_due = False
        self.geometry = None
        self.expect_probes = []
        self.probed = []
        self.released = None if cycle is None else cycle
        self.epoch_start[(self.era, 0)] = -1 if cycle is None else cycle

    def reset(self, cycle, hold):
        """rst_n falls in cycle and rises hold cycles later."""
        self.era += 1
        self._close_open("drop")
        self._reset_state(cycle + hold + RESET_RELEASE)
        self.resets.append((cycle + RESET_ASSERT, cycle + hold + RESET_RELEASE))

    def in_reset(self, cycle):
        return any(start <= cycle < end for start, end in self.resets)

    def near_reset(self, cycle, slack=2):
        return any(start - slack <= cycle < end + slack for start, end in self.resets)

    def write(self, cycle, addr, data, strb=0xF):
        """Register write in its access cycle; returns the expected pslverr."""
        self.advance(cycle)
        if regs.access_error(addr, True, strb) or not regs.write_legal(addr, data, self.values):
            return 1
        data &= 0xFFFFFFFF
        if addr == regs.CTRL:
            self.values[regs.CTRL] = data & regs.CTRL_ENABLE
            if data & regs.CTRL_CLEAR:
                self._clear(cycle)
                if self.open is not None:
                    if self._group_open(cycle):
                        self.drop_due = True
                    else:
                        self._close_open("drop")
            if not data & regs.CTRL_ENABLE and self.open is not None:
                if self._group_open(cycle):
                    self.enable_end = True
                else:
                    self._close_open("end")
        elif addr == regs.IRQ_STATUS:
            pass
        elif addr == regs.IRQ_ENABLE:
            self.values[addr] = data & regs.IRQ_MASK
        else:
            self.values[addr] = data
        return 0

    def _group_open(self, cycle):
        return self.open_until is None or self.open_until >= cycle

    def advance(self, cycle):
        """Act on the end of the open group before the events of cycle."""
        self.now = cycle
        if self.open is None or self.open_until is None or self.open_until >= cycle:
            return
        if self.drop_due:
            self._close_open("drop")
        elif self.enable_end and not self.values[regs.CTRL] & regs.CTRL_ENABLE:
            self._close_open("end")
        self.enable_end = False

    # -------------------------------------------------------------------------
    # Visits
    # -------------------------------------------------------------------------
    def _close_open(self, how):
        visit = self.open
        self.open = None
        self.open_until = None
        self.drop_due = False
        self.enable_end = False
        if visit is None:
            return
        visit.end_epoch = self.epoch
        visit.end_cycle = self.now
        visit.k = regs.k_of(self.values[regs.UPDATE])
        if how == "drop":
            visit.end = "drop"
        elif visit.accumulated:
            visit.end = "update"
            self.expect_probes.append(visit)
            if self.auto_visits:
                self.visit_probe(self.now, visit.bin, visit.accumulated, 0)
        else:
            visit.end = "none"

    def group(self, g):
        """A group at its tap_first cycle, with its beats and probe."""
        self.advance(g.first)
        self.groups.append(g)
        if self.in_reset(g.first):
            if g.probe is not None and not self.near_reset(g.first):
                self._fail("group %d seen during reset" % g.seq)
            return
        if g.probe is None:
            if not self.near_reset(g.first):
                self._fail("group %d has no probe line" % g.seq)
            return

        # a tap_first while a group is open cuts it
        if self.open is not None and self._group_open(g.first):
            self._close_open("drop")

        g.accepted = bool(self.values[regs.CTRL] & regs.CTRL_ENABLE)
        if not g.accepted:
            if g.mapped or g.probe[3] or g.accumulated:
                self._fail("group %d not accepted but probed %s" % (g.seq, g.probe[2:]))
            return

        base = self.values[regs.BASE]
        rs = regs.rs_of(self.values[regs.GEOM])
        ab = regs.ab_of(self.values[regs.GEOM])
        geometry = (base, rs, ab, g.length, g.m)
        if self.geometry is not None and geometry != self.geometry:
            self._clear(g.first)
            self._close_open("drop")
        self.geometry = geometry

        g.cells = arith.map_cells(g.length, rs)
        g.bin = arith.bin_of(g.azim, ab)
        g.learn = regs.learn_of(self.values[regs.UPDATE])
        g.offset = self.values[regs.OFFSET]
        g.oversize = g.cells > arith.CELLS_MAX
        g.flagged = bool(g.short or g.lost)
        counters = self.counters
        counters["CNT_GROUPS"] += 1
        counters["CNT_MAPPED" if g.mapped else "CNT_UNMAPPED"] += 1

        if g.probe[1] is not None and g.probe[1] != g.bin:
            self._fail("group %d probed in bin %d, expected %d" % (g.seq, g.probe[1], g.bin))
        if g.flagged:
            counters["CNT_FLAGGED"] += 1
        if g.oversize:
            counters["CNT_OVERSIZE"] += 1
            counters["CNT_NOT_ACC"] += 1
            if g.mapped or g.accumulated:
                self._fail("oversize group %d mapped or accumulated" % g.seq)
            self._close_open("end")
            return

        if g.flagged:
            if g.accumulated:
                self._fail("flagged group %d accumulated" % g.seq)
        elif not g.accumulated:
            counters["CNT_ACC_HELD"] += 1
        if not g.accumulated:
            counters["CNT_NOT_ACC"] += 1

        visit = self.open
        if visit is not None and (visit.bin != g.bin or len(visit.groups) >= arith.VISIT_MAX):
            self._close_open("end")
            visit = None
        if visit is None:
            visit = Visit(g.bin, g.first, self.epoch, self.era, geometry, g.cells)
            self.visits.append(visit)
            self.open = visit
        visit.groups.append(g)
        g.visit = visit
        self.open_until = g.last

    # -------------------------------------------------------------------------
    # Row state of ended visits
    # -------------------------------------------------------------------------
    def _clear(self, cycle):
        """CLEAR or a geometry change: drop the ended visits still reading."""
        kept, dropped = [], False
        for visit in self.expect_probes:
            if self._row_state(visit, cycle)[0] == "reading":
                visit.end = "drop"
                visit.cleared_waiting = True
                dropped = True
            else:
                if dropped:
                    visit.held_until = cycle
                kept.append(visit)
        self.expect_probes = kept
        self.epoch += 1
        self.epoch_start[(self.era, self.epoch)] = cycle

    def _source(self, visit):
        """The latest visit before this one that updated its bin."""
        source = None
        for other in self.visits:
            if other is visit:
                break
            if other.era == visit.era and other.bin == visit.bin and other.end == "update":
                source = other
        return source

    def _access(self, kind, address, bursts):
        """Row accesses as (issue, end, error), from the burst at the row start."""
        key = (kind, address, bursts)
        if key not in self._accesses:
            rows, open_row = [], None
            for end, direction, addr, issue, error in self.bursts:
                if direction != kind or not address <= addr < address + ROW_BYTES:
                    continue
                index = (addr - address) // BURST_BYTES
                if index == 0:
                    open_row = [issue, None, error]
                elif open_row is not None:
                    open_row[2] |= error
                if open_row is not None and index == bursts - 1:
                    open_row[1] = end
                    rows.append(tuple(open_row))
                    open_row = None
            self._accesses[key] = rows
        return self._accesses[key]

    def _write_end(self, visit):
        """Cycle of the last response of the row write of an update."""
        if visit.probe_cycle is None:
            return None
        for issue, end, _error in self._access("W", visit.address, visit.bursts):
            if issue >= visit.probe_cycle:
                return end
        return None

    def _row_state(self, visit, cycle):
        """State of an ended visit's row at cycle, with the read that gave it.

        'zero' for a row of count 0, 'pending' while the row waits for the
        previous update of its bin, 'complete' or 'error' once its row has
        arrived, from a buffer or its own read, and 'reading' before.
        """
        source = self._source(visit)
        if source is None or source.end_epoch != visit.epoch:
            return "zero", None
        if source.write_error is not None and source.write_error < visit.start:
            return "zero", None
        written = self._write_end(source)
        if source.probe_cycle is None or written is None or written >= visit.start:
            return "pending", None
        if visit.any_mapped:
            return "complete", None
        since = self.epoch_start.get((visit.era, visit.epoch), -1)
        for read in self._access("R", visit.address, visit.bursts):
            issue, end, error = read
            if issue <= since or end < visit.start:
                continue
            if end >= cycle or issue >= cycle:
                break
            return ("error" if error else "complete"), read
        return "reading", None

    def _update_bound(self, visit):
        """Latest start of a count-0 visit's update, or None when unknown."""
        if any(start >= visit.start for start, _ in self.resets if start <= visit.probe_cycle):
            return None
        free = max(visit.end_cycle, visit.held_until or 0)
        earlier = [v for v in self.probed if v.era == visit.era]
        if earlier:
            last = earlier[-1]
            free = max(free, last.probe_cycle + UPDATE_CYCLES_PER_WORD * last.words + UPDATE_FILL)
        if len(earlier) > 1:
            written = self._write_end(earlier[-2])
            if written is None:
                return None
            free = max(free, written)
        return free + START_SLACK

    def visit_probe(self, cycle, bin_index, groups, read_error):
        self.advance(cycle)
        if not self.expect_probes:
            self._fail("visit probe at %d (bin %d) with no visit ended" % (cycle, bin_index))
            return
        visit = self.expect_probes.pop(0)
        visit.probe_cycle = cycle
        visit.read_error = read_error
        if (bin_index, groups) != (visit.bin, visit.accumulated):
            self._fail("visit probe at %d: bin %d g %d, expected bin %d g %d"
                       % (cycle, bin_index, groups, visit.bin, visit.accumulated))
        self.counters["CNT_VISITS"] += 1
        self.counters["CNT_ROWS_WR"] += 1
        self._check_start(visit, cycle, read_error)
        self.probed.append(visit)

    def _check_start(self, visit, cycle, read_error):
        """A row of count 0 is complete at once and a read's outcome is its visit's."""
        if not self.bursts:
            return
        state, _read = self._row_state(visit, cycle)
        if state == "zero":
            if read_error:
                self._fail("visit in bin %d of count 0 updated with a read error" % visit.bin)
            bound = self._update_bound(visit)
            if bound is not None and cycle > bound:
                self._fail("update of the count-0 visit in bin %d (group %d) started at %d, "
                           "ended at %d, expected by %d"
                           % (visit.bin, visit.groups[0].seq, cycle, visit.end_cycle, bound))
        elif state in ("complete", "error") and _read is not None:
            if read_error != (state == "error"):
                self._fail("visit in bin %d (group %d) updated with read error %d, its row read "
                           "from %d to %d had %s"
                           % (visit.bin, visit.groups[0].seq, read_error, _read[0], _read[1],
                              "an error" if state == "error" else "none"))

    def read_error(self, cycle, bin_index):
        self.advance(cycle)
        self.counters["CNT_READ_ERR"] += 1

    def write_error(self, cycle, bin_index):
        self.advance(cycle)
        self.counters["CNT_WRITE_ERR"] += 1
        owners = [v for v in self.visits
                  if v.era == self.era and v.bin == bin_index and v.end == "update"
                  and v.probe_cycle is not None and v.probe_cycle < cycle]
        if not owners:
            self._fail("write error at %d in bin %d with no row written" % (cycle, bin_index))
            return
        owners[-1].write_error = cycle

    # -------------------------------------------------------------------------
    # Rows, returns and memory
    # -------------------------------------------------------------------------
    def finish(self):
        """Compute every row and return; check the probes that depend on them."""
        latest = {}
        for visit in self.visits:
            key = (visit.era, visit.bin)
            source = latest.get(key)
            count, row = 0, None
            if source is not None and source.end_epoch == visit.epoch:
                count, row = source.new_count, source.row
                if source.write_error is not None and source.write_error < visit.start:
                    count = 0
            visit.count = count
            self._returns(visit, row)
            if visit.end == "update" and visit.probe_cycle is not None:
                self._update(visit, row)
                latest[key] = visit
        for visit in self.expect_probes:
            self._fail("visit in bin %d from group %d never reached the update"
                       % (visit.bin, visit.groups[0].seq))
        return self.errors

    def _returns(self, visit, row):
        mapped_seen = False
        for g in visit.groups:
            if mapped_seen and not g.mapped:
                self._fail("group %d unmapped after a mapped group of its visit" % g.seq)
            mapped_seen |= g.mapped
            if visit.count == 0 and not g.mapped:
                self._fail("group %d unmapped although its row has count 0" % g.seq)
            if visit.read_error and g.mapped:
                self._fail("group %d mapped from a row read with an error" % g.seq)
            g.valid = g.mapped and visit.count >= g.learn
            if g.valid:
                entries = np.asarray(row[:visit.cells], dtype=np.int64)
                cells = np.arange(g.length) >> visit.rs
                g.thresholds = arith.threshold(entries[cells], g.offset)
            if g.probe[3] is not None and bool(g.probe[3]) != g.valid:
                self._fail("group %d probe valid %d, expected %d (count %d, learn %d)"
                           % (g.seq, g.probe[3], int(g.valid), visit.count, g.learn))

    def _update(self, visit, row):
        groups = [g for g in visit.groups if g.accumulated]
        sums = np.zeros(visit.cells, dtype=np.int64)
        for g in groups:
            if len(g.levels) != g.length:
                self._fail("accumulated group %d has %d of %d beats"
                           % (g.seq, len(g.levels), g.length))
                return
            sums += arith.cell_maxima(g.levels, visit.rs)
        count = 0 if visit.read_error else visit.count
        visit.row = arith.update_row(row, sums, len(groups), visit.k, count, visit.cells)
        visit.new_count = arith.new_count(count, visit.read_error)
        address = arith.row_address(visit.base, visit.bin)
        self.writes.append((visit.probe_cycle, address, arith.pack_words(visit.row)))

    def memory(self):
        """Expected final words: address -> set of allowed values.

        None in a set means the word may never have been written. A write
        whose update began before a later reset may be cut, so the values
        before it stay allowed.
        """
        allowed = {}
        for cycle, address, words in sorted(self.writes, key=lambda w: w[0]):
            cut = any(start > cycle for start, _ in self.resets)
            for i, word in enumerate(words):
                addr = address + 8 * i
                if cut:
                    allowed.setdefault(addr, {None}).add(word)
                else:
                    allowed[addr] = {word}
        return allowed
