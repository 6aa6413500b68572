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
specification added case 13, which changed the commit rule. Cases 14 to 17
come from a reading of the released detector against the thesis and its
interface, and from a review of the plan that mends them. The table below
gives each failing case, its severity, the fix, and the test or run that
covers it. Test names are the top-level cases run by ``make test`` unless
another target is named.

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
   * - 14
     - Backward ACOSD and ACCAD at N = 36, p = 24 with six interferers at
       35 dB in every window. Each backward test took its reference from
       the k lowest levels, as the forward test does, so two interferers of
       similar strength hid each other and d = n in nearly every window.
       The thesis (Automatic censoring OS-CFAR in lognormal and Weibull
       clutter, sections 4.2.2 and 4.3.3) takes the reference from the p
       lowest samples.
     - High
     - Every backward test takes X(p_e), S1(p_e) and S2(p_e) as its
       reference, and the backward tables are generated again. The
       requirements' sentence on the test against the k lowest is the
       forward test, and they name the thesis as the source of both.
     - ``backward_interferers``, the interferer vectors of ``make
       test-cen``, and ``make stats`` on every backward point
   * - 15
     - The p_e row of the walk arrives in its last beat, after the backward
       tests of the first beats would need it, so the tests could not end
       by the censoring unit's old latency at N = 48, p = 24.
     - High
     - The censoring unit runs its tests on a copy of the walk delayed by
       one slot, with the p_e row held. D grows from 53 to 61 cycles in
       every mode, and a sweep of 4,096 cells still ends within 33,000
       cycles.
     - ``make timing``, ``make formal`` (schedule and pipeline proofs) and
       the latency assertions of the censoring unit
   * - 16
     - ``cmap_idle_valid``: ``map_valid`` held high outside the return
       cycles, which the interface allows, stopped the run at a port
       checker assertion.
     - Low
     - The port checker looks at the map return in return cycles only.
     - ``cmap_idle_valid``
   * - 17
     - ``rst_n`` of ``pk_cfar`` alone falls between edges while a report
       beat is offered and taken. ``m_axis_*`` and ``tap_*`` were cleared
       at once by the synchronized reset and registered by ``pk_plx`` and
       ``pk_cmap`` in the same edge, so one mixed beat could open a sweep
       that the detector never sent.
     - High
     - The reset synchronizer samples ``rst_n`` on every edge with no
       asynchronous clear, so every output changes only at a clock edge
       and the block is in reset from the second edge after the fall. The
       unit layouts time the synchronized reset with recovery and removal
       checks.
     - ``reset_edge``, ``reset_input`` and ``reset_sink``, which check
       every output across each fall of ``rst_n``, and ``make pnr``

Plot extractor
==============

The plan of the plot extractor was reviewed against the requirements and the
detector's record specification in the same way, before any of its RTL was
written. The table below gives each failing case, its severity, the fix and
the case that covers it. The cases run against the reference model of the
extractor.

