.. ============================================================================
.. design.rst : detector microarchitecture and unit interfaces
.. ============================================================================

=====================================
Papakura-CFAR Design Description
=====================================

1 Structure
===========

The block has one clock (``clk``) and one asynchronous active-low reset, which
``pk_rst_sync`` samples on every edge with no asynchronous clear, so the
block enters and leaves reset only just after an edge. Two halves share a ping-pong pair of
sweep buffer banks. The ingest half (``pk_ing``) integrates group g+1 into one
bank while the detector half reads group g from the other. Once a detector
sweep starts, every detector stage advances every cycle and no unit applies
backpressure to another. Report backpressure stops at the report FIFO in
``pk_rpt``.

The units and their module files are listed in the table below.

============  =============================================================
Unit          Contents
============  =============================================================
pk_ing        AXI4-Stream input, trigger time, square-law power, saturating
              integration, the two banks, ownership and descriptors, errors
pk_win        Detector sequencer, bank fetches, log2 converter, edge flags
pk_win_tap    Clutter map tap, registered from the slot beat, with the
              group fields latched at ``win_take``
pk_rank       Leading and lagging sorters, running sums, descending walk
pk_cen        Censoring tests, three depths per cycle, depth selection
pk_exc        Excision greater-of loop
pk_thr        Mode selection, delay matching, excision hand-off, map return
              and decision compare, around ``pk_thr_early`` (CA, GO, SO and OS thresholds)
              and ``pk_thr_cens`` (ACOSD and ACCAD thresholds)
pk_rpt        Decision port, records, FIFOs, per-sweep counts, histogram
pk_csr        APB4 registers, shadow and active sets, counters, interrupt
============  =============================================================

The register unit ``pk_csr`` only connects the four modules in the table
below.

=============  ============================================================
Module         Contents
=============  ============================================================
pk_csr_apb     Address decode, range checks, access phase, write strobes
               and read data
pk_csr_cfg     Commit state machine, control, shadow and active
               configuration, scalar constants
pk_csr_tables  Shadow and active per-depth tables
pk_csr_status  Event counters and interrupt
=============  ============================================================

No register array is read with an index that can pass its end. The shadow
tables and the depth histogram are read through views of 2^n entries whose
spare entries are zero, and the shadow scalar constants through one compare
per slot. The elaboration check (``make elab``) fails on any such read.

Shared include files are ``rtl/include/pk_defs.vh`` (formats, mode codes,
flags and the latency figures) and ``rtl/include/pk_regs.vh`` (the register
map). The three threshold modules also share ``rtl/include/pk_thr_sched.vh``,
which holds their widths and the stage schedule up to the decision cycle.
``rtl/include/pk_cmap_link.vh`` holds the return latency PK_CMAP_LAT, the tap
widths and the CMAP_MODE codes, and is read by the clutter map as well.
Every latency figure in ``pk_defs.vh`` is exact and independent of data,
mode and depth.

2 Detector schedule
===================

A sweep starts when a bank is ready and the previous sweep has drained
(``rpt_busy`` low). ``pk_win`` pulses ``win_take`` for one cycle, and
``pk_csr`` copies the shadow set into the active set in that cycle when the
descriptor carries the commit tag. The active configuration is stable from
the cycle after ``win_take`` until the next ``win_take``.

The prologue is ``PK_PROLOGUE`` cycles long for every configuration. It sends
one clear beat to ``pk_rank`` and then loads lagging cells G+1 .. G+K-1 at one
per cycle. Slot r (r = 0 .. L-1) then starts at cycle ``PK_PROLOGUE + 8r``
after ``win_take``. In each slot the sequencer reads three cells from the bank
in the first three cycles: the cell under test r, the lagging insert r+G+K and
the leading insert r-G-1, each only when it lies inside the sweep. The
slot's update beat to ``pk_rank`` carries the two inserts, the two removal
flags (lagging r+G for r >= 1, leading r-G-K-1) and the CUT fields, and has
``win_upd_slot`` set. Its cycle within the slot is fixed.

