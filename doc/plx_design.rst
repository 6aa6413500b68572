.. ============================================================================
.. plx_design.rst : plot extractor microarchitecture and unit interfaces
.. ============================================================================

==============================================
Papakura Plot Extractor Design Description
==============================================

1 Structure
===========

The extractor is a pipeline of four units with a register unit beside them.
``pk_plx_in`` parses and checks the input records, holds them in the input
FIFO and turns them into sweeps. ``pk_plx_run`` builds the runs of each
sweep. ``pk_plx_asc`` runs one streaming pass per sweep over the old list of
open plots and the runs, and owns the lists, the boundary queue, the plot
store and the free ids. ``pk_plx_fin`` takes closed plots from the close
queue, qualifies them, computes the centroids and sends the records. The top
``pk_plx`` instantiates the units and ``pk_rst_sync``, whose output is the
reset of every unit.

The units are listed in the table below.

============  =============================================================
Unit          Contents
============  =============================================================
pk_plx_in     Record parser and checks, input FIFO, sweep boundaries,
              elapsed sweeps, incomplete verdicts, stalled sweeps,
              configuration sampling, ENABLE and flush sequencing
pk_plx_run    Runs, valley split, extent cut, boundary queue reader
pk_plx_asc    Association pass, merge, ageing, azimuth split and extent,
              capacity, list banks, boundary queue, plot store, free ids
pk_plx_fin    Close queue, qualification, centroid division, record packing
pk_plx_csr    APB4 registers, status, counters, interrupt
============  =============================================================

Every handshake is valid and ready. A transfer takes place in a cycle in
which both are high, and the payload holds while valid is high and ready is
low. Formats and sizes are taken from ``rtl/include/pk_plx_defs.vh``.

2 Storage
=========

Every array goes through ``pk_ram_sp``, which has one port, a read latency of
one cycle and read data that holds until the next read. The arrays are given
in the table below with their sizes at PLOT_MAX = 256.

===============  ==============  =====  ==========  =======================
Array            Depth           Width  Owner       Access per cycle
===============  ==============  =====  ==========  =======================
Input FIFO       PLX_IN_DEPTH    144    pk_plx_in   Write on the third beat
                 (128)                              of a record, read in
                                                    other cycles
List bank 0, 1   PLOT_MAX        69     pk_plx_asc  Old bank read, new bank
                                                    written
Boundary queue   PLOT_MAX        13     pk_plx_asc  Read bank read by
bank 0, 1                                           pk_plx_run, other bank
                                                    written by the pass
Plot store       2 PLOT_MAX      377    pk_plx_asc  Pass first, pk_plx_fin
                                                    in free cycles
Free-id spill    2 PLOT_MAX      9      pk_plx_asc  One access, spill or
                                                    refill of the id pool
Close queue      PLOT_MAX        46     pk_plx_fin  Push first, pop in free
                                                    cycles
===============  ==============  =====  ==========  =======================

In synthesis, ``pk_ram_sp`` places an array of more than 4,096 bits on the
shallowest single-port SRAM macro family of the PDK that holds its depth
(256x48, 512x64, 1024x64, 2048x64, or 4096x16 with 4096x8), side by side
in width, with the last macro's spare bits written as zero. Arrays of 4,096
bits or fewer are flops. The table below gives the result at PLOT_MAX = 256,
15 macros in all.

=====================  ===========  ====================
Array                  Bits         Storage
=====================  ===========  ====================
Input FIFO             18,432       3 of 256x48
List bank 0, 1         17,664 each  2 of 256x48 each
Boundary queue 0, 1    3,328 each   Flops
Plot store             193,024      6 of 512x64
Free-id FIFO           4,608        1 of 512x64
Close queue            11,776       1 of 256x48
=====================  ===========  ====================

The free-id FIFO uses 9 of the 64 bits of its macro. The two boundary queue
banks stay just under the limit and hold about 6,700 flops with their read
multiplexers, a large share of the cells of ``pk_plx_asc``.