The interface specification and design description that followed the plan
depart from it in two places. Components are formed in stream order rather
than as the full closure of touching runs and plots, and the azimuth extent
is tested on each plot before it merges. Both changes, and the specification
as a whole, were reviewed again in the same way. Rows X7 to X18 give the
result, and the specification and design description apply their fixes.
The cases named for them are planned and have not yet run. Rows X19 to X21
are gaps in the specification that were found when random scenes were
written from it, and the specification now settles each. Rows X22 and X23
give the review of the association's rework, in which the walk and the
flush take one cycle per plot.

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
   * - X7
     - Stream-order components (first departure). GAP_R is raised from 1 to
       3 while plots A [100, 103] and B [106, 110] are open. The next run,
       [107, 112], touches both but has a higher key than B, so it joins B
       alone and A ages. The two merge one sweep later, and with
       GAP_AZ = 0 plot A closes on its own. With a fixed GAP_R and no
       discarded boundary, open plots with no live boundary between them
       lie at least GAP_R + 2 cells apart, so a run that touches both
       starts below the upper one and stream order gives the closure.
     - Low
     - None in steady state. The rule is kept, and the specification states
       that components are the whole closure while GAP_R has not been
       raised, and that after a raise the two plots merge only in a later
       sweep. The boundary groups of X9 remove the other way in which such
       plots arise.
     - ``plx_gap_r_raise``
   * - X8
     - Extent before merge (second departure). EXT_AZ = 4, GAP_R = 1. Plot
       A [100, 105] began in sweep 10 and plot B [108, 110] in sweep 12.
       In sweep 14 the run [100, 110] touches both. A spans 5 sweeps and
       closes with TRUNCATED, and B takes the run and carries neither
       TRUNCATED nor MERGED, although it holds sweeps 12 and 13 of the same
       object. Every surviving plot passed the test, so no plot spans more
       than EXT_AZ and the widths of X2 still hold.
     - Low
     - When a plot of a component closes by extent, the merged plot takes
       TRUNCATED whether it is extended or closed by split, and so does a
       plot that the runs start.
     - ``plx_extent_merge``
   * - X9
     - GAP_R = 1, SPLIT_DROP = 2.0, GAP_AZ = 2. In sweep 10 valleys cut
       cells 100 .. 106 into A [100, 102], B [103, 104] and C [105, 106],
       with boundaries at 102 and 104. B is not detected again and closes
       in sweep 13. Neither boundary then has a plot between it and the
       other, so both are discarded while A and C stay open. In sweep 14 a
       shallow run 100 .. 106 merges A and C.
     - Medium
     - Boundaries with no plot of the new list between them form a group.
       Its lowest boundary stays live while the new list has a plot below
       and above it, so the list holds at most one boundary between two
       neighbouring plots.
     - ``plx_cut_middle_close``
   * - X10
     - Sink stalled and close queue full. Plot X closes and is dropped, and
       the next close Y is queued with a lost count of 1. Y has one cell
       with MIN_CELLS = 2 and is rejected. The interface specification
       (Section 5.4) gives the next reported plot a lost count of 1, but the
       report unit of the design description discards the count with Y.
     - Medium
     - A rejected plot does not end the interval of the lost count. The
       report unit carries its count, saturating, to the next reported
       plot.
     - ``plx_lost_rejected``
   * - X11
     - Plot ids. The design returns ids only from the report unit, so the
       member id left over by a merge and the id of a close dropped at a
       full queue are never freed, and the free-id FIFO runs dry with fewer
       than PLOT_MAX plots open. Also, with PLOT_MAX open and the queue
       full, the report unit pops a rejected plot and frees its queue entry
       before its id is back. A plot that ages out then takes that entry,
       and the next new plot finds all 2 PLOT_MAX ids held, by PLOT_MAX - 1
       open plots, PLOT_MAX queued and one in flight. The pass has no rule
       for an empty free-id FIFO.
     - Medium
     - The pass returns merge members and dropped closes, at most one id
       per cycle, into a pool of eight flops in front of a spill RAM, which
       also takes a report return while it holds at most five ids. A queue
       entry counts as used until its id is accepted. At an allocation at
       most PLOT_MAX - 1 plots are open and the queue holds at most
       PLOT_MAX ids, so one of the 2 PLOT_MAX ids is free, in the pool or
       in the RAM. An assertion checks it, and the id proof includes merges
       and drops.
     - ``plx_id_churn`` and the formal id property at PLOT_MAX = 8
   * - X12
     - A live boundary at 99 separates plots [98, 99] and [100, 101]. The
       next sweep's records wait in the input FIFO during the pass, then
       START, DET 99 and DET 100 leave on consecutive cycles. The
       association swaps the boundary banks when it takes START, and the
       new head comes from the single-port RAM a cycle later. Until then
       ``asc_bq_valid`` is low, which the run builder reads as no boundary,
       so DET 100 joins and the run merges the two plots.
     - Medium
     - A new port, ``asc_bq_loaded``, which the association clears when it
       takes START and sets when the new bank's head, or its emptiness, is
       shown. The run builder takes no DET after START until it is high.
     - ``plx_cut_first_cell``, with the first detections of a sweep on a
       live boundary and the FIFO backed up
   * - X13
     - ``pk_cfar`` is reset in the middle of the records of its sweep 500
       and the radar then stops. The extractor's sweep 500 has no end, so
       FLUSH and a cleared ENABLE wait for good and the open plots are
       never reported. When records resume with group 0, sweep 500 ends
       without its summary but is not incomplete, because summary 499 was
       clean, although it lost its tail.
     - Medium
     - Every sweep that ends without its own summary is incomplete. An open
       sweep stalls when the input FIFO holds none of its records and no
       beat has arrived for 65,536 cycles, about twice the longest sweep
       of ``pk_cfar``.
       A pending FLUSH or a cleared ENABLE ends a stalled sweep without its
       summary, and later records of that sequence number are input
       errors.
     - ``plx_cfar_reset``, in the chained testbench
   * - X14
     - A sweep is in progress until its pass ends, and a record whose
       sequence number differs from the sweep in progress ends it without a
       summary. The first record of sweep s+1 arrives while the pass of s
       still runs, so by that text it ends sweep s a second time, without a
       summary, and the verdict of s is in doubt.
     - Low
     - Sweeps are delimited by the record stream alone. Whether a sweep is
       in progress, until its pass ends, decides only STATUS.SWEEP, when a
       flush runs and when the next sweep starts.
     - ``plx_back_to_back``, a summary followed at once by the next sweep
   * - X15
     - MIN_CELLS is written from 1 to 10 between sweeps s-1 and s, and a
       plot of 5 cells ages out in the pass of s. The interface
       specification qualifies it with the values of the last sweep
       processed before it closed, which can be read as s-1 (reported) or
       s (rejected). The design queues the values of s.
     - Low
     - The values are those of the sweep in whose pass the plot closed, and
       for a flush those of the last sweep that started before it.
     - ``plx_config_midsweep``
   * - X16
     - A write of 1 to CTRL.FLUSH in the cycle in which a flush ends sets
       and clears the pending bit together. The table of concurrent
       requests has no row for it.
     - Low
     - A row of the concurrency table. The write is a new request, and a
       second flush runs and sets FLUSH_DONE again at its end.
     - ``plx_same_cycle``
   * - X17
     - The report path is said to be no slower than a sink that accepts
       every beat, yet it takes a plot every 8 cycles and such a sink takes
       a five-beat record every 5.
     - Low
     - The rate text now says that such a sink is faster and that the
       sweeps set the budget. Every plot starts from a run, a sweep of L
       cells holds at most L runs and lasts 8 L + 77 cycles, so the close
       queue only absorbs bursts.
     - ``plx_record`` with a sink that never stalls, and
       ``plx_flush_full``
   * - X18
     - A reset of the extractor alone while a plot record is part sent
       leaves one to four beats on ``m_axis`` without ``m_axis_tlast``. The
       sink then reads them with the next record's beats as one record.
     - Low
     - The specification states that a record cut by reset ends without
       ``m_axis_tlast``, that the sink realigns at the next one, and that a
       sink checking the length discards the first record after the reset
       with it.
     - ``plx_reset_midsweep``, with the reset inside a record
   * - X19
     - Sink stalled, the report path holding two plots, MIN_CELLS = 2. A
       one-cell plot closes, then PLOT_MAX plots that qualify. The
       specification did not say whether the report path takes the rejected
       plot from the queue while it holds two. The model discarded it at
       once and the RTL left it queued, so the RTL dropped one close more
       and the next reported plot carried a lost count one higher.
     - Low
     - The report path takes no plot from the queue while it holds two,
       whether it would report or reject it (interface specification, Section
       5.1). This is the
       RTL's behaviour, which needs no verdict before the store read, and
       the model was changed to match.
     - ``plx_spec_rejected_held``, and ``plx_random_stall`` with MIN_CELLS
       and MIN_SWEEPS drawn above 1
   * - X20
     - PLOT_MAX plots open. In one pass a run merges two plots and a later
       run needs a new plot. Section 4.7 of the interface specification
       named only closes as freeing room.
     - Low
     - A merge frees the room of its plots but one for every component that
       ends after it in the same pass, as the model and the RTL already
       did. Room freed later in the stream does not help an earlier
       component.
     - ``plx_spec_merge_room``
   * - X21
     - No pass duration and no input FIFO depth were given, so a test could
       time a write after a sweep only by polling STATUS, and a source
       faster than ``pk_cfar`` could not tell when ``s_axis_tready`` falls.
     - Low
     - The interface specification bounds the pass by 1.5 D + 3 P + 5 R +
       32 cycles from the later of the sweep's start and its end at the
       input (Section 4.4), and gives PLX_IN_DEPTH + 4 waiting records and
       the cycle in which ``s_axis_tready`` falls (Section 3.5).
     - ``plx_spec_input_full``. The pass bound is measured, not checked by
       a target (Papakura-CFAR Test Plan, Section 9.7)
   * - X22
     - PLOT_MAX 8, sink stalled, report path holding two plots, close queue
       full and four plots open. The sink is released, and FLUSH is written
       so that the flush closes its plots in cycles 1 to 4 after the
       ``m_axis_tlast`` beat of the held record. Every close is dropped.
       The report path's id return waits while the pass returns the id of
       a dropped close in every cycle, as the design description allows,
       so the head entry is not freed at the end of cycle 3. With the write
       two cycles later the closes fall in cycles 3 to 6, and the one in
       cycle 4 takes the freed entry. Section 7.2 of the interface
       specification leaves out the first arrangement (a pass that returns
       an id in cycle 2) without giving its outcome, so the lost counts of
       a flush that starts within two cycles of a record's end cannot be
       predicted, and a model that closes a flush at once cannot check the
       second arrangement.
     - Low
     - Section 7.2 states when the head entry is freed from the number of
       ids in the free-id pool, so that a flush from cycle 1 holds the free
       until its last close and a flush from cycle 2 or later does not. The
       model closes a flush one plot per cycle against the free.
     - ``plx_flush_many_early`` (closes in cycles 1 to 4),
       ``plx_flush_many_before_free`` (cycles 2 to 5) and
       ``plx_flush_many_at_free`` (cycles 3 to 6)
   * - X23
     - None shown for the rework. The cases worked through were a FLUSH at
       the end of a pass, a flush of a list of one plot written in the
       pass's last cycle, a flush of an emptied list, a component taken
       with its boundary at the end of a pass with the plot above ageing
       out behind it, age-outs on arrival behind a sealed component and in
       front of a component that then closes by age or by azimuth split, a
       new valley cut between a plot and its boundary, a walk of eight
       plots with boundaries that age apart, a full close queue during a
       flush (X22), resets 21 to 39 cycles after the summary of the sweep
       whose pass walks the list, and the input hold. The hold of
       2 PLOT_MAX + 32 cycles gives at most 29, 57, 89 and 537 records of
       ``pk_cfar`` at PLOT_MAX 16, 128, 256 and 2,048 against depths of
       32, 64, 128 and 1,024. A walk below the first run of a sweep can
       follow a full walk at the end of the previous pass with no flush
       between them, which holds the FIFO for about as long and is covered
       by the same count.
     - None
     - None needed
     - ``plx_seal_ageout``, ``plx_seal_pass_end``, ``plx_seal_walk`` (also
       in the reset runs, 30 cycles after that summary) and
       ``plx_seal_new_cut`` on both simulators, the other reset points once
       on Verilator, and the walk case of ``make perf-plx`` at PLOT_MAX 128
       and 256 on Verilator, whose holds of 272 and 528 cycles are within
       the limits of 288 and 544
   * - X24
     - ``rst_n`` of ``pk_plx`` alone falls inside the setup window of
       ``pk_cfar``'s flops while a record beat is offered. The synchronized
       reset fell at once and cleared ``s_axis_tready`` between edges, and
       ``pk_cfar`` loads its FIFO pointer and record state from that ready
       in one edge, so those flops could resolve apart and every later
       summary waited for one detection more.
     - High
     - The reset synchronizer samples ``rst_n`` on every edge with no
       asynchronous clear, so the block enters reset at the second edge
       after the fall and no output changes between edges.
     - Every reset run of ``make test-plx``, which lowers ``rst_n`` 3 time
       units after a falling edge during a beat and checks that no output
       changes before the next rising edge

