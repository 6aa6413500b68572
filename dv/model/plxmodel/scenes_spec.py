# =============================================================================
# scenes_spec.py : scenes for the report path hold and merge room
# =============================================================================
from . import regs
from .casefile import RaceAnchor
from .model import REPORT_HELD
from .records import StreamBuilder
from .scene import q610
from .scenes import (BASE, DRAIN_GAP, PlxScene, empties, lead_in, level, pace,
                     queue_sweeps, settings, spots)

# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
SEEDS = {
    "plx_spec_rejected_held": 7301,
    "plx_spec_merge_room":    7302,
    "plx_spec_input_full":    7303,
    "plx_spec_walk_hold":     7304,
}


# -----------------------------------------------------------------------------
# Report path holding two plots
# -----------------------------------------------------------------------------
def plx_spec_rejected_held(seed=SEEDS["plx_spec_rejected_held"], plot_max=8):
    """Rejected closes into a stalled sink, with one and with two plots held.

    Plots of two cells qualify at MIN_CELLS 2 and plots of one cell do not.
    The first rejected plot closes while one plot is held, so it is taken
    and discarded. The second closes while two are held, so it keeps its
    queue entry until the sink is released, and the queue is full one close
    earlier than it would be without it.
    """
    build = StreamBuilder(seq=1, azimuth=0x1800, cells=1024)
    lead_in(build)
    stall = len(build.records)
    queue_sweeps(build, 1, 100, width=2)
    queue_sweeps(build, 1, 110, width=1)
    queue_sweeps(build, 1, 120, width=2)
    queue_sweeps(build, 1, 130, width=1)
    queue_sweeps(build, plot_max + 2, 140, width=2)
    release = len(build.records)
    queue_sweeps(build, 2, 700, width=2)
    empties(build, 3, 16)
    records = pace(build.records, gap=DRAIN_GAP)
    events = [(stall, None, "SINK", 1), (release, None, "SINK", 0)]
    return PlxScene("plx_spec_rejected_held", seed, records,
                    settings(GAP_AZ=0, MIN_CELLS=2), events=events,
                    plot_max=plot_max, params={"report_held": REPORT_HELD})


# -----------------------------------------------------------------------------
# Room freed by a merge
# -----------------------------------------------------------------------------
def plx_spec_merge_room(seed=SEEDS["plx_spec_merge_room"], plot_max=8):
    """PLOT_MAX plots open, two of which merge in the next pass.

    A new target below the pair comes before the merge in the stream and is
    lost to PLOT_FULL. A new target above the pair starts a plot in the room
    that the merge freed.
    """
    build = StreamBuilder(seq=70, azimuth=0x1900, cells=1024)
    lead_in(build)
    pair = spots([100, 104])
    others = spots(range(200, 200 + 40 * (plot_max - 2), 40))
    joined = spots(range(100, 105), 4.0)
    build.sweep(pair + others).advance(16)
    build.sweep(spots([50]) + joined + others + spots([900])).advance(16)
    build.sweep(joined + others + spots([900])).advance(16)
    empties(build, 4, 16)
    return PlxScene("plx_spec_merge_room", seed, build.records,
                    settings(GAP_R=1, GAP_AZ=2), plot_max=plot_max)


# -----------------------------------------------------------------------------
# Input FIFO full
# -----------------------------------------------------------------------------
def plx_spec_input_full(seed=SEEDS["plx_spec_input_full"], plot_max=256, opened=250,
                        burst=200):
    """A source faster than pk_cfar fills the input FIFO during a hold.

    An empty sweep ages `opened` plots, a FLUSH written during its pass
    follows it, and the next sweep's records are offered back to back
    meanwhile, so s_axis_tready falls once the FIFO is full. The empty
    sweeps after it wait until the flushed plots have left, because the
    model empties the close queue at once.
    """
    build = StreamBuilder(seq=300, azimuth=0x1A00, cells=4096)
    lead_in(build)
    build.sweep(spots(range(1000, 1000 + 4 * opened, 4))).advance(16)
    build.sweep([]).advance(16)
    held = len(build.records) - 1
    build.records[held].cycle = 5000
    following = len(build.records)
    build.sweep(spots(range(100, 100 + 4 * burst, 4))).advance(16)
    build.records[following].cycle = 5060
    drained = len(build.records)
    empties(build, 2, 16)
    build.records[drained].cycle = 5060 + 32 * opened
    events = [(following, "c5030", "CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)]
    return PlxScene("plx_spec_input_full", seed, build.records, settings(GAP_AZ=2),
                    events=events, plot_max=plot_max,
                    params={"tready_may_fall": 1})


# -----------------------------------------------------------------------------
# Input hold over a list of split plots
# -----------------------------------------------------------------------------
CFAR_BURST = 20
CFAR_SLOT = 8


def plx_spec_walk_hold(seed=SEEDS["plx_spec_walk_hold"], plot_max=128, burst=120):
    """A pk_cfar-like burst behind a pass and a flush over PLOT_MAX split plots.

    One run with a valley every 4 cells opens PLOT_MAX plots with a live
    boundary between each pair, which the walk of the empty sweep after it
    takes along with their plots. A FLUSH written during that pass follows it.
    The next sweep's records arrive as pk_cfar sends them, 20 back to back
    and then one every 8 cycles, and s_axis_tready must stay high.
    """
    build = StreamBuilder(seq=400, azimuth=0x1B00, cells=4096)
    lead_in(build)
    profile = (3.0, 6.0, 6.0, 3.0)
    split = [(100 + k, level(profile[k % 4]), BASE) for k in range(4 * plot_max)]
    build.sweep(split).advance(16)
    held = len(build.records)
    build.sweep([]).advance(16)
    pace(build.records[:held], slot=CFAR_SLOT)
    summary = build.records[held].cycle = build.records[held - 1].cycle + 4000

    following = len(build.records)
    build.sweep(spots(range(100, 100 + 4 * burst, 4))).advance(16)
    burst_start = summary + 3
    for k, record in enumerate(build.records[following:]):
        if k >= CFAR_BURST:
            record.cycle = burst_start + 3 * (CFAR_BURST - 1) + CFAR_SLOT * (k - CFAR_BURST + 1)
    drained = len(build.records)
    empties(build, 4, 16)
    build.records[drained].cycle = build.records[drained - 1].cycle + CFAR_SLOT * 4 * plot_max

    # The write falls inside the burst but during the pass, where the model
    # places it, before the sweep that the burst opens.
    flush = RaceAnchor("c%d" % (summary + 20))
    events = [(following, flush, "CTRL", regs.CTRL_ENABLE | regs.CTRL_FLUSH)]
    return PlxScene("plx_spec_walk_hold", seed, build.records,
                    settings(GAP_R=1, GAP_AZ=2, SPLIT_DROP=q610(2.0)),
                    events=events, plot_max=plot_max)


SCENES = {name: globals()[name] for name in SEEDS}