A list entry holds the plot id, the interval lo and hi, the age, the first
sweep's sequence number, the lazy INCOMPLETE bit and the boundary above the
plot (valid, kind and position). A store entry holds N, SW, SWR, SWA, the
smallest and largest range, the first and last sequence number and azimuth,
the peak level, range, azimuth and trigger time, the valley flag and level,
and the flags. A close queue entry holds the id, the lost count, MIN_CELLS,
MIN_SWEEPS and the flags to add (FLUSHED and the lazy INCOMPLETE).

The free ids are held in a pool of PLX_ID_POOL (8) flops in front of a
spill RAM of 2 PLOT_MAX entries. After reset the pool is filled from a
counter over 0 .. 2 PLOT_MAX - 1, and the RAM is read only once ids have
been spilled to it, so it needs no initialisation. An allocation takes the
id at the top of the pool.

Ids come back from two places. The pass returns the id left over by a merge
and the id of a close dropped at a full queue, at most one per cycle, and
the pool takes it in the cycle in which it is freed. The report unit returns
the id of every plot it takes from the queue, and the pool accepts it
(``asc_id_ready``) in a cycle that it begins with at most five ids. The
pool spills its top id to the RAM when it holds six or more and no
allocation is made, and it reads the RAM back when it holds fewer than four,
counting a read in flight. The RAM therefore sees at most one access per
cycle, the pool never holds more than eight ids, and a refill keeps pace
with one allocation per cycle, so the pool is empty only while the RAM is
empty and the counter has finished.

No allocation finds the free ids exhausted. Rule 7 allocates only while at
most PLOT_MAX - 1 plots are open, counting every close and merge earlier in
the pass. A split plot closes in the cycle before its successor takes an id,
so when PLOT_MAX plots are open and the close is dropped at a full queue,
its id is back in the pool in time for that allocation. The close queue holds at most PLOT_MAX ids, because it counts an
entry as used until the report unit's return of that entry's id has been
accepted. Every other id of the 2 PLOT_MAX is in the pool or the RAM,
because the pass puts an id into the pool in the cycle in which it frees it.
At least one id is therefore free at every allocation, and it is in the
pool. The pass has no path for a missing id, and an assertion checks that
one is always there.

3 Rates
=======

The input port takes one beat per cycle and the parser writes one FIFO entry
per record, so the FIFO is written at most every third cycle. ``pk_cfar``
sends at most 20 records back to back (its detection FIFO and summary queue)
and after that one record per 8 cycles.

The run builder takes one detection per cycle and pops one boundary per
cycle when the head boundary lies below the detection. After START it waits
for the new boundary head, which takes two cycles and is counted in
PLX_PASS_LAT. The pass takes one stream item per cycle. A plot and the
live boundary above it form one item when no run or new cut lies between
them, as on the walk after the last run, and two items otherwise. A run and
its new cut form one item. Store accesses of the pass add one cycle for each
plot that joins a component with a run and one for each store write, and
these are paced by the runs.

The input is held while a pass ends and a flush runs. After the last record
of a sweep, the pass walks the rest of the old list in one cycle per plot,
at most PLOT_MAX cycles, and a flush walks the new list in one cycle per
plot, at most PLOT_MAX more, within PLX_PASS_LAT cycles of pipeline. A hold
therefore lasts at most PLX_IN_HOLD = 2 PLOT_MAX + PLX_PASS_LAT cycles (544
at PLOT_MAX = 256), in which ``pk_cfar`` can send at most
20 + 544 / 8 + 1 = 89 records. PLX_IN_DEPTH is that figure rounded up to a
power of two, as the interface specification, Section 3.5, lists it. The
list reader loads the head of the new list as soon as a pass ends, so a
flush closes its first plot in its first cycle. Per sweep the work
is bounded by the sweep's length as well, because open plots hold disjoint
intervals, so the FIFO drains within every sweep of ``pk_cfar`` from 64 to
4,096 cells.

