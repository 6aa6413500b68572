.. ============================================================================
.. design_review.rst : review findings against the plan
.. ============================================================================

========================
Design Review Findings
========================

The plan was reviewed against the requirements before the RTL was written,
by working concrete cases through it at limits, under errors and across
mode changes, and by recomputing its budgets. A second reading of the plan
added cases 8 to 12, and a review of the finished RTL against the
specification added case 13, which changed the commit rule. The table below gives each failing case, its severity,
the fix, and the test or run that covers it. Test names are the top-level
cases run by ``make test`` unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At N = 48 and G = 4 the prologue loaded lagging cells 5 .. 28 and
       slot 0 inserted cell 28 again, so CUTs 0 .. 22 held cell 28 twice and
       lacked one cell. N = 8 and G = 0 failed the same way.
     - High
     - The prologue loads G+1 .. G+K-1. Slot r inserts r+G+K and r-G-1 and
       removes r+G (r >= 1) and r-G-K-1, each only inside the sweep.
     - ``review_edges``, ``ca_family``, the pk_rank unit test, the sorter
       multiset assertion and ``make formal``
   * - 2
     - ACOSD at CUT 10 (N = 48, G = 4) took X(1) from the incomplete leading
       subwindow and raised T from 18.0 to 26.0, missing a target at 20.0.
       The sorters were never emptied between sweeps.
     - High
     - Only the subwindows in use feed the walk, X(1), the totals and
       excision. The prologue clears both sorters and the sums.
     - ``review_edges`` with a low cell planted in the incomplete subwindow,
       and back-to-back sweeps with different data
   * - 3
     - For P = 2^30 + 2^23 + 15,032 exact rounding gives level 30,732 and a
       64-segment chord gives 30,731. Both meet 0.002, but a model using one
       and RTL using the other differ by one code.
     - High
     - The level is defined by the converter's integer arithmetic, which the
       model implements. The 0.002 bound is checked separately against
       double precision.
     - The log2 unit test (bit for bit and against double precision) and
       every top-level case
   * - 4
     - After reset N, p, kos and M were 0, so a group never completed and
       held its bank. With N and p in separate registers, (48, 24) could not
       reach (16, 8) in either write order.
     - High
     - Legal reset values for the shadow, active and ingest settings. Mode,
       direction, N, p, kos and G share DET_CFG and are checked together.
     - ``reset_defaults`` and ``config_steps``
   * - 5
     - With the sink stalled through sweeps s and s+1, the summary of s+1
       was dropped and no record carried its overflow flag.
     - Medium
     - Summaries have their own queue. A full queue merges the new summary
       into the newest queued one with a lost count and the OR of the flags.
     - ``sink_stall``
   * - 6
     - A one-beat sweep, a header and cell 0 of the next sweep read cell 0
       four cycles after its last read, and beats accepted at cycles 0 and 3
       put a read and a write in one cycle. Either loses a term for M >= 2.
     - Medium
     - ``s_axis_tready`` is high only on one phase of a free-running phase
       bit, and a beat's write lands before the cell can be read again.
     - ``input_errors`` with one-beat and short sweeps at M >= 2 and
       irregular gaps
   * - 7
     - The formal build at N = 8 with a 32-cell buffer cannot hold L = 64,
       yet the range check refused every L below 64.
     - Low
     - L_min and L_max derive from the top parameters.
     - ``make formal`` on the reduced build
   * - 8
     - A new M and the constants for it took effect on different groups, so a
       group integrated with M = 1 could be detected with M = 16 offsets.
     - High
     - M is part of the shadow set. The first group that starts after COMMIT
       takes the new M and a tag, and the detector copies the rest of the set
       when that group's sweep starts.
     - ``config_steps``, ``midsweep_reprogram`` and ``registers`` (COMMIT
       with a group in flight)
   * - 9
     - An unfinished group survived a disable and absorbed the sweeps sent
       after re-enabling, with the old trigger time and azimuth.
     - High
     - Clearing ENABLE discards the open group and frees its bank.
     - ``input_errors`` and ``enable_midsweep`` (ENABLE cleared mid-group
       and set again)
   * - 10
     - Table writes made while COMMIT was pending gave one sweep a mixture of
       two constant sets.
     - High
     - Shadow writes are refused with ``pslverr`` while a commit is pending.
       A commit with no group in flight copies at once.
     - ``config_steps`` and ``midsweep_reprogram`` (refused writes while
       pending), ``same_cycle`` (shadow write in the cycle of the copy)
   * - 11
     - A trigger in the cycle of its header's acceptance could give the
       sweep the previous trigger time, depending on the input phase.
     - Medium
     - A trigger in the cycle of header acceptance belongs to that header.
     - ``input_errors`` and ``same_cycle`` (trigger in the acceptance
       cycle)
   * - 12
     - The histogram and summary could change between the reads of one
       sweep's words.
     - Medium
     - CTRL.HOLD freezes the readable summary and histogram together.
     - ``registers`` (HOLD across a sweep end) and ``same_cycle`` (reads
       and a HOLD write in the cycle of the sweep end)
   * - 13
     - A commit requested while the detector was busy, followed by a stop
       of the input, stayed pending for good. Every shadow write was then
       refused until a header arrived or the block was reset.
     - Medium
     - A pending commit that no group has tagged is copied in the first
       cycle in which the detector is idle, both banks are free and no group
       starts.
     - ``commit_idle``