The cycle of each step of cell r, counted from the ``win_take`` cycle, is
given in the table below. Every figure holds for every N, G, mode and depth.

==============================================  ==============
Step                                            Cycle
==============================================  ==============
Clear beat to ``pk_rank``                       9
Prologue loads of lagging cells G+1 .. G+K-1    10 .. K+8
Bank read of the CUT r                          32 + 8r
Slot update beat (``win_upd_slot``)             41 + 8r
Tap beat (``tap_valid``)                        42 + 8r
First walk beat (``rank_walk_first``)           47 + 8r
Map return captured (``map_capture``)           48 + 8r
Depth from ``pk_cen`` (``cen_valid``)           71 + 8r
Excision threshold (``exc_valid``)              54 + 8r
Decision from ``pk_thr`` (``thr_dec_valid``)    92 + 8r
Decision port (``dec_valid``)                   93 + 8r
==============================================  ==============

The decision latency D, from the CUT's bank read to ``dec_valid``, is
therefore 61 cycles, and the last decision of a sweep of L cells appears
85 + 8L cycles after ``win_take``.

3 Unit interfaces
=================

3.1 Ingest to sequencer
-----------------------

``ing_desc_valid`` is high while a bank is ready, and the ``ing_desc_*``
fields describe the oldest ready group. ``win_take`` is a one-cycle pulse
that moves that bank to detecting, and ``ing_desc_*`` must be sampled in the
same cycle. ``win_release`` is a one-cycle pulse after the last bank read of
the sweep, which frees the bank. ``win_rd_en`` and ``win_rd_addr`` read the
detecting bank, and ``ing_rd_data`` holds the power ``PK_BANK_RD_LAT``
cycles later, already forced to zero at or beyond the written-length mark.

3.2 Sequencer to ranking
------------------------

An update beat has ``win_upd_valid`` high. A clear beat (``win_upd_clear``)
empties both sorters and zeroes the running sums, and carries nothing else.
Other beats may insert one cell into each sorter (``win_*_ins`` with level
and range index) and remove the oldest entry of each sorter (``win_*_rem``).
A removal and an insertion in one sorter on one beat form one step. Prologue
beats carry one lagging insert each and may arrive on consecutive cycles.
Slot beats arrive exactly 8 cycles apart and carry ``win_upd_slot`` with the
CUT fields: range index, level X0, ``win_cut_first``, ``win_cut_last`` and
the in-use flags ``win_lead_use`` and ``win_lag_use``. At least one in-use
flag is always set.

3.3 Ranking outputs
-------------------

``PK_RANK_LAT`` cycles after a slot beat, ``pk_rank`` starts a walk of exactly
eight beats on consecutive cycles (``rank_walk_valid``, first beat
``rank_walk_first``, last beat ``rank_walk_last``). Every walk beat has four
lanes. Lane i of beat b carries rank j = n - 3b - i, its level X(j), and the
prefix sums S1(j) and S2(j) of the j lowest levels of the window in use, with
``rank_walk_lane_valid[i]`` set when j >= 1. Lane 3 repeats as lane 0 of the
next beat. Ranks count the in-use subwindows only, and ties in level are
ordered by range index, the older cell ranking lower.

The per-slot fields (``rank_n``, ``rank_t1``, ``rank_t2``, ``rank_sum_lead``,
``rank_sum_lag``, ``rank_x1``, ``rank_cut_*``, ``rank_lead_use``,
``rank_lag_use`` and the sorter contents ``rank_*_level`` and
``rank_*_valid``) are valid from ``rank_walk_first`` and hold for the eight
beats. The sums count only the subwindows in use, except ``rank_sum_lead``
and ``rank_sum_lag``, which always hold their own subwindow's sum. The
sorter contents are in ascending key order from entry 0 with valid entries
first.

3.4 Censoring, excision and threshold
-------------------------------------