The report path takes one plot every PLX_SLOT (8) cycles, which is slower
than a sink that accepts every beat of five-beat records. It keeps pace with
the sweeps instead. Every plot starts from a run, a sweep of L cells holds at
most L runs, and it lasts 8 L + 85 cycles at ``pk_cfar``, so the close queue
only absorbs bursts such as a flush. The report unit can also wait for an id
return while the pass returns an id in every cycle, which delays the queue
but never the pass.

4 Unit interfaces
=================

4.1 Top
-------

The ports of ``pk_plx`` are those of the Papakura Plot Extractor Interface
Specification, Section 2. ``rst_n`` drives ``pk_rst_sync``, and every unit
takes ``clk`` and the synchronized reset ``rst_sync_n``. ``pk_rst_sync``
samples ``rst_n`` on every edge with no asynchronous clear, so the reset
asserts and releases just after an edge and no output changes between edges.

4.2 pk_plx_in
-------------

The parser checks each record as it arrives and counts it, so the counts
follow the port. It also finds the sweep boundaries on the record stream
alone, from the open sweep's sequence number, and writes into the FIFO, with
each record, whether it ends the open sweep without a summary, whether it
opens a sweep, the elapsed sweeps d and the verdict of a sweep that it ends.
A sweep that ends without its own summary is always incomplete, so the
parser keeps no summary flags beyond the record in hand. A four-entry prefetch buffer behind the RAM lets the sequencer take one
record per cycle, and the sequencer takes d as the difference of the
sequence numbers of consecutive sweeps. The sequencer behind the FIFO issues START, DET and END items to ``pk_plx_run``. It issues
a START only when no sweep is in progress, and a sweep is in progress from
its START until ``asc_pass_done``. A waiting START is issued in the cycle after
``asc_pass_done`` at the earliest, because a FLUSH or ENABLE write in the
cycle in which the pass ends only reaches ``csr_flush_req`` and
``csr_enable`` at the end of that cycle, and it must be seen before the
next sweep starts. This state drives the flush order and
never ends a sweep. STATUS.SWEEP (``in_sweep``) shows it, and it also rises
in the cycle after the last beat of a record that passed the checks while
no sweep is in progress and no flush is due, because that record starts its
sweep at once although it reaches the sequencer through the FIFO some
cycles later. Between sweeps it runs a flush when one
is due (``in_flush``, then wait for ``asc_flush_done``), and it serves a due
flush before a waiting START. While ``in_enabled`` is low, it issues no items
and only counts.

A counter of the cycles since the last beat accepted on ``s_axis`` marks the
open sweep as stalled once it reaches PLX_STALL_CYCLES with the FIFO empty.
When a flush is due and the open sweep has stalled, the sequencer issues an
END with ``in_incomplete`` set, the parser records that sequence number as
the last ended sweep, and the flush runs after the pass. A beat accepted in
the cycle of the stall restarts the count instead. The ports are listed in
the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
s_axis_*               --     --    Input stream of the top
csr_enable             1      in    CTRL.ENABLE
csr_flush_req          1      in    CTRL.FLUSH pending
csr_gap_r              2      in    Configuration, sampled at START
csr_gap_az             4      in
csr_split_drop         16     in
csr_ext_r              8      in
csr_ext_az             8      in
csr_min_cells          8      in
csr_min_sweeps         5      in
in_valid               1      out   Item valid
run_in_ready           1      in    Item accepted
in_kind                2      out   START (0), DET (1), END (2)
in_range               12     out   DET range
in_level               16     out   DET level X0
in_weight              16     out   DET weight w
in_incomplete          1      out   END: the sweep is incomplete
in_sw_seq              16     out   Sweep fields, set with START and held
in_sw_az               16     out
in_sw_time             64     out
in_sw_elapsed          16     out   d, 1 for the first sweep after reset
in_cfg_*               --     out   Sampled configuration, held to the next
                                    START