Plot extractor
==============

The plan of the plot extractor was reviewed against the requirements and the
detector's record specification in the same way, before any of its RTL was
written. The table below gives each failing case, its severity, the fix and
the case that covers it. The cases run against the reference model of the
extractor.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - GAP_R = 0. Targets in cells 100 .. 110 and 111 .. 121 were cut at a
       valley in one sweep. In the next the dip at 110 was shallow, one run
       100 .. 121 arrived, and because the run builder cannot see the old
       list, the run touched both plots and merged them.
     - High
     - The pass writes every live boundary into a ping-pong boundary queue,
       and the next sweep's run builder cuts any run that crosses one.
     - ``plx_sticky_cut``, a deep valley followed by shallow ones
   * - X2
     - A band detected in nearly every cell, with misses that move from
       sweep to sweep, chains every run into one plot over 4,096 cells per
       sweep. A 16-bit count wrapped at sweep 17 and a 32-bit sum of w at
       sweep 155, putting the centroid outside the plot.
     - High
     - Widths for 4,096 x 255 cells: 20-bit count, 36-bit sum of w, 48-bit
       sum of w r and signed 52-bit sum of w da. The extent test is made on
       each plot before it merges, so no plot spans more than EXT_AZ sweeps.
     - ``plx_band``, a band for EXT_AZ sweeps with count, sums and centroids
       against the model
   * - X3
     - FLUSH with 256 plots open, then a dense sweep 85 cycles after the
       summary. The report path takes a plot per 8 cycles, so the flush
       lasted 2,048 cycles, the input FIFO filled and ``pk_cfar`` dropped
       detections.
     - High
     - A close queue of PLOT_MAX entries and 2 PLOT_MAX store entries and
       ids. A close into a full queue is dropped and counted, the flush
       takes at most PLOT_MAX cycles and the input FIFO is sized on it.
     - ``plx_flush_full``, with a stalled sink, checking that
       ``s_axis_tready`` never falls
   * - X4
     - After the fix of X1, the plot on one side of a live cut closed by
       azimuth split and restarted. The cut was tied to the two old plots,
       so it ended and a shallow run merged the new plot with the other
       one. An extent close on one side failed the same way.
     - Medium
     - The cut belongs to the range boundary, is held with the list entry
       below it, and lives while the new list has a plot next to it on both
       sides, whichever plots those are.
     - ``plx_cut_split`` and ``plx_cut_extent``
   * - X5
     - The plot record fields need about 289 bits, which do not fit in four
       64-bit beats.
     - Medium
     - Five beats with tlast on the fifth. One plot per 8 cycles is no
       slower than a sink that takes every beat.
     - ``plx_record``, field by field, with a sink that never stalls and one
       that stalls at random
   * - X6
     - A reset of the extractor alone, or ENABLE set, in the middle of a
       sweep gave plots that lacked their earlier cells without a mark.
     - Low
     - Plots extended in the first sweep after reset or ENABLE carry
       INCOMPLETE.
     - ``plx_reset_midsweep`` and ``plx_enable_midsweep``

The review also noted that a plot closed by azimuth split keeps the sweeps
from its valley up to the sweep before the rise, which biases its centroids
toward the second target. The specification keeps that behaviour and states
it.
