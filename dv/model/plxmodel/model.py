# =============================================================================
# model.py : transaction-level model of the plot extractor
# =============================================================================
"""Plot extractor model, fed record by record.

The model takes input records in the order the block accepts them and
register writes at the points in that order where they take effect. It
keeps every plot record the block sends and the counters.

The plot sink is either open, when the report path is taken to empty the
close queue before the next close, or stalled. While it is stalled the
report path holds REPORT_HELD qualified plots and then takes no plot from
the queue, not even one that it would reject, so the close queue fills and
later closes are dropped. This is exact only when the closes are far
enough apart for the report path to have taken every plot it can, which
the scenes that stall the sink arrange. A held plot counts as reported,
and sets IRQ_STATUS.PLOT, only when its record has left, one at a time by
send_one or all at once when the sink is released.

The one place where closes meet a take cycle by cycle is a flush against a
full close queue, just after a held record has left. send_one then gives
the cycle of the flush's first close after that record's m_axis_tlast
beat, and the flush closes one plot per cycle against the free of the head
entry.
"""
from copy import copy
from dataclasses import dataclass, field
from typing import List, Optional

from . import plot as pf
from . import regs
from .records import (FLAG_MERGED, FLAG_OVERFLOW, Detection, Raw, Summary,
                      split_beats)

VALLEY = 0
EXTENT = 1
CUT_FLAG = {VALLEY: pf.SPLIT, EXTENT: pf.TRUNCATED}
AGE_MAX = 31
SEQ_MOD = 1 << 16
REPORT_HELD = 2
LOST_MAX = 0xFFFF

# Cycles after the m_axis_tlast beat that frees a full close queue. The head
# is taken in TAKE_CYCLE and freed at the end of QUEUE_FREE_LAG, unless a
# flush drops closes both before and in HOLD_CYCLE, which fills the id pool.
# The next take is at least REPORT_SLOT cycles later, so no close up to
# TAKE_CYCLE + REPORT_SLOT sees a second free.
TAKE_CYCLE = 2
HOLD_CYCLE = 2
QUEUE_FREE_LAG = 3
REPORT_SLOT = 8


def signed16(value):
    value %= SEQ_MOD
    return value - SEQ_MOD if value >= 0x8000 else value


def rounded_ratio(numerator, divisor):
    """numerator / divisor in 1/16 units, halves away from zero."""
    magnitude = (32 * abs(numerator) + divisor) // (2 * divisor)
    return -magnitude if numerator < 0 else magnitude


# -----------------------------------------------------------------------------
# Runs and plots
# -----------------------------------------------------------------------------
@dataclass
class Run:
    cells: list
    low_cut: Optional[int] = None
    high_cut: Optional[int] = None

    @property
    def first(self):
        return self.cells[0][0]

    @property
    def last(self):
        return self.cells[-1][0]

    def peak(self):
        best = self.cells[0]
        for cell in self.cells[1:]:
            if cell[1] > best[1]:
                best = cell
        return best

    def flags(self):
        out = 0
        for kind in (self.low_cut, self.high_cut):
            if kind is not None:
                out |= CUT_FLAG[kind]
        return out


@dataclass
class Plot:
    low: int
    high: int
    first: int
    azimuth_first: int
    last: int
    azimuth_last: int
    count: int = 0
    sum_w: int = 0
    sum_wr: int = 0
    sum_wa: int = 0
    range_min: int = 0
    range_max: int = 0
    peak: int = 0
    peak_range: int = 0
    peak_azimuth: int = 0
    peak_time: int = 0
    flags: int = 0
    age: int = 0
    valley: bool = False
    valley_level: int = 0
    closed: bool = False

    def add_runs(self, runs, azimuth):
        for run in runs:
            for r, level, w in run.cells:
                self.count += 1
                self.sum_w += w
                self.sum_wr += w * r
                self.range_min = min(self.range_min, r)
                self.range_max = max(self.range_max, r)
        total = sum(w for run in runs for _, _, w in run.cells)
        self.sum_wa += total * signed16(azimuth - self.azimuth_first)