``pk_cen`` pulses ``cen_valid`` exactly ``PK_CEN_LAT`` cycles after
``rank_walk_first`` with the depth d and X(d), S1(d) and S2(d). ``pk_exc``
pulses ``exc_valid`` exactly ``PK_EXC_LAT`` cycles after ``rank_walk_first``
with the excision threshold and kept count. Both hold their outputs until the
next pulse. ``pk_thr`` issues ``thr_dec_valid`` exactly ``PK_THR_LAT`` cycles
after ``rank_walk_first`` in every mode, and ``pk_rpt`` drives the decision
port ``PK_RPT_LAT`` cycles later.

``pk_cen`` runs its tests on a copy of the walk delayed by one slot, because
the backward reference X(p_e), S1(p_e) and S2(p_e) arrives as late as lane 3
of the last beat (N = 48, p = 24). The unit takes that row from the live
walk as it passes rank p_e, registers it in the first delayed beat and holds
it for the eight delayed beats, in which every backward test reads it. A
forward test reads X(k), S1(k) and S2(k) from its own lane of the delayed
beat. The same row is the backward default depth, and the forward default
(n, X(n), S1(n) and S2(n)) is taken at ``rank_walk_first``. The tests and
the depth selection take 16 cycles from the first delayed beat, so
PK_CEN_LAT is 24 cycles in every mode and direction.

3.5 Clutter map tap and return
------------------------------

``pk_win_tap`` registers the slot beat's CUT fields, so ``tap_valid`` follows
``win_upd_slot`` by ``PK_TAP_LAT`` (1) cycle, and holds them until the next
beat. It latches the descriptor's L, M, azimuth, sequence number and flags
at ``win_take``. The previous sweep has made its last decision by then, so
the group fields never change under a tap beat.

The return of a slot arrives AT_MAP = PK_TAP_LAT + PK_CMAP_LAT -
PK_RANK_LAT = 1 cycle after ``rank_walk_first`` (``map_capture``), long
before the CFAR threshold. ``pk_thr`` therefore compares it with the CUT
level, which it holds from ``rank_walk_first``, and decodes CMAP_MODE in the
capture cycle. The four results (map forced, map if greater, map hit and the
map threshold) ride a ``pk_thr_hold`` chain of HOPS_MAP = 4 hops to the
decision cycle. There the CFAR hit and the compare of the map threshold with
the CFAR threshold run side by side, and one select picks the threshold, the
hit and the MAP bit. The path from the mode select of the CFAR threshold to
the decision register gains one 16-bit compare and one 2-to-1 select. The
capture cycle must lie between 1 and ``PK_THR_LAT`` - 2, which
``pk_thr_chk`` checks at the start of simulation, so PK_CMAP_LAT can range from 6 to 40
without a change to the schedule. ``pk_rpt`` registers the MAP bit with the
decision and places it in bit 32 of the record's first beat.

3.6 Registers to units
----------------------

``csr_mode``, ``csr_dir``, ``csr_n``, ``csr_p``, ``csr_kos``, ``csr_g``,
``csr_cmap_mode``, the scalar constants and the per-depth tables are the active set. Table entry k
of ``csr_cen_full`` sits at bits ``[(k-1)*20 +: 20]`` for k = 1 .. N_max-1,
entry d of ``csr_thr_full`` at ``[(d-1)*20 +: 20]`` for d = 1 .. N_max, and
the edge tables likewise up to K_max-1 and K_max. ``csr_ing_m`` is the M for
a group that starts in this cycle and ``csr_ing_tag`` says that such a group
takes the commit tag. ``pk_ing`` pulses ``ing_group_start`` when a group
starts and ``ing_tag_drop`` when it discards a tagged group.

3.7 Reports
-----------

``pk_rpt`` latches the descriptor fields at ``win_take``. ``rpt_busy`` is high
from the cycle after ``win_take`` until the cycle after the sweep's last
decision. ``rpt_sweep_done`` pulses when a sweep's summary is formed, and
``rpt_sum_*`` and ``rpt_hist_data`` (bin ``csr_hist_bin``) show the readable
copy, which is frozen while ``csr_hold`` is set.