The review also noted that a plot closed by azimuth split keeps the sweeps
from its valley up to the sweep before the rise, which biases its centroids
toward the second target. The specification keeps that behaviour and states
it.

The budgets were recomputed for the specification. A hold of the input
lasts at most 2 PLOT_MAX + 32 cycles (544 at PLOT_MAX = 256, 4,128 at
2,048), in which ``pk_cfar`` sends at most 89 and 537 records against FIFO
depths of 128 and 1,024. A pass at L = 64 takes at most about 420 cycles,
flush included, against a sweep of 597, and at L = 4,096 about 5,400
against 32,853. The widths hold with little margin. At 4,096 x 255 cells of
weight 65,535 the sum of w reaches 6.845 x 10^10 against 2^36 = 6.872 x
10^10, the sum of w da at most 2.243 x 10^15 against 2^51 = 2.252 x 10^15,
and the sum of w r over one run at most 6.63 x 10^10 against 2^36. The range
dividend 32 SWR + SW fits in 52 bits, and both quotients fit their 16 and
20 bits.

The walk of a list entry with a live boundary first took two cycles, and
the hold of the input was raised to 3 PLOT_MAX + 32 cycles, which doubled
PLX_IN_DEPTH at PLOT_MAX = 128. The association now takes a plot and its
boundary as one item and loads the list head when a pass ends, so the walk
and the flush each take one cycle per plot, the hold is back at
2 PLOT_MAX + 32 cycles and PLX_IN_DEPTH at PLOT_MAX = 128 is 64 records
again. The case ``plx_spec_walk_hold`` holds the input behind a walk of 128
plots with 127 live boundaries and a flush, and ``s_axis_tready`` stays
high.