@dataclass
class Sweep:
    seq: int
    settings: dict
    enabled: bool
    detections: List[Detection] = field(default_factory=list)
    azimuth: int = 0
    time: int = 0
    incomplete: bool = False
    elapsed: int = 1
    stalled: bool = False


# -----------------------------------------------------------------------------
# Extractor
# -----------------------------------------------------------------------------
class Extractor:
    def __init__(self, plot_max=regs.PLOT_MAX):
        self.plot_max = plot_max
        self.settings = regs.reset_settings()
        self.enable = False
        self.flush_pending = False
        self.enabled = False
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = {name: 0 for name in regs.COUNTERS}
        self.plots = []
        self.closes = []
        self.queue = []
        self.held = 0
        self.unsent = 0
        self.sink_stalled = False
        self.lost_queued = 0
        self.lost_carried = 0
        self.take_lag = None

        self.sweep = None
        self.last_ended = None
        self.previous_seq = None
        self.previous_incomplete = False
        self.first_sweep = True
        self.open = []
        self.open_count = 0
        self.new_list = []
        self.boundaries = {}
        self.sweep_settings = dict(self.settings)
        self.pending_beats = []

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def write(self, name, value):
        """Write a configuration field, CTRL or an interrupt register and return pslverr."""
        if name == "IRQ_STATUS":
            self.irq_status &= ~value & regs.IRQ_MASK
            return 0
        if name == "IRQ_ENABLE":
            self.irq_enable = value & regs.IRQ_MASK
            return 0
        if name == "CTRL":
            self.enable = bool(value & regs.CTRL_ENABLE)
            if value & regs.CTRL_FLUSH:
                self.flush_pending = True
            self._idle_actions()
            return 0
        _, data, err = regs.field_write(name, value)
        if not err:
            self.settings[name] = data
        return err

    def read(self, name):
        """Value of a register that the model keeps, as software reads it."""
        if name == "ID":
            return regs.ID_VALUE
        if name == "PARAM":
            return self.plot_max
        if name == "STATUS":
            return self.status()
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name in self.counters:
            return self.counters[name]
        return self.settings[name]

    def status(self):
        """STATUS between sweeps, with no sweep, flush or discard under way."""
        return int(self.enabled) << regs.STATUS_ENABLED | len(self.open) << regs.STATUS_OPEN_LSB

    @property
    def irq(self):
        return int(self.irq_status & self.irq_enable != 0)

    def stall_sink(self, stalled):
        """Hold or release the plot sink. A release lets every plot out."""
        assert self.take_lag is None, "a placed take waits for its flush"
        self.sink_stalled = stalled
        if not stalled:
            self.held = 0
            while self.unsent:
                self._sent()
        self._report()

    def send_one(self, close_lag=None):
        """The sink takes the oldest held record and stalls again.

        With close_lag the next flush closes its first plot close_lag cycles
        after the record's m_axis_tlast beat, and the take that the record
        makes room for is placed against its closes.
        """
        assert self.sink_stalled and self.unsent, "no held record to send"
        self.held -= 1
        self._sent()
        self.take_lag = close_lag
        self._report()

    def _sent(self):
        self.unsent -= 1
        self._count("CNT_REPORTED", regs.IRQ_PLOT)

    def _count(self, name, irq=0):
        self.counters[name] = (self.counters[name] + 1) & 0xFFFFFFFF
        self.irq_status |= irq

    # -------------------------------------------------------------------------
    # Input
    # -------------------------------------------------------------------------
    def beats(self, beats):
        """Feed raw beats; records are taken at each tlast."""
        for beat in beats:
            if self.sweep is not None:
                self.sweep.stalled = False
            self.pending_beats.append(beat)
            if beat[1]:
                self.record(split_beats(self.pending_beats)[0])
                self.pending_beats = []

    def records(self, records):
        for record in records:
            self.beats(record.beats())

    def record(self, record):
        if isinstance(record, Raw):
            self._count("CNT_INPUT_ERR", regs.IRQ_INPUT_ERR)
            return
        sweep = self.sweep
        if isinstance(record, Detection):
            if record.level <= record.threshold:
                self._count("CNT_INPUT_ERR", regs.IRQ_INPUT_ERR)
                return
            if sweep is not None and record.seq == sweep.seq and sweep.detections \
                    and record.range <= sweep.detections[-1].range:
                self._count("CNT_INPUT_ERR", regs.IRQ_INPUT_ERR)
                return
        if self.last_ended is not None and record.seq == self.last_ended:
            self._count("CNT_INPUT_ERR", regs.IRQ_INPUT_ERR)
            return
        self._count("CNT_RECORDS")

        if sweep is not None and record.seq != sweep.seq:
            self._end_sweep(summary=None)
        if self.sweep is None:
            self._start_sweep(record.seq)
        sweep = self.sweep
        if isinstance(record, Detection):
            if not sweep.detections:
                sweep.azimuth = record.azimuth
                sweep.time = record.trigger_time
            sweep.detections.append(record)
        else:
            self._end_sweep(summary=record)

    def _start_sweep(self, seq):
        self._idle_actions()
        enabled = self.enable
        sweep = Sweep(seq=seq, settings=dict(self.settings), enabled=enabled)
        sweep.incomplete = self.first_sweep or (enabled and not self.enabled)
        self.first_sweep = False
        if enabled:
            self.enabled = True
        if self.previous_seq is not None:
            sweep.elapsed = (seq - self.previous_seq) % SEQ_MOD
        self.sweep = sweep
        self.sweep_settings = sweep.settings

    def _end_sweep(self, summary):
        sweep = self.sweep
        if summary is None or summary.flags & (FLAG_OVERFLOW | FLAG_MERGED):
            sweep.incomplete = True
        self._count("CNT_SWEEPS")
        if sweep.enabled:
            self._pass(sweep)
            self.previous_incomplete = sweep.incomplete
        self.previous_seq = sweep.seq
        self.last_ended = sweep.seq
        self.sweep = None
        self._idle_actions()

    def stall_input(self):
        """The input has been idle long enough for the open sweep to stall."""
        if self.sweep is not None:
            self.sweep.stalled = True
        self._idle_actions()

    def _flush_due(self):
        return self.flush_pending or (not self.enable and self.enabled)

    def _idle_actions(self):
        if self.sweep is not None:
            if self.sweep.stalled and self._flush_due():
                self._end_sweep(summary=None)
            return
        if self._flush_due():
            self._flush()

    # -------------------------------------------------------------------------
    # Runs
    # -------------------------------------------------------------------------
    def _runs(self, sweep):
        gap = sweep.settings["GAP_R"]
        extent = sweep.settings["EXT_R"]
        drop = sweep.settings["SPLIT_DROP"]
        live = sorted(self.boundaries)
        runs = []
        new_cuts = {}
        current = None
        peak = None
        candidate = None
        for det in sweep.detections:
            cell = (det.range, det.level, det.level - det.threshold)
            if current is None:
                current = Run([cell])
                peak, candidate = 0, None
                continue
            r_last = current.last
            crossed = [b for b in live if r_last <= b < det.range]
            if det.range > r_last + gap + 1:
                runs.append(current)
                current = Run([cell])
                peak, candidate = 0, None
                continue
            if crossed:
                kind = self.boundaries[crossed[0]]
                current.high_cut = kind
                runs.append(current)
                current = Run([cell], low_cut=kind)
                peak, candidate = 0, None
                continue
            if len(current.cells) >= extent:
                new_cuts[r_last] = EXTENT
                current.high_cut = EXTENT
                runs.append(current)
                current = Run([cell], low_cut=EXTENT)
                peak, candidate = 0, None
                continue

            current.cells.append(cell)
            index = len(current.cells) - 1
            peak_level = current.cells[peak][1]
            if drop and candidate is not None \
                    and peak_level - current.cells[candidate][1] >= drop \
                    and det.level - current.cells[candidate][1] >= drop:
                valley = current.cells[candidate][0]
                new_cuts[valley] = VALLEY
                head = Run(current.cells[:candidate + 1], current.low_cut, VALLEY)
                runs.append(head)
                current = Run(current.cells[candidate + 1:], low_cut=VALLEY)
                peak = len(current.cells) - 1
                candidate = None
            elif det.level > peak_level:
                peak = index
                candidate = None
            elif candidate is None or det.level < current.cells[candidate][1]:
                candidate = index
        if current is not None:
            runs.append(current)
        return runs, new_cuts

    # -------------------------------------------------------------------------
    # Pass
    # -------------------------------------------------------------------------
    def _pass(self, sweep):
        settings = sweep.settings
        gap = settings["GAP_R"]
        runs, new_cuts = self._runs(sweep)
        cuts = dict(self.boundaries)
        cuts.update(new_cuts)

        items = [(2 * p.low, 1, "plot", p) for p in self.open]
        items += [(2 * run.first, 0, "run", run) for run in runs]
        items += [(2 * b + 1, 2, "cut", b) for b in cuts]
        items.sort(key=lambda item: (item[0], item[1]))

        self.open_count = len(self.open)
        self.new_list = []
        component = None
        for _, _, kind, item in items:
            if kind == "plot":
                if item.age == 0 and self.previous_incomplete:
                    item.flags |= pf.INCOMPLETE
                if item.age + sweep.elapsed - 1 > settings["GAP_AZ"]:
                    self._close(item, 0, sweep)
                    continue
                if component is not None and component["runs"] and \
                        item.low <= component["max_e"] + gap + 1:
                    self._join_plot(component, item, sweep)
                    continue
            elif kind == "run":
                if component is not None and component["plots"] and \
                        item.first <= component["max_hi"] + gap + 1:
                    self._join_run(component, item, sweep)
                    continue
            if component is not None:
                self._finish(component, sweep)
                component = None
            if kind == "plot":
                component = {"plots": [], "runs": [], "max_hi": -1, "max_e": -1,
                             "extent_closed": False}
                self._join_plot(component, item, sweep)
            elif kind == "run":
                component = {"plots": [], "runs": [], "max_hi": -1, "max_e": -1,
                             "extent_closed": False}
                self._join_run(component, item, sweep)
        if component is not None:
            self._finish(component, sweep)

        self.new_list.sort(key=lambda p: p.low)
        self.open = self.new_list
        self.boundaries = self._live(cuts, self.open)

    def _extent_test(self, component, plot, sweep):
        span = (sweep.seq - plot.first) % SEQ_MOD + 1
        if span > sweep.settings["EXT_AZ"]:
            plot.closed = True
            component["extent_closed"] = True
            self._close(plot, pf.TRUNCATED, sweep)

    def _join_plot(self, component, plot, sweep):
        plot.closed = False
        component["plots"].append(plot)
        component["max_hi"] = max(component["max_hi"], plot.high)
        if component["runs"]:
            self._extent_test(component, plot, sweep)

    def _join_run(self, component, run, sweep):
        if not component["runs"]:
            for plot in component["plots"]:
                self._extent_test(component, plot, sweep)
        component["runs"].append(run)
        component["max_e"] = max(component["max_e"], run.last)

    def _finish(self, component, sweep):
        settings = sweep.settings
        runs = component["runs"]
        plots = [p for p in component["plots"] if not p.closed]
        self.open_count -= max(len(plots) - 1, 0)

        if not runs:
            plot = plots[0]
            plot.age = min(plot.age + sweep.elapsed, AGE_MAX)
            if plot.age > settings["GAP_AZ"]:
                self._close(plot, 0, sweep)
            else:
                self.new_list.append(plot)
            return

        extra = pf.TRUNCATED if component["extent_closed"] else 0
        if not plots:
            if self.open_count >= self.plot_max:
                self._count("CNT_PLOT_FULL", regs.IRQ_PLOT_FULL)
                return
            self.open_count += 1
            self.new_list.append(self._new_plot(runs, sweep, extra))
            return

        merged = self._merge(plots, sweep)
        q_cell = max((run.peak() for run in runs), key=lambda cell: cell[1])
        q = q_cell[1]
        drop = settings["SPLIT_DROP"]
        if drop:
            if merged.valley and q - merged.valley_level >= drop:
                self._close(merged, pf.SPLIT | extra, sweep)
                self.open_count += 1
                self.new_list.append(self._new_plot(runs, sweep, pf.SPLIT | extra))
                return
            if q > merged.peak:
                merged.valley = False
            elif merged.valley:
                merged.valley_level = min(merged.valley_level, q)
            elif merged.peak - q >= drop:
                merged.valley = True
                merged.valley_level = q
        merged.flags |= extra
        self._extend(merged, runs, sweep)
        self.new_list.append(merged)

    def _merge(self, plots, sweep):
        merged = copy(plots[0])
        for member in plots[1:]:
            if member.peak > merged.peak:
                merged.peak = member.peak
                merged.peak_range = member.peak_range
                merged.peak_azimuth = member.peak_azimuth
                merged.peak_time = member.peak_time
                merged.valley = member.valley
                merged.valley_level = member.valley_level
            if (sweep.seq - member.first) % SEQ_MOD > (sweep.seq - merged.first) % SEQ_MOD:
                merged.sum_wa += merged.sum_w * signed16(merged.azimuth_first - member.azimuth_first)
                merged.first = member.first
                merged.azimuth_first = member.azimuth_first
            merged.sum_wa += member.sum_wa + member.sum_w * signed16(
                member.azimuth_first - merged.azimuth_first)
            if member.age < merged.age:
                merged.age = member.age
                merged.last = member.last
                merged.azimuth_last = member.azimuth_last
            merged.count += member.count
            merged.sum_w += member.sum_w
            merged.sum_wr += member.sum_wr
            merged.range_min = min(merged.range_min, member.range_min)
            merged.range_max = max(merged.range_max, member.range_max)
            merged.flags |= member.flags | pf.MERGED
        return merged

    def _extend(self, plot, runs, sweep):
        plot.age = 0
        plot.low = min(run.first for run in runs)
        plot.high = max(run.last for run in runs)
        plot.last = sweep.seq
        plot.azimuth_last = sweep.azimuth
        plot.add_runs(runs, sweep.azimuth)
        for run in runs:
            plot.flags |= run.flags()
            r, level, _ = run.peak()
            if level > plot.peak:
                plot.peak = level
                plot.peak_range = r
                plot.peak_azimuth = sweep.azimuth
                plot.peak_time = sweep.time

    def _new_plot(self, runs, sweep, flags):
        first = runs[0].first
        plot = Plot(low=first, high=max(run.last for run in runs),
                    first=sweep.seq, azimuth_first=sweep.azimuth,
                    last=sweep.seq, azimuth_last=sweep.azimuth,
                    range_min=first, range_max=first, flags=flags)
        plot.peak = -1
        self._extend(plot, runs, sweep)
        return plot

    def _live(self, cuts, plots):
        """Lowest boundary of every group with open plots below and above.

        A group is a run of boundaries with no plot of the new list between
        them, so a plot that closed between two cuts leaves one cut.
        """
        lows = sorted(p.low for p in plots)
        kept = {}
        group = []
        for b in sorted(cuts):
            if group and any(group[-1] < low <= b for low in lows):
                self._keep(group, cuts, lows, kept)
                group = []
            group.append(b)
        if group:
            self._keep(group, cuts, lows, kept)
        return kept

    @staticmethod
    def _keep(group, cuts, lows, kept):
        if any(low <= group[0] for low in lows) and any(low > group[-1] for low in lows):
            kept[group[0]] = cuts[group[0]]

    # -------------------------------------------------------------------------
    # Close, flush and report
    # -------------------------------------------------------------------------
    def _flush(self):
        lag = self.take_lag
        free_at = QUEUE_FREE_LAG
        for index, plot in enumerate(self.open):
            if plot.age == 0 and self.previous_incomplete:
                plot.flags |= pf.INCOMPLETE
            if lag is not None:
                cycle = lag + index
                if self.take_lag is not None and cycle > free_at:
                    self._take_placed()
                if self.take_lag is None and cycle > TAKE_CYCLE + REPORT_SLOT \
                        and len(self.queue) >= self.plot_max:
                    raise ValueError("flush close in cycle %d after the free, where the "
                                     "next free is not given" % cycle)

                # Closes dropped before and in HOLD_CYCLE fill the id pool,
                # and the drops after them keep it full until the last.
                if cycle == HOLD_CYCLE and lag < HOLD_CYCLE \
                        and len(self.queue) >= self.plot_max:
                    free_at = max(free_at, lag + len(self.open) - 1)
            self._close(plot, pf.FLUSHED, None)
        if self.take_lag is not None:
            self._take_placed()
        self.open = []
        self.boundaries = {}
        self.flush_pending = False
        self.irq_status |= regs.IRQ_FLUSH_DONE
        if not self.enable:
            self.enabled = False

    def _close(self, plot, flags, sweep):
        plot.flags |= flags
        self.open_count -= 1
        self.closes.append(plot)
        self._report()
        if len(self.queue) >= self.plot_max:
            self.lost_queued += 1
            self._count("CNT_DROPPED", regs.IRQ_DROPPED)
            return
        settings = self.sweep_settings
        self.queue.append((plot, self.lost_queued, settings["MIN_CELLS"],
                           settings["MIN_SWEEPS"]))
        self.lost_queued = 0
        self._report()

    def _take_placed(self):
        self.take_lag = None
        self._report()

    def _report(self):
        """Take plots from the close queue as far as the sink allows."""
        if self.take_lag is not None:
            return
        while self.queue:
            if self.sink_stalled and self.held >= REPORT_HELD:
                return
            plot, lost, min_cells, min_sweeps = self.queue[0]
            spanned = (plot.last - plot.first) % SEQ_MOD + 1
            qualified = plot.count >= min_cells and spanned >= min_sweeps
            self.queue.pop(0)
            lost += self.lost_carried
            if not qualified:
                self.lost_carried = min(lost, LOST_MAX)
                self._count("CNT_REJECTED")
                continue
            self.lost_carried = 0
            self.plots.append(self._record(plot, spanned, min(lost, LOST_MAX)))
            if self.sink_stalled:
                self.held += 1
                self.unsent += 1
            else:
                self._count("CNT_REPORTED", regs.IRQ_PLOT)

    def _record(self, plot, spanned, lost):
        range_centroid = (32 * plot.sum_wr + plot.sum_w) // (2 * plot.sum_w)
        offset = rounded_ratio(plot.sum_wa, plot.sum_w)
        return pf.PlotRecord(
            flags=plot.flags, pseq=len(self.plots) & 0xFFFF, lost=lost,
            cells=plot.count, range_centroid=range_centroid,
            azimuth_centroid=(16 * plot.azimuth_first + offset) % (1 << 20),
            range_min=plot.range_min, range_max=plot.range_max,
            azimuth_first=plot.azimuth_first, azimuth_last=plot.azimuth_last,
            peak=plot.peak, peak_range=plot.peak_range,
            peak_azimuth=plot.peak_azimuth, sweeps=spanned,
            sum_w=min(plot.sum_w, (1 << 36) - 1), peak_time=plot.peak_time)