in_enabled             1      out   STATUS.ENABLED
in_sweep               1      out   STATUS.SWEEP
in_discard             1      out   STATUS.DISCARD
in_flush               1      out   Pulse, start a flush
asc_flush_done         1      in    Pulse, flush ended
asc_pass_done          1      in    Pulse, pass of the last END ended
in_rec_ok              1      out   Pulse, a record passed the checks
in_rec_err             1      out   Pulse, a record was dropped as an error
in_sweep_end           1      out   Pulse, a sweep ended
=====================  =====  ====  =========================================

4.3 pk_plx_run
--------------

The run builder passes START and END through in order and turns DET items
into RUN items. It emits at most one RUN per DET, plus the last run at END,
so it stalls only when ``pk_plx_asc`` does. The boundary queue head is
presented by ``pk_plx_asc`` from the bank that the previous pass wrote.
``pk_plx_asc`` clears ``asc_bq_loaded`` when it takes START and sets it once
the head of the new bank, or its emptiness, is on ``asc_bq_valid``,
``asc_bq_pos`` and ``asc_bq_kind``. The run builder takes no DET from the
cycle in which it offers START until ``asc_bq_loaded`` is high in a cycle
after START was taken, so the first detections of a sweep always see the
live boundaries. ``asc_bq_loaded`` is low in reset. The ports are listed in
the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
in_*                   --     in    Item stream and held sweep fields
run_in_ready           1      out   Item accepted
asc_bq_loaded          1      in    The head of this sweep's bank is shown
asc_bq_valid           1      in    A boundary is at the head
asc_bq_pos             12     in    Boundary b, between b and b+1
asc_bq_kind            1      in    Valley (0) or extent (1)
run_bq_pop             1      out   Head boundary consumed
run_valid              1      out   Item valid
asc_run_ready          1      in    Item accepted
run_kind               2      out   START (0), RUN (1), END (2)
run_lo, run_hi         12     out   First and last range
run_cells              8      out   Cell count
run_sw                 24     out   Sum of w
run_swr                36     out   Sum of w r
run_peak               16     out   Peak level
run_peak_range         12     out   Peak range
run_cut_lo             2      out   [0] cut at the low end, [1] its kind
run_cut_hi             2      out   [0] cut at the high end, [1] its kind
run_new_cut            1      out   The high cut is new, at run_hi
run_incomplete         1      out   END: the sweep is incomplete
=====================  =====  ====  =========================================

A detection takes one cycle. The valley snapshot (cells, sums and r(v)) is
loaded in the cycle the candidate changes, and a confirmed valley emits the
snapshot as a RUN and keeps the difference as the current run in the same
cycle. Boundaries below the current run's last range are popped first, one
per cycle, before the detection is taken. The items enter through a
two-entry buffer, so ``run_in_ready`` depends on flops alone.

``pk_plx_asc`` presents the head of the new read bank, or ``asc_bq_valid``
low for an empty bank, from the third cycle after the cycle in which it
accepts START, and after a pop it presents the next head, or
``asc_bq_valid`` low, in the following cycle. The run builder takes no
detection before that third cycle.

4.4 pk_plx_asc
--------------

The association unit runs the pass of the interface specification, Section
4, one stream item per cycle. On START it swaps the list banks and the
boundary queue banks and latches the sweep fields. On END it walks the rest
of the old list, writes the last held entry and pulses ``asc_pass_done``. On
``in_flush`` it walks the list from that cycle, pushes one plot per cycle to
the close queue with FLUSHED, empties the list and pulses
``asc_flush_done`` in the cycle after the last push. The qualification
values pushed with a close are those of the sweep of the pass, held on
``in_cfg_*`` until the next START, so a flush pushes those of the last sweep
that started before it. The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
run_*                  --     in    Run stream
asc_run_ready          1      out   Item accepted
in_sw_*, in_cfg_*      --     in    Sweep fields and configuration
in_flush               1      in    Pulse, start a flush
asc_flush_done         1      out   Pulse, flush ended
asc_pass_done          1      out   Pulse, pass ended
asc_bq_*, run_bq_pop   --     --    Boundary queue head (4.3)
asc_cq_push            1      out   Close queue push
fin_cq_full            1      in    Close queue full, push is a drop
asc_cq_id              9      out   Plot id (PLX_ID_W)
asc_cq_lost            16     out   Drops since the last push
asc_cq_min_cells       8      out   Qualification values in force
asc_cq_min_sweeps      5      out
asc_cq_flags           8      out   Flags to add
fin_st_rd              1      in    Store read request, held until granted
fin_st_id              9      in    Plot id to read
asc_st_gnt             1      out   Read issued in this cycle
asc_st_rvalid          1      out   Store entry valid, one cycle after grant
asc_st_rdata           377    out   Store entry
fin_id_free            1      in    Return an id
fin_id                 9      in    Id returned
asc_id_ready           1      out   Id accepted, high while the pool will
                                    hold at most five ids