Clutter map
===========

The plan of the clutter map was reviewed against the requirements before any
of its RTL was written, by working concrete cases through it. The tap to
return budget, the update rate against the shortest visit, the sum widths,
the row stride and the sizes of the on-chip RAMs were recomputed and hold.
Rows C10, C11 and C17 come from a reading of the finished block against
its interface, and rows C12 to C16 and C18 from a review of the plan that
mends them.
The table below gives each failing case, its severity, the fix and the case
that covers it. The cases run in the chained testbench of the detector and
the clutter map against the clutter map model, or in the clutter map's own
testbench where named, and are listed in the Papakura-CFAR Test Plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A staring antenna ends visit v at VISIT_MAX and starts v + 1 in the
       same bin. The on-demand read of v + 1 was allowed because the update
       of v had issued no write yet, so it returned the old row, and the
       later write of v + 1 overwrote the update of v. ENABLE cleared and set
       within one bin, and a reversal behind a slow read, fail the same way.
     - High
     - A row whose update is unwritten or whose write is unanswered is
       pending. A visit that starts in a pending row waits for the update
       and takes the new row from the update's buffer, unmapped until then.
       Every other row is read only after every write of it has its
       response.
     - ``cmap_staring``, ``cmap_enable_toggle``, ``cmap_sector_scan`` and
       ``cmap_sector_slow``, and the formal property that no row read is
       issued while a write of it is unanswered
   * - C2
     - One group per bin at L = 64 with a memory latency of 1,000 cycles.
       The next row is needed 590 cycles after it is requested, so no group
       is ever mapped. With two bins per group, bin b + 1 is never the next
       bin.
     - High
     - The prefetch follows the last signed step of the bin. The rate target
       is set at the radar's repetition intervals (40,000 cycles at L =
       4,096, 2,000 at L = 64), and back-to-back groups at L = 64 report
       their unmapped groups.
     - ``cmap_step2`` and ``cmap_slow_memory``, and the clutter map's rate
       measurement at steps of one and two bins
   * - C3
     - ``pk_cmap`` is reset in the middle of a 16-beat write burst while the
       memory is not. The first beats of the next row land in the tail of
       the old one, and old responses answer new requests.
     - High
     - ``rst_n`` is also ARESETn of the AXI4 port, and the integrator resets
       the memory port that faces the block with it. A cut burst leaves a
       row partly written, which reset has already marked invalid.
     - ``cmap_reset_burst``, and ``cmap_two_instances``, in which one
       instance is reset in mid-burst while the other keeps running on the
       shared memory
   * - C4
     - L = 4,096 needs RS >= 2. A buoy B above the sea in one of four range
       cells raised a mean-based map cell by B/4, so every buoy above about
       14.5 dB passed in the map modes.
     - High
     - Each group adds the largest level among a map cell's range cells, and
       the scan sample is the mean of these over the visit's groups.
     - ``cmap_buoy_rs2``, a learned point at RS = 2 suppressed while a
       moving target beside it passes
   * - C5
     - A commit from M = 1 to M = 4 raises the sea by about 2.65 log2 units,
       but the map was kept, so map-only mode alarmed at about 0.087 instead
       of 1e-3 for 2^K scans.
     - High
     - The tap carries M, and a change of M clears the map.
     - ``cmap_change_m``, checking that the map restarts, and
       ``cmap_change_l``
   * - C6
     - A read error rebuilt the row from one visit while the count still
       passed LEARN, so a row of one visit was used at once.
     - Medium
     - A read error writes the scan sample with the count set to one.
     - ``cmap_read_error``, on a learned row
   * - C7
     - At K = 7 a row seeded from its first visit kept that visit's weight
       of 0.9 after 15 visits, so no LEARN up to 15 could protect it.
     - Medium
     - The gain is 2^-k with k = min(K, floor(log2(c + 1))), and the count
       and LEARN take 8 bits.
     - ``cmap_learn_k7``, and the model's unit tests of the update at K = 0
       and 7
   * - C8
     - A short sweep's cells past its end read as the floor code and were
       accumulated, pulling learned land down by m/8 at K = 3.
     - Medium
     - The tap carries the group's SHORT and lost-input flags. Such groups
       are mapped but not accumulated, and are counted.
     - ``cmap_short_sweeps``, short sweeps inside learned land
   * - C9
     - L is a detector register, so ``pk_cmap`` cannot refuse L = 4,096 at
       RS = 0, which indexed 4,096 entries into 1,024-entry buffers and wrote
       over three rows.
     - Medium
     - A group with more than 1,024 map cells is neither mapped nor
       accumulated, and is counted.
     - ``cmap_oversize``, an oversize group between legal ones
   * - C10
     - A visit in a bin of count 0 ended behind a visit whose on-demand read
       the memory held for 1,400 cycles. Its row was marked complete only by
       the single row engine after the other read, so its update started
       about 500 cycles late and its accumulator stayed held. At CLEAR the
       same visit, still without a buffer, was dropped.
     - High
     - A row known to have count 0 never enters the row engine and is
       complete when its visit ends. Count-0 visits are kept at CLEAR and
       at a geometry change, and their padding is zeroed with their own n.
     - ``cmap_zero_behind_read``, ``cmap_zero_after_read``,
       ``cmap_zero_clear``, ``cmap_clear_zero_queue``,
       ``cmap_clear_zero_behind_read``, ``cmap_clear_cut_zero``,
       ``cmap_clear_stale_prefetch`` and ``cmap_zero_geom``
   * - C11
     - A group cut by a ``tap_first`` beat of its own bin, with no buffer
       free at the cut. The new visit linked the cut visit's buffer in the
       next cycle, while that buffer's tag was dropped in the same cycle, so
       a group was mapped from a buffer that held no row.
     - High
     - A buffer taken by the open visit is held from that cycle, at its
       first cell or later, and keeps its tag. The interface states the
       shared rows.
     - ``cmap_cut_shared_row``, ``cmap_cut_shared_late`` and the
       ``cut_same_bin`` scene of the clutter map's own testbench
   * - C12
     - A visit reverses into bin b while the on-demand read of the visit
       that ended there is in flight. Sharing that buffer would map the
       visit from the old row and lose the first visit's scan.
     - High
     - Sharing applies only to a buffer that no ended visit, update or row
       write holds. Such a bin is pending, and the visit waits for the
       update. The RTL already did so and the interface now says it.
     - ``cmap_pending_reversal``, with and without a read error
   * - C13
     - A staring antenna from reset starts its 256th group in a pending row
       while the count table still reads 0, so a count-0 rule checked first
       would drop 255 groups of history.
     - High
     - The pending rule is checked before the count-0 rule. The RTL already
       did so, and the interface and the group checker now follow it.
     - ``cmap_staring_zero`` and ``cmap_toggle_long``
   * - C14
     - A group cuts one of its own bin and changes the geometry in the same
       beat, so the new visit could take a row of the old geometry.
     - High
     - A CLEAR or geometry change in the cycle of the first cell beats the
       link, so the visit takes count 0. The RTL already did so.
     - The ``cut_geom`` scene of the clutter map's own testbench
   * - C15
     - One CTRL write clears ENABLE and sets CLEAR while a count-0 visit is
       open, which the interface left undecided.
     - Medium
     - The clear is taken first and the visit is dropped, as Section 11 of
       the interface now states.
     - ``cmap_clear_disable``
   * - C16
     - A visit takes a prefetch still in flight, which then ends with an
       error. Section 7.2 retried a failed prefetch, while Section 5.4 made
       the error the visit's own.
     - Medium
     - A read that a visit has taken is not issued again, and the visit is
       updated as after a read error. Sections 5.4 and 7.2 say so.
     - ``cmap_prefetch_error``
   * - C17
     - ``rst_n`` of ``pk_cmap`` alone falls between edges in a return
       cycle. ``map_valid`` and ``map_threshold`` were cleared at once and
       loaded by the detector's threshold unit in the same edge, so a
       decision could take a partly cleared map threshold with MAP set.
     - High
     - The reset synchronizer samples ``rst_n`` on every edge with no
       asynchronous clear, so the block enters reset at the second edge
       after the fall and the return changes only at an edge.
     - ``cmap_reset_return``, and every reset case, which checks the
       outputs across each fall of ``rst_n``
   * - C18
     - With the reset taken at the second edge, ARVALID, AWVALID and
       WVALID stayed high for two cycles after ARESETn fell, which the
       AXI4 protocol does not allow and a standard memory port rejects.
     - High
     - The three valids are also gated by ``rst_n`` itself, so they are
       low from its fall. The memory port shares that reset, so the change
       between edges meets no running neighbour.
     - ``cmap_reset_return`` and ``cmap_reset_burst`` with the strict AXI
       checker and interconnect, and the whole-block proof