asc_open               13     out   Open plots
asc_plot_full          1      out   Pulse, a plot was not started
asc_dropped            1      out   Pulse, a close was dropped
=====================  =====  ====  =========================================

The pass keeps bounded state: the heads of the three sources, the current
component (whether it holds a run and a plot, the largest hi of its plots
and of its runs, the first plot's pending extent test, the truncated flag
and the count of merged plots), one accumulator for the merged plot and one
for the runs, the held list entry with its boundary, the pending boundary
group and a flag saying that an entry was written below it, the open count,
the drop count and the previous sweep's verdict. The pending group keeps
only its lowest boundary, and a boundary that arrives before any entry is
written above the group joins it and is dropped. The truncated flag, set by
any extent close of the component, is ORed into the merged plot and into a
plot that the runs start when the component ends.

A plot whose live boundary comes before the next run and new cut is taken
together with that boundary. The boundary ends the plot's component, but its
finish waits for the next item, because one slot carries at most one finish.
The component is sealed meanwhile, so that nothing joins it, and the boundary
goes down in the slot of that finish. A plot that would age out behind a
sealed component instead forms a sealed component of its own, which closes
at its finish. Its close thus follows that of the sealed component in the
next slot, because one slot carries at most one close.

The pass schedule is given in the table below, by stage.

=====  ====================================================================
Stage  Work
=====  ====================================================================
A0     Choose the item with the smallest key, run first on a tie
A1     Component decision, age and extent tests, store read of a joining
       plot, age-out close
A2     Store data. Rebase of the accumulator or the member, one 36 x 16
       multiplier
A3     Accumulate. At the component's end: split test, SWA update of the
       extending sweep (second use of the multiplier)
A4     Store writes (a split close, then the plot), id allocation and
       return, close queue push, list write of the entry held from the
       previous component, boundary keep
=====  ====================================================================

An item waits in A0 while a store write of the previous component holds the
port, so a component with runs costs at most one stall cycle per write. A
split close is pushed and its store entry written in the component's finish
cycle, and the successor's id allocation, store write and list entry id
follow in the empty slot behind it. A4
makes at most one id event per cycle: the allocation for a new plot with its
store write, the return of a merge member's id, or the return of the id of a
dropped close.

4.5 pk_plx_fin
--------------

The report unit pops the close queue, reads the plot's store entry, returns
the id, qualifies the plot and, when it is reported, divides and packs the
record. It holds at most PLX_FIN_HELD (2) qualified plots after the queue,
one in each divider lane. A lane keeps its plot from the store read until the
last beat of the record is accepted, so one lane can send while the other
divides. A store read is requested only when the lane that will take the plot
is free and no id waits. The id is offered on ``fin_id_free`` in the cycle
after the store entry arrives and held until ``asc_id_ready``, and the queue
entry counts as used until its id is accepted. The lost count of a rejected
plot is added, saturating at 65,535, to a carried count, which the next
reported plot adds to its own before the carried count is cleared.
The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
asc_cq_*               --     in    Close queue push side (4.4)
fin_cq_full            1      out   Occupancy is PLOT_MAX, counting
                                    entries until their ids are accepted
fin_st_*, asc_st_*     --     --    Store read port (4.4)
fin_id_*               --     --    Id return with asc_id_ready (4.4)
m_axis_*               --     --    Output stream of the top
fin_reported           1      out   Pulse, last beat of a record accepted
fin_rejected           1      out   Pulse, a plot failed qualification, one
                                    cycle after its store entry arrived
=====================  =====  ====  =========================================

The two centroid divisions use two divider lanes. Each lane is a restoring
radix-4 divider that gives two quotient bits per cycle, computing RC (16
bits) and the magnitude of AO (20 bits) side by side in 10 cycles. Plots
alternate between the lanes, so each lane takes one plot every 16 cycles and
the pair keeps the PLX_SLOT rate. The dividend is 32 SWR + SW or
32 abs(SWA) + SW and the divisor 2 SW, so no divide operator is needed.
A negative SWA enters as its complement with a carry into the dividend sum.
The last step selects AC among four sums formed beside it, one for each
value of the last digit, and beat 0 is loaded a step before the end. A plot
thus occupies its lane for 15 cycles with a sink that accepts every beat.

4.6 pk_plx_csr
--------------

The register unit decodes APB4 as in the interface specification, Section 6,
and drives the configuration and CTRL fields to ``pk_plx_in``.
STATUS.FLUSHING is high while FLUSH is pending, while ENABLE is clear and
``in_enabled`` is set with ``in_sweep`` low, in the ``in_flush`` cycle and
from then until ``asc_flush_done``. A flush due from a cleared ENABLE
therefore shows in the cycle in which SWEEP falls at the end of the pass,
and STATUS never reads idle before that flush runs. FLUSH pending
clears on ``asc_flush_done`` unless FLUSH is written with 1 in the same
cycle, which leaves it set for a second flush. The event pulses of the other
units increment the counters and set IRQ_STATUS bits, and ``irq`` is
registered. ``pready`` is the synchronized reset itself, and
``s_axis_tready`` of ``pk_plx_in`` is gated by it, so both rise in the first
cycle in which the units are out of reset. Read data and the error are
registered in the setup cycle. An access whose setup cycle fell in reset has
no registered value, and it is answered from the decode in its access
cycle. The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
APB4 signals           --     --    As the top, ``pready`` low in reset
csr_enable             1      out   CTRL.ENABLE
csr_flush_req          1      out   FLUSH pending
csr_gap_r .. csr_*     --     out   Configuration registers (4.2)
in_enabled, in_sweep,  1      in    STATUS bits
in_discard
in_flush               1      in    Pulse, a flush started
asc_open               13     in    STATUS.OPEN
in_rec_ok, in_rec_err  1      in    Counter and interrupt events
in_sweep_end           1      in
asc_plot_full          1      in
asc_dropped            1      in
asc_flush_done         1      in
fin_reported           1      in
fin_rejected           1      in
irq                    1      out   Interrupt
=====================  =====  ====  =========================================

5 Assertions
============

Each handshake carries a stability assertion. The units also assert that the
old list is read in ascending lo with disjoint intervals, that boundary
positions rise within a bank, that no id is allocated twice or returned
while free, that a free id is there at every allocation, that the id
pool never holds more than eight ids, that the close queue and input FIFO
never push when full, that the run builder takes no DET while
``asc_bq_loaded`` is low, and that the open count equals the entries written
by the last pass. The id budget is checked in every cycle: the open count
equals the ids owned by open plots, open and closed plots each own at most
PLOT_MAX ids, and an allocation finds fewer than PLOT_MAX open. STATUS is
checked to read SWEEP while a record of a startable sweep waits in the
input and until the pass ends, and FLUSHING while a flush is due. The open
count holds while the association unit is idle. A flush finds the list
head loaded and closes a plot in every cycle until its last, a sealed
component exists only inside a pass, and no slot carries both a finish and
the close of its own item. No sweep starts in the cycle in which a pass
ends, and the input is held at a pass end, with at most one flush, for at
most PLX_IN_HOLD cycles.

6 Open points
=============

* The store entry width (377 bits) follows from the fields above, and the
  store can be split by field if the layout prefers narrower macros.
