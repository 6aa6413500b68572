.. ============================================================================
.. test_plan.rst : features, cover points and the cases that reach them
.. ============================================================================

=====================================
Papakura-CFAR Test Plan
=====================================

1 Method
========

Every feature of the block is checked at the top level by a named case. The
reference model writes each case's stimulus and every expected decision and
record, and the testbench compares the decision port and the report stream
with them bit for bit, together with the register reads and ``pslverr``
values that the case expects. The port checker and the unit checkers run
their assertions throughout.

Every case also checks the clutter map tap. The model writes the group
fields of every sweep (``tap_exp.txt``), and each tap beat is compared with
the next expected cell (sequence number, range, level, first and last) and
with its group's L, M, azimuth, SHORT and lost flags. A responder in the
testbench stands in for the clutter map. It answers every tap beat exactly
PK_CMAP_LAT cycles later from the case's return plan (``map.txt``, one line
per cell with sequence number, range, validity and threshold), and drives
``map_valid`` low and a random threshold in every other cycle, or
``map_valid`` high when the case's ``params.txt`` sets ``map_idle_valid``. A
case without a plan gets no valid return, which is the tied-low return of a
detector without a map.

Each feature has a cover point in the bound checker ``pk_cfar_cov``. ``make
coverage`` runs every case on a coverage build, merges the runs, and fails
when line or branch coverage of ``rtl/`` is below 90%, an exclusion lacks a
reason or no longer matches, or a cover point listed here is not hit by the
case named beside it. Exclusions are kept, each with its reason, in
``dv/coverage/exclusions.txt``.

The runs are the named cases, the four reset tests on ``reset_defaults``
(``reset_input``, ``reset_detect``, ``reset_sink`` and ``reset_edge``), the same-cycle test
``same_cycle``, also on ``reset_defaults``, and the random initial state runs
(``smoke_ca_random`` and ``reset_defaults_random``). A run that fails writes
no coverage and fails the target.

2 Detection
===========

2.1 Modes, rows and sweep ends
------------------------------

Every mode is covered with the full constant row and with the edge row at
both ends of a sweep, sampled on the first walk beat of each slot. The
decisions are checked against the model.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_ca_full              smoke_ca            CA, both subwindows in use
c_ca_start             smoke_ca            CA, lagging subwindow alone
c_ca_end               smoke_ca            CA, leading subwindow alone
c_go_full              ca_family           GO, full row
c_go_start             ca_family           GO, edge row at the sweep start
c_go_end               ca_family           GO, edge row at the sweep end
c_so_full              ca_family           SO, full row
c_so_start             ca_family           SO, edge row at the sweep start
c_so_end               ca_family           SO, edge row at the sweep end
c_os_full              ca_family           OS, full row
c_os_start             ca_family           OS, edge row at the sweep start
c_os_end               ca_family           OS, edge row at the sweep end
c_acosd_full           acosd_accad         ACOSD, full row
c_acosd_start          acosd_accad         ACOSD, edge row at the sweep start
c_acosd_end            acosd_accad         ACOSD, edge row at the sweep end
c_accad_full           acosd_accad         ACCAD, full row
c_accad_start          acosd_accad         ACCAD, edge row at the sweep start
c_accad_end            acosd_accad         ACCAD, edge row at the sweep end
c_exc_full             excision            Excision, full row
c_exc_start            excision            Excision, edge row at the sweep start
c_exc_end              excision            Excision, edge row at the sweep end
=====================  ==================  ===================================

2.2 Censoring
-------------

The censoring points are sampled when the depth leaves the censoring unit,
against the window size n and the lowest depth (p, or ceil(p/2) on the edge
row) of the same slot. The reported depth and the threshold are checked
against the model.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_acosd_forward        acosd_accad         ACOSD forward, a cell censored
c_acosd_backward       acosd_accad         ACOSD backward, a cell censored
c_accad_forward        acosd_accad         ACCAD forward, a cell censored
c_accad_backward       acosd_accad         ACCAD backward, a cell censored
c_acosd_depth_low      review_edges        ACOSD depth at the lowest depth
c_acosd_depth_mid      acosd_accad         ACOSD depth between the lowest
                                           and n-2
c_acosd_depth_one      acosd_accad         ACOSD depth n-1
c_acosd_depth_none     acosd_accad         ACOSD depth n, nothing censored
c_acosd_depth_edge     acosd_accad         ACOSD censoring on the edge row
c_accad_depth_low      acosd_accad         ACCAD depth at the lowest depth
c_accad_depth_mid      acosd_accad         ACCAD depth between the lowest
                                           and n-2
c_accad_depth_one      acosd_accad         ACCAD depth n-1
c_accad_depth_none     acosd_accad         ACCAD depth n, nothing censored
c_accad_depth_edge     acosd_accad         ACCAD censoring on the edge row
=====================  ==================  ===================================

The case ``backward_interferers`` runs backward ACOSD and then backward
ACCAD at N = 36, p = 24, G = 2, M = 1 and L = 1,024 on the committed
constants for lognormal sigma 0.355, two sweeps each. Every sweep holds
Swerling I interferers at ICR 35 dB in three random cells of every 18, a
pattern drawn per sweep and repeated, so every full reference window holds
exactly six and every edge window three. Besides the bit-exact comparison,
the case generator requires N - d >= 6 in at least 90% of the full windows
of each sweep, which a model that took the backward reference from the k
lowest levels fails. The case ``full_scenario`` runs the 4, 6 and 10
interferers at ICR 25 dB in both directions, the 10 at (36, 24) so that
they can all be censored.

2.3 Excision
------------

A wholly excised subwindow is covered where the loop state is written, in
excision mode. The reused threshold and the kept count of the next cell are
checked against the model.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_excised_start        excision_paper      Lagging subwindow wholly excised at
                                           the sweep start
c_excised_mid          excision            A subwindow wholly excised with
                                           both in use
c_excised_end          excision            Leading subwindow wholly excised at
                                           the sweep end
c_excised_twice        excision_paper      Wholly excised again in the first
                                           slot after the disabled one
=====================  ==================  ===================================

2.4 Sweep order and limits
--------------------------

The cases below check features that have no cover point of their own. Their
decisions and records are checked against the model.

=====================  =======================================================
Case                   Feature
=====================  =======================================================
two_ready              Both banks ready when a sweep ends, one of them
                       claimed after the last read of that sweep, and the
                       groups detected in completion order
recip_depths           Reciprocal entries 37 to 44, in CA at N = 40, 42 and
                       44 and in ACCAD forward at depths 37 to 43
thr_saturation         Thresholds of every mode saturated at 0xFFFF
=====================  =======================================================

2.5 Clutter map link
--------------------

The case ``cmap_modes`` runs sweeps of L = 64 in CMAP_MODE 0, 1 and 2, in CA,
OS, ACCAD and EXC, at M = 1 and 2. Its return plan gives some groups a
valid return and others an invalid one, in which case the thresholds are
still driven and must be ignored. The map thresholds of a valid group are
drawn per cell from the CFAR threshold, one above and one below it, the cell
level and one either side of it, 0, 0xFFFF and random codes, so that both
choices of mode 1, ties included, and both hit outcomes of the map
threshold occur. A write of CMAP_MODE 3 is refused and both DET_CFG and
ACT_CFG read back unchanged. At the end, mode 1 is committed while the
detector runs a sweep in mode 2, and the next group takes the new mode.
Decisions, thresholds and the MAP bit of every record are checked against
the model, and mode 0 with a valid return gives the decisions of the CFAR
detector alone.

The case ``cmap_idle_valid`` runs one sweep of L = 64 in CA and CMAP_MODE 2
with ``map_valid`` high in every cycle that is not a return cycle, from reset
on, and a random threshold in those cycles. The return cycles carry a valid
bit and a threshold drawn per cell, so both MAP values occur.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_cmap_cfar_valid      cmap_modes          Valid return in mode 0, ignored
c_cmap_max_valid       cmap_modes          Valid return in mode 1
c_cmap_map_valid       cmap_modes          Valid return in mode 2
c_cmap_max_map         cmap_modes          Mode 1 takes the map threshold
c_cmap_max_cfar        cmap_modes          Mode 1 keeps the CFAR threshold
c_cmap_invalid         cmap_modes          Invalid return in mode 1 or 2
=====================  ==================  ===================================

The port checker asserts the tap protocol in every run: beats exactly 8
cycles apart within a sweep, ``tap_first`` and ``tap_last`` at ranges 0 and
L-1, ranges in order, the group fields constant over a sweep, sequence
numbers in order, and the decision of each tapped cell 51 cycles after its
tap beat with the same range, level and sequence number. It also asserts
that the return is known PK_CMAP_LAT cycles after every tap beat, and
accepts any value of ``map_valid`` and ``map_threshold`` in other cycles.

3 Input and integration
=======================

3.1 Input errors
----------------

Each row of the input error table of the interface specification has a
point on the ingest decode. The group flags are checked in the summary
records and the counters by register reads, both against the model.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_in_orphan            input_errors        Sample with no open sweep
c_in_orphan            dropped_tail        Samples after a dropped sweep has
                                           ended, before the next header
c_in_no_trig           input_errors        Header with no trigger
c_in_hdr_short         input_errors        Header while a sweep is open
c_in_tlast_short       input_errors        tlast before the L-th sample
c_in_long              input_errors        Samples past L before tlast
c_in_long              long_last           Samples past L on the last sweep
                                           of a group
c_in_overrun           overrun             First header finds no free bank
c_in_overrun           dropped_tail        Overrun sweep ended by tlast or
                                           at its L-th sample
c_in_disabled_hdr      input_errors        Header with ENABLE clear
c_in_disabled_hdr      dropped_tail        Disabled sweep ended by tlast or
                                           at its L-th sample
c_in_disable_group     input_errors        ENABLE cleared with a group open
c_in_disable_open      input_errors        ENABLE cleared with a sweep open
c_in_disable_open      enable_midsweep     ENABLE cleared among sample beats
                                           without gaps
c_in_saturated         integ_m             Integrated power clipped
=====================  ==================  ===================================

3.2 Integration counts
----------------------

The group sizes below are covered when the detector takes the group, and
the saturation point when a clipped sum is written into a group of 16
sweeps. The levels that reach the decision port are checked against the
model.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_m1                   smoke_ca            M = 1
c_m8                   integ_m             M = 8
c_m16                  integ_m             M = 16
c_in_saturated_m16     integ_m             Saturation at M = 16 on full-scale
                                           input
=====================  ==================  ===================================

4 Reports
=========

The report points are checked by the record scoreboard, which accepts a
missing detection record only when the summary of its sweep carries
OVERFLOW and the matching dropped count, and a missing summary only when a
later one carries MERGED and the lost count.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_fifo_drop            sink_stall          Detection record finds the FIFO
                                           full
c_sum_merge            sink_merge          Summary finds its queue full and
                                           is merged
c_hold_sweep           registers           Sweep ends while HOLD is set
=====================  ==================  ===================================

5 Registers
===========

5.1 Errors
----------

Each cause of ``pslverr`` is covered alone, in the setup cycle of an access
whose access cycle returns the error. The case expects ``pslverr`` on every
access, checks that the refused write had no effect and that the refused
read returned 0.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_err_unmapped         config_steps        Unmapped address
c_err_unmapped         apb_errors          Address not a multiple of four
c_err_read_only        config_steps        Write to a read-only register
c_err_strobe           config_steps        Write with pstrb other than 4'hF
c_err_range            config_steps        Configuration out of range
c_err_pending          config_steps        Shadow write while a commit is
                                           pending
=====================  ==================  ===================================

5.2 COMMIT
----------

The commit points follow the paths of the shadow set to the active set. The
decisions of every sweep are checked against the constants the model
expects that sweep to use, and the COMMIT flag in its summary.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_commit_immediate     smoke_ca            Copy at once, detector idle
c_commit_immediate     commit_idle         Untagged pending commit copied
                                           when the detector drains
c_commit_pending       midsweep_reprogram  Request becomes pending
c_commit_tagged        midsweep_reprogram  Next group takes the tag
c_commit_at_take       midsweep_reprogram  Copy at the tagged sweep start
c_commit_tag_drop      input_errors        Tagged group discarded, tag
                                           passes on
c_commit_tag_drop      commit_idle         Returned tag copied when the
                                           detector drains, the discarded
                                           group shown in STATUS by a read
                                           set up in the next cycle
=====================  ==================  ===================================

5.3 Interrupts
--------------

Every IRQ_STATUS source is covered on its event. The case reads and clears
IRQ_STATUS and checks ``irq`` against the enables.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_irq_sweep_done       smoke_ca            SWEEP_DONE
c_irq_overflow         sink_stall          OVERFLOW
c_irq_overrun          overrun             OVERRUN
c_irq_proto            input_errors        PROTO
c_irq_length           input_errors        LENGTH
c_irq_sum_lost         sink_merge          SUM_LOST
c_irq_commit_done      smoke_ca            COMMIT_DONE
c_irq_line             registers           ``irq`` asserted
=====================  ==================  ===================================

5.4 Concurrent requests
-----------------------

Each row of the concurrent request table of the interface specification is
covered in the cycle where the two requests meet. The ``same_cycle`` test
(``+test=same_cycle`` on ``reset_defaults``) times every row on the block's
own strobes and checks each outcome at the ports and registers. The other
cases reach their rows in ordinary traffic, checked by the register reads and
records the model expects.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_same_shadow_copy     same_cycle          Shadow write and the commit copy
c_same_commit_start    same_cycle          COMMIT write and a group start
c_same_commit_take     same_cycle          COMMIT write and a sweep start
c_same_count_read      same_cycle          Counter read and its increment
c_same_copy_read       same_cycle          SUM or HIST read and a sweep end
c_same_hold_end        same_cycle          HOLD write and a sweep end
c_same_irq_clear       same_cycle          IRQ_STATUS clear and an event on
                                           the same bit
c_same_enable_hdr      same_cycle          ENABLE write and a header
c_same_trig_hdr        input_errors        Trigger and header acceptance
c_same_trig_hdr        same_cycle          Trigger and header acceptance
c_same_sum_first       sink_stall          Summary and a later detection
                                           both waiting
c_same_sum_first       same_cycle          Summary and a later detection
                                           both waiting
=====================  ==================  ===================================

6 Reset and instances
=====================

Reset is asserted between clock edges in mid-traffic by the reset tests,
which then probe the ports from the first cycle after release and replay
the case, checked against the model. Every reset test checks that no output
of the block changes between the fall of ``rst_n`` and the next rising
edge. The inputs hold until that edge and then wind down as a source that
keeps the protocol would, until the block is in reset. ``reset_edge``
lowers ``rst_n`` 3 time units into a cycle of 10 in which a report beat is
offered and taken and ``s_axis_tready`` is high, with ``tap_valid`` high as
well when such a cycle comes within 4,096 cycles. The four-instance case runs four
blocks with different configurations on one clock and one time base.

=====================  ==================  ===================================
Cover point            Case                Feature
=====================  ==================  ===================================
c_reset_input          reset_input         Reset with an input sweep open
c_reset_detect         reset_detect        Reset during a detector sweep
c_reset_sink           reset_sink          Reset with the report sink stalled
c_reset_first_apb      reset_input         APB access completes in the first
                                           cycle with ``pready`` high
c_reset_first_beat     reset_input         Input beat accepted in the first
                                           cycle with ``s_axis_tready`` high
c_sweep_done           quad_instances      Sweeps complete in four
                                           instances on one time base
=====================  ==================  ===================================

7 Results
=========

The figures below were measured by ``make coverage`` within ``make check``,
over all 36 runs: the named cases, the reset tests, ``same_cycle``,
``smoke_ca_random`` and ``reset_defaults_random``. Every run passed. The
run time was not measured, because other jobs loaded the machine.

The line and branch figures per unit are given in the table below, with
the two exclusions applied.

========  ================  ================
Unit      Lines             Branches
========  ================  ================
cen       169/169   100.0%  62/62    100.0%
common    32/32     100.0%  16/16    100.0%
csr       309/310    99.7%  94/94    100.0%
exc       103/103   100.0%  38/38    100.0%
ing       277/277   100.0%  94/94    100.0%
rank      290/290   100.0%  56/56    100.0%
rpt       162/162   100.0%  47/48     97.9%
thr       233/233   100.0%  76/76    100.0%
win       450/450   100.0%  75/75    100.0%
Total     2025/2026  99.9%  558/559   99.8%
========  ================  ================

All 96 cover points are hit, each by every case named for it in Sections 2
to 6. The counter and copy reads of Section 5.4 are sampled in their setup
cycle, where the read samples its register.

The exclusions are listed in the table below.

=====================  ===========  ============================================
File                   Lines        Reason
=====================  ===========  ============================================
rtl/win/pk_log2_tab.v  269 to 271   Default of the chord table case, whose
                                    6-bit segment index selects one of the 64
                                    listed entries
rtl/win/pk_win.v       241, else    The prologue loads cells up to G+K-1 = 27,
                                    below L_min = 64, so at full size a load
                                    never passes the sweep end
=====================  ===========  ============================================

Two points are left unhit and are not excluded. The default arm of the
commit state decode in ``pk_csr`` is reached only when the random initial
state holds the unused state code before reset, which the fixed seed of the
random runs did not draw. The branch that holds the lost-summary count at
255 in ``pk_rpt`` needs 255 summaries merged into one, and no case drives
that many.

8 Formal proofs
===============

``make formal`` proves the ordering, ownership, no-loss and CUT level
properties of the block at reduced sizes, side by side in ``FORMAL_JOBS``
jobs (8 by default), each proof in its own folder under ``build/formal``.
A proof passes only when it is decided. A failure, an error, a time-out or an
undecided induction fails the target. The time-out is 300 seconds, and 600
seconds for the sorter and for the plot extractor's association and input
runs, whose deepest bounded runs took up to 578 seconds at a load of
about 30. The reduced depths
of the report unit are set through the ``pk_rpt`` parameters ``DET_DEPTH``
and ``SUM_DEPTH``, whose defaults (16 and 4) are the shipped sizes.

The induction proofs carry auxiliary invariants that tie the unit's
pointers, counts, output stage, bank states and queue entries to the
harness's counts. They are proved together with the properties and are not
assumed. The proofs, their kind and size, and the times measured by
``make formal FORMAL_JOBS=2`` on a shared machine (3 minutes 24 seconds in
all, with the cover and plot extractor tasks) are given in the table below.
Every proof passed.

=========================  =======================  ==========================  ========
Proof                      Kind                     Size                        Time (s)
=========================  =======================  ==========================  ========
rank-prove                 k-induction, depth 3     N = 8                       31
detector-schedule          k-induction, depth 24    N = 8, L = 24 to 32         5
detector-pipeline          k-induction, depth 60    N = 8                       8
detector-level             k-induction, depth 24    N = 8, L = 24 to 32         7
ingest-ownership           PDR                      8-cell buffer, L = 4 to 8   8
ingest-data                k-induction, depth 10    8-cell buffer, L = 4 to 8   24
report-frame               k-induction, depth 4     FIFO 4, queue 2             18
report-records             k-induction, depth 4     FIFO 4, queue 2             20
report-summaries           k-induction, depth 4     FIFO 4, queue 2             22
=========================  =======================  ==========================  ========

The target was run again on release 1.2 within ``make check``. Every proof
and cover in the table above and in section 8.4 passed, in 5 to 145
seconds each, the pipeline proof and its cover with the map return free
(section 8.1), and every task of the plot extractor and the clutter map
passed in the same run.

8.1 Detector chain
------------------

``make formal-no-loss`` proves at N = 8 that every cell 0 to L-1 of a sweep
read from the bank yields exactly one decision on the ``dec_*`` port, in
range order and a fixed time after its read, and that no other decision
appears. It is the composition of two unbounded proofs that meet at the
slot beat of ``pk_win``. The schedule proof shows that each cell of the
sweep is read from its bank and reaches one slot beat in range order, with
the first and last marks, on its fixed cycle. The pipeline proof shows that
a decision appears exactly ``PIPE_LAT`` cycles after each slot beat,
carrying that beat's range, level and marks, and at no other time. Each
proof asserts, for every cycle, the interface that the other assumes (the
beat protocol on one side, the report unit's busy flag on the other), and
both interfaces are registered outputs, so the assume-guarantee argument
holds by induction over time. Both proofs assume that the configuration
changes only while no cell is in flight, which the shadow registers
guarantee. The pipeline proof takes CMAP_MODE with the rest of the
configuration and leaves the map return (``map_valid``, ``map_threshold``)
free in every cycle, so the latency holds in every map mode and for any
return.

``make formal-detector-level`` proves at N = 8 that every slot beat of every
sweep carries its own cell's range and level. A bank read picked at random
is followed to the slot beat 9 cycles later, which the schedule proof shows
to be the beat of the cell read. That beat must carry the read address as
its range and the level that the converter gave for the read data. Where the
data is zero or a power of two 2^i, the level must also be exactly i
(i x 1024 in Q6.10), which keeps the converter in the proof. Its accuracy
on other data is measured by ``make test-log2``. The proof is a k-induction
of depth 24 on the schedule harness, with the same auxiliary invariants on
the sequencer state, tick, phase and window positions. The converter's
chord table is mapped to logic first. Induction leaves the contents of a
memory free, so the step would otherwise start from states that hold
another table.

8.2 Ingest
----------

The ownership proof shows that at most one bank integrates and at most one
is detected, that the detector owns exactly the bank it took, that writes
go only to the integrating bank at the index of the beat, that the
descriptor names a ready bank, and that overrun is raised only when no bank
can be claimed. The data proof follows one symbolic cell of one bank and
shows that every write is the saturating sum of the stored value and the
beat's power, and that a detector read returns the stored value or 0 for a
cell not written in the group. It assumes the ownership properties, which
the ownership proof establishes for every cycle.

8.3 Reports
-----------

The frame proof shows that a stalled beat is held, that records are three
beats with ``tlast`` on the third, and that each starts with a valid type.
The records proof follows one accepted detection record and shows that it
leaves in its place with its own fields, that nothing leaves that was not
accepted, and that a record is dropped only with the FIFO full. The
summaries proof keeps an expected queue of the same depth whose entry is
freed when the second beat of its record leaves. It shows that every
summary stands for ended sweeps and carries the number of sweeps merged
into it, saturating at 255, and that the picked sweep's summary leaves
after its own records with its fields, or, when merged, passes its flags
and the MERGED flag to the summary that absorbed it.

8.4 Reachability
----------------

Each proof has cover properties, run as their own tasks, which show that
the induction proofs reach the cases where such logic fails. The table
below lists them.

=========================  ===================================================
Cover task                 Reached
=========================  ===================================================
detector-schedule-cover    First and second slot beat of a sweep
detector-pipeline-cover    Two decisions, a last decision in ACCAD mode, and
                           a decision that takes the map threshold
detector-level-cover       A checked slot beat in a second sweep, at the
                           first row of a second sweep, and at the last row
                           of a sweep
ingest-cover               A full 8-cell sweep written, its last cell read
                           back, a second sweep integrated, saturation, one
                           bank detected while the other integrates
report-cover               A full detection FIFO, a drop, a full summary
                           queue, a merge, a merged summary on the stream,
                           and the picked sweep's own summary with two
                           sweeps merged into it
=========================  ===================================================

The level cover checks cycle 328 alone, with the bank data tied to zero,
because checking every cycle up to it takes longer than the time-out. A
second sweep of L = 24 reaches its first slot beat at cycle 321 at the
earliest.

8.5 Assertions in simulation
----------------------------

Every property is also written as a concurrent assertion in the bound
checkers ``pk_ing_formal_chk``, ``pk_win_level_chk``, ``pk_rpt_formal_chk``
and ``pk_cfar_formal_chk``, which run in every top-level case in both
simulators. Yosys takes only immediate assertions, so the harness and the
checker are two writings of each property under the same name. In the
report checker ``a_det_beats`` stands for the harness's ``a_det_beat0`` to
``a_det_beat2``, and ``a_sum_fields`` for ``a_sum_drops``, ``a_sum_flags``,
``a_sum_own_flags``, ``a_sum_time`` and ``a_merged_flags``, because the
checker compares every record with its expected queue rather than one
picked record. In the same way ``a_cut_level`` and ``a_cut_exact`` of
``pk_win_level_chk`` check every slot beat rather than one picked read.

8.6 Plot extractor
------------------

``make formal-plx`` checks the association unit ``pk_plx_asc`` as a whole
at PLOT_MAX = 4 (8 ids), the ids and lists again at PLOT_MAX = 8 (16 ids),
the id budget and a three-pass plan at PLOT_MAX = 2 (4 ids), its sequencing
at PLOT_MAX = 4 and 8 for every depth, and its id pool and list reader
alone, in sixteen tasks, two at a time. ``make formal`` runs the same tasks.
The harness of the whole unit drives the run stream as the sequencer and
the run builder may. START is offered only between passes and flushes, runs
rise in range, stay inside the live boundaries and come only once the
boundary head is loaded, a flush starts only while nothing runs, and an item
that is not taken is held. The store's read data are cut, so the pass may
read any store contents. The cell proof ties the N field alone to a shadow
of the store writes.

The report unit is replaced by a model of the close queue of the interface
specification, Section 5.1. The queue holds PLOT_MAX entries in close order
and is full while all of them are in use. An entry stays in use until its id
is returned, ids are returned in queue order and at most once every
PLX_SLOT (8) cycles (Section 5.5), and a return is held until it is taken.
The two plots that the report path holds after their sums are taken own no
id, so they are not modelled. The report unit's store reads are left out of
the ids and lists proofs, because the pass takes the store port ahead of
them and never waits for them.

The proofs at PLOT_MAX = 2 and 4 are reduced further, so that they reach
deeper. The store entry carried from stage A3 to A4 (``fin_entry_s3`` and
``f_entry_s4`` to ``f_entry_s6``) is cut to a free value. It feeds only the
store writes, the split test and the first sweep written to a list entry,
none of which the ids and lists properties read, so the split and extent
decisions are left free instead. The lists proof also cuts the outputs of
the id pool (``id_alloc_id`` and ``asc_id_ready``), on which the list order
does not depend. Runs lie in the first and last eight cells of the range
only (parameter RANGE_ENDS), which is a legal sweep and keeps the top of the
range, where hi + GAP_R + 1 passes 4,095. The PLOT_MAX = 8 proofs keep every
range.

The id pool ``pk_plx_asc_ids`` and the list reader ``pk_plx_asc_rdq`` are
also proved alone, each for every depth, with the helper invariants that
induction needs. The sequencing, pool and close port properties of the whole
unit are proved for every depth by PDR (Section 8.6.1). The id ownership and
list order of the whole unit stay bounded, because no helper invariants over
the places of the ids and ranges in the pass pipeline (``pk_plx_asc_pass``
and ``pk_plx_asc_end``) have been written. They therefore hold for every
depth only in the id pool and the list reader, and up to the bound
elsewhere.

The pool proof runs at PLOT_MAX = 4 (8 ids, with the pool of eight slots and
an 8-word spill RAM), because its induction step did not finish within 300
seconds at PLOT_MAX = 8. It keeps a free flag for every id, set at reset and
by a free or a return, and cleared by an allocation. Every free id must be
held in exactly one place among the pool slots below the count, the spill
RAM words between the pointers, the RAM word read in flight and the ids not
yet counted out after reset, and an id that is not free must be in none of
them. Its helper invariants bound the reset count, keep the RAM unread until
the count ends, and hold the pool at five ids or fewer whenever a return is
accepted or a RAM read is in flight. The proof assumes at its ports that a
freed or returned id is not free, that a free and a return in one cycle name
two ids, and that a return is held until it is taken. The bounded proof of
the whole unit asserts the first two (``a_merge_open``, ``a_close_open`` and
``a_one_free``), and the others follow from its assumptions on the report
unit, which returns only a closed id and holds a return until it is taken.
The composition is therefore sound, but up to the bound of the whole-unit
proof only.

The reader proof runs at PLOT_MAX = 8 with one list bank behind the reader.
The bank is written only while no read runs, and at each start its first
``count`` words hold ascending disjoint intervals, which is the order that
``a_list_wr_order`` asserts for the pass. The proof shows that the reader
hands out words 0 to ``count`` - 1 in order, each once, that it reports the
end exactly when all have been taken, and hence that the old list is read
in ascending lo with disjoint intervals. Its helper invariants tie the read
pointer, the two held words and the word in flight to the bank contents.

The whole-unit proofs are bounded. At PLOT_MAX = 4 the id proof reaches
depth 32 and the list proof depth 31, at PLOT_MAX = 8 depths 23 and 22, and
the budget proof at PLOT_MAX = 2 reaches depth 36. Each further cycle takes
about 1.2 to 1.5 times as long, and these depths keep every task within
about half of the time-out with two tasks side by side on a loaded machine.
At PLOT_MAX = 4, Yices, Boolector, ABC's ``bmc3`` and ABC's ``pdr`` all
reached less depth than Bitwuzla in the same time. Depth 40, which would
take in a drop at a full queue, was not reached at PLOT_MAX = 4. At
PLOT_MAX = 2 a cover with the budget task's settings, run outside ``make``,
reached the first drop at step 35, so the budget proof at depth 36 takes it
in. A merge at a
full queue needs a third pass and is reached only by the plan of
Section 8.6.2.

The cover task reaches, at PLOT_MAX = 4 and under the same reductions, a
pass that leaves plots open at cycle 14, a full list of PLOT_MAX entries at
cycle 16, a close and the first entry of a second pass read from the list
that the first pass wrote at cycle 18, an id reused after its close at cycle
26, the end of the second pass at cycle 27, a flush after two passes at
cycle 30 and a close dropped at a full queue at cycle 39. The bounds of the
PLOT_MAX = 4 proofs therefore cover two whole passes with their closes, the
second over the list that the first wrote, the reuse of a closed id and a
flush, but not a drop. The PLOT_MAX = 8 bounds cover one whole pass with its
closes and the start of a second.

The budget proof checks that no plot is started without a free id, and that
a close at a full queue is dropped with its id freed. Open ids may never
exceed PLOT_MAX (``a_open_ids``) and must equal OPEN in every cycle
(``a_open_ids_count``), closed ids not yet returned may never exceed
PLOT_MAX (``a_closed_ids``), an allocation must find fewer than PLOT_MAX
plots open (``a_alloc_budget``) and leave at least one of the 2 PLOT_MAX ids
unowned (``a_budget_alloc``), a close with room in the
queue is pushed (``a_push_room``), and a close at a full queue is dropped
and its id goes back to the pool in the same cycle (``a_drop_full``). The
properties are part of the id proofs at every size. PLOT_MAX = 2 is the
smallest size at which a full list and a full queue meet within a few
passes.

The budget proof found a fault that the other tasks did not reach. The plot
that an azimuth split started took its id one cycle before the split plot
closed and gave up its own, so PLOT_MAX + 1 ids were owned by open plots for
one cycle (``a_open_ids``, cycle 28 at PLOT_MAX = 2 and cycle 30 at
PLOT_MAX = 4). With PLOT_MAX plots open and the close queue full, that
allocation found every id owned. The split plot now closes first, and its
successor takes its id in the cycle after.

``pk_plx_run`` is not part of the cell proof.

K-induction of the whole id proof at length 4 (Bitwuzla) was first tried with the
pool invariants in place. It no longer fails on ``a_free_place``, but fails
on ``a_close_open``, ``a_merge_open``, ``a_open_owned`` and
``a_open_place`` from states that cannot be reached: a pass and a flush
running at once, a list count of 15 at PLOT_MAX = 8, and a close from the
pass pipeline during a flush walk. The id proof therefore also asserts that
a pass and a flush never run at once (``a_pass_flush``), that the bank
counts stay within PLOT_MAX (``a_bank_counts``), that the pass selection is
active only inside a pass (``a_pass_active``) and that the pipeline is empty
outside a pass (``a_pipe_empty``). These hold in the bounded run, but are
not inductive alone. Induction then fails first on ``a_bank_counts`` and
``a_pipe_empty`` themselves, from states in which a stage of A4 holds every
event kind at once and more list writes are queued than open ids exist.
Induction needs the legal stage contents, the position of the END item in
the pipeline, and the place of every open id inside a pass (the reader's
held words, the stages A1 to A4, the accumulator, the held list entry and
the words of the new bank). The PDR proofs of Section 8.6.1 now establish
``a_pass_flush``, ``a_pass_active`` and ``a_pipe_empty`` for every depth.
The place of every open id has not been written, and ``a_bank_counts`` and
the ownership properties are not proved beyond the bound.

8.6.1 Sequencing by PDR
~~~~~~~~~~~~~~~~~~~~~~~

The sequencing tasks prove for every depth that a pass and a flush never
run at once (``a_pass_flush``), that the pass selection is active only
inside a pass (``a_pass_active``), that the pipeline is empty outside a pass
(``a_pipe_empty``), that a merge and a drop never free an id in one cycle
(``a_one_free``), that a close with room in the queue is pushed
(``a_push_room``) and a close at a full queue is dropped with its id freed
(``a_drop_full``). They also prove the pool bounds of the id proof
(``a_pool_bound``, ``a_ids_ret_ready``, ``a_ids_count``, ``a_ids_counting``
and ``a_ids_inflight``). The tasks run ABC's ``pdr`` at PLOT_MAX = 4 and 8
in the harness of the id proof, where PART = 3 selects these properties
alone.

The proof cuts every comparison of data in the pass to a free value. These
are the keys that order runs, list entries and boundaries in A0, the reach
of a component in range (``reach_e``, ``reach_hi``, ``le_lo``, ``le_hi`` and
the run's lo in A1), the age sum, the extent test (``over``), the peak test
of a merge (``m_higher``), the split test and the age of a finish in A3, and
the store entry carried from A3 to A6. A cut signal takes any value in every
cycle, so the cut unit has every behaviour of the unit and more, and a
property proved of it holds of the unit. Each cut feeds a decision that the
RTL already qualifies by the kind of the item, so a free value never lets a
run item close or free an id as a plot would. With DATA_FREE set the harness
leaves out its assumptions on ranges, because nothing reads the ranges.
Flops are split to bits after the cuts, which drops the range, age, sequence
and sum fields from the model. With every property of the id proof at
PLOT_MAX = 2 this leaves 272 flops, against 1,360 without the split.

PDR on the same reduced unit at PLOT_MAX = 2 with every property of the id
proof proved the eleven sequencing properties within a minute, and no
ownership property, count or budget property in 5 minutes. Alone, the three
count properties ``a_bank_counts``, ``a_open_bound`` and ``a_alloc_avail``
were proved at PLOT_MAX = 2 in 159 seconds once, but the same task timed out
at 600 seconds in ``make formal-plx`` at a load of about 35, and did not
finish in 13 minutes at PLOT_MAX = 4, so it is not part of the target. With the id returns also left out, it proved ``a_closed_ids``
as well and nothing more in 5 minutes. These runs were made outside
``make``. The reduced unit does not help the bounded proofs, because the
free comparisons add choices in every cycle. ABC's ``bmc3`` reached depth 34
in 138 seconds on it and Bitwuzla depth 36 in 5 minutes, against depth 36 in
114 seconds for the budget proof of the unit with its comparisons.

8.6.2 Three passes to a merge at a full queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan tasks check the ids and lists properties at PLOT_MAX = 2 up to
depth 48, in a harness narrowed so that this depth takes in the first drop
at a full close queue and a merge that frees room. With PLAN set, the run
items follow one order of kinds, which is START, two RUN and END in the
first two passes and START, three RUN and END in the third. Each item is
offered in the first cycle that it may be, the report unit returns no id and
no flush is requested. Every other input stays free. These are the ranges of
the runs in the first and last eight cells (RANGE_ENDS), the cuts and
boundary pops, the sweep fields, and the configuration taken at each START.
The close queue of two entries can then fill in the second pass, and a merge
can meet it in the third with PLOT_MAX plots open. The ids and lists tasks
keep the reductions of their PLOT_MAX = 4 tasks.

The cover task ``plx-plan-cover`` reaches the steps given in the table
below, counted from reset, with the same harness.

==================  ====  =====================================================
Cover               Step  Event
==================  ====  =====================================================
``c_drop``          42    A close dropped at a full queue
``c_merge_full``    44    A merge that frees an id with PLOT_MAX plots open
                          and the queue full
``c_merge_room``    47    A new plot on the id that such a merge freed, with
                          the queue still full
==================  ====  =====================================================

The plan is one slice of the inputs and not a proof for every order of
items. Without the plan, in the budget harness, the same three covers were
reached at steps 35, 44 and 47 in 6 minutes outside ``make``. With the returns left out and every item offered at once
but the kinds free, the id proof reached depth 39 in 3.5 minutes, so depth
48 was not tried within the time-out.

The tasks, their kind and size, and the times measured with
``make formal-plx`` on a shared machine at a load of 25 to 35 are given in
the table below. Every task passed, and the whole target, with the cell
tasks below, took about 34 minutes. ``plx-lists`` ended 22 seconds inside its
time-out, so the bounded tasks at PLOT_MAX = 4 can time out on a machine
that is loaded further.

=================  ======================  ============  ====================================  ========
Task               Kind                    Size          Properties                            Time (s)
=================  ======================  ============  ====================================  ========
plx-ids-prove      k-induction, length 1   PLOT_MAX = 4  a_free_place, a_alloc_free,           18
                                                         a_pool_bound, a_spill_bound,
                                                         a_ids_ret_ready, a_ids_count,
                                                         a_ids_counting, a_ids_inflight
plx-ids            bounded, depth 32       PLOT_MAX = 4  a_free_place, a_open_place,           363
                                                         a_alloc_free, a_close_open,
                                                         a_merge_open, a_one_free,
                                                         a_alloc_avail, a_pool_bound,
                                                         a_spill_bound, a_open_owned,
                                                         a_open_bound, a_ids_ret_ready,
                                                         a_ids_count, a_ids_counting,
                                                         a_ids_inflight, a_pass_flush,
                                                         a_bank_counts, a_pass_active,
                                                         a_pipe_empty, a_budget_alloc,
                                                         a_alloc_budget, a_open_ids,
                                                         a_open_ids_count, a_closed_ids,
                                                         a_push_room, a_drop_full
plx-ids8           bounded, depth 23       PLOT_MAX = 8  as plx-ids                            321
plx-budget         bounded, depth 36       PLOT_MAX = 2  as plx-ids                            439
plx-lists-prove    k-induction, length 3   PLOT_MAX = 8  a_list_interval, a_list_order,        42
                                                         a_rdq_word, a_rdq_done, a_rdq_end,
                                                         a_rdq_ptr, a_rdq_popped,
                                                         a_rdq_held, a_rdq_taken,
                                                         a_rdq_sorted, a_rdq_next,
                                                         a_rdq_inflight, a_rdq_last
plx-lists          bounded, depth 31       PLOT_MAX = 4  a_list_wr_interval, a_list_wr_order,  578
                                                         a_list_wr_bnd, a_list_interval,
                                                         a_list_order, a_bq_order
plx-lists8         bounded, depth 22       PLOT_MAX = 8  as plx-lists                          192
plx-cells          bounded, depth 20       PLOT_MAX = 8  a_cells                               71
plx-ids-cover      cover, depth 30         PLOT_MAX = 4  c_ids_spill, c_ids_refill,            8
                                                         c_ids_reuse
plx-lists-cover    cover, depth 24         PLOT_MAX = 8  c_rdq_full, c_rdq_second              4
plx-cover          cover, depth 40         PLOT_MAX = 4  c_pass, c_close, c_second_pass,       369
                                                         c_list_second, c_list_full,
                                                         c_id_reuse, c_flush, c_drop
plx-seq4           PDR, every depth        PLOT_MAX = 4  a_pass_flush, a_pass_active,          12
                                                         a_pipe_empty, a_one_free,
                                                         a_push_room, a_drop_full,
                                                         a_pool_bound, a_ids_ret_ready,
                                                         a_ids_count, a_ids_counting,
                                                         a_ids_inflight
plx-seq8           PDR, every depth        PLOT_MAX = 8  as plx-seq4                           17
plx-plan-ids       bounded, depth 48       PLOT_MAX = 2  as plx-ids                            220
plx-plan-lists     bounded, depth 48       PLOT_MAX = 2  as plx-lists                          132
plx-plan-cover     cover, depth 48         PLOT_MAX = 2  c_drop, c_merge_full, c_merge_room    81
=================  ======================  ============  ====================================  ========

The pool cover shows a spill, a refill from the RAM after the reset count
and an id allocated a second time. The reader cover shows a whole bank of
PLOT_MAX words read out, and a pop in a second read of a bank that was
rewritten after the first.

The id proof of the whole unit keeps an owner for every id (free, open or
closed) that follows allocations, closes, drops, merges and returns. A free
id must be held in exactly one place among the pool, the spill RAM between
its pointers, the RAM read in flight and the ids not yet counted out after
reset, and an id that is not free must be in none of them. Between passes
every open id must sit in exactly one entry of the current list bank. Within
a pass the pipeline is treated as one place, so the proof checks there only
that an allocation takes a free id and that a close, a drop or a merge gives
up an open one. Closed ids stay with the model of the close queue until
they are returned.

The list proof of the whole unit checks the new list as it is written (lo
not above hi, lo above the previous entry's hi, a kept boundary not below
its plot's hi), the old list as it is read, and rising boundary positions
within each bank. The cell proof checks that between passes the cells taken
in runs equal the cells of the open plots plus those of the plots pushed to
the close queue, of closes dropped at a full queue and of runs lost at
PLOT_MAX.

Every property is also a concurrent assertion of the same name in the bound
checker ``pk_plx_asc_chk``, which is bound in the unit testbench of
``pk_plx_asc`` and in the top-level testbench. The covers ``c_list_second``,
``c_list_full``, ``c_id_reuse``, ``c_flush``, ``c_drop``, ``c_merge_full``,
``c_merge_room``, ``c_ids_spill``, ``c_ids_refill``, ``c_ids_reuse`` and
``c_rdq_full`` are also cover properties there. At the top level the budget properties check the report
unit itself, whose close queue must count an entry until its id is
returned. The
checker counts places by indexing with the id held in each
place, which is cheaper in simulation than the harness's comparison of
every id with every place. The reader properties are checked there against
the current list bank, and the pool properties against the unit's own pool.

The cells of every accepted detection are followed from the input port to the
plot records by one proof per unit, which ``make formal-plx`` runs with the
others and ``make formal-plx-cells-all`` runs alone. The input proofs take
``pk_plx_in`` at PLOT_MAX = 8, whose FIFO then holds 32 records, because
PLX_IN_DEPTH follows from PLOT_MAX alone. Every group of beats up to
``s_axis_tlast`` gets exactly one verdict, counted in CNT_RECORDS when it
passes the checks and in CNT_INPUT_ERR when it does not, and an accepted
record has the type of its first beat. A symbolic record, chosen freely by
the solver, is then followed through the RAM, the read in flight and the
prefetch buffer. It stays intact and leaves exactly once, and a detection
leaves as one DET item with its own range, level and weight, or, in a sweep
that started with ENABLE clear, is consumed without an item. Such a detection
is counted in CNT_RECORDS and nowhere else, as the Papakura Plot Extractor
Interface Specification, Section 6.3, says. The items leave in START, DET,
END order. The run proof shows that the detections taken by ``pk_plx_run``
equal the cells of the runs it sends plus those it holds in its item buffer,
its current run and its output register, whatever the levels, the
configuration and the boundary head, so cuts at valleys, extents and
boundaries lose and duplicate no cell. The report proof takes ``pk_plx_fin``
at PLOT_MAX = 4 and follows a symbolic close with the cell count of its store
entry. It is rejected exactly when it has fewer cells than MIN_CELLS or spans
fewer sweeps than MIN_SWEEPS, with the values pushed with it. Otherwise it
leaves as the next record in take order, with that cell count in N and, in
the lost field, the drops pushed with it plus those carried from rejected
plots, saturating at 65,535.

The composition rests on the item streams between the units. The input proof
asserts for every cycle the order and kinds of the items that the run proof
assumes, and the run proof assumes nothing else of its inputs. The run stream
that leaves ``pk_plx_run`` is the one whose cells the association proof
counts, and the closes and store N fields that the association pushes are
what the report proof takes. The report proof assumes that a closing id is
not held by the report unit, that an id's store entry keeps its N until the
id is returned, that a store read is granted only on request, and that the
qualification values lie in the registers' legal ranges. Within the input
unit, the FIFO and sequencer invariants proved by the records task are
assumed by the FIFO task, which proves none of them itself. The composition
is not yet complete in three places. The association proof is bounded at
depth 20 and assumes runs of at most 3 cells that rise in range and stay
inside the live boundaries, which the run proof does not establish
(``pk_plx_run_chk`` checks the rise and the shape in simulation). The report
proof models the association's lost count as the drops since the previous
push, which no proof checks in ``pk_plx_asc``. The input proof takes the end
of a pass and of a flush only after their start, which the association proof
does not assert.

The cell tasks, their kind and the times measured with ``make formal-plx``
in the same run are given in the table below. Every task passed.

====================  =====================  ======================================  ========
Task                  Kind                   Properties                              Time (s)
====================  =====================  ======================================  ========
plx-cells-in-records  k-induction, depth 4   a_in_verdict_one, a_in_verdict_beat,    4
                                             a_in_verdict_once, a_in_verdict_end,
                                             a_in_verdict_type, a_in_item_kind,
                                             a_in_item_order
plx-cells-in-fifo     k-induction, depth 4   a_in_written, a_in_record_pop,          19
                                             a_in_det_item
plx-cells-in-sweep    bounded, depth 20      a_in_det_sweep, a_in_skip_sweep         61
plx-cells-in-cover    cover, depth 24        A detection sent and one consumed, a    7
                                             detection record dropped as an error
plx-cells-in-full     cover, depth 116       A full input FIFO, reached at step 110  385
plx-cells-run         k-induction, depth 4   a_run_cells                             7
plx-cells-run-cover   cover, depth 24        Valley, extent and boundary cuts, an    3
                                             END after three cells, a full item
                                             buffer
plx-cells-fin         k-induction, depth 4   a_fin_verdict, a_fin_rejected,          16
                                             a_fin_cells, a_fin_drops,
                                             a_fin_waiting
plx-cells-fin-cover   cover, depth 24        A drop, a push carrying a drop count,   6
                                             a rejection, a record
====================  =====================  ======================================  ========

The FIFO fills only after 32 records of three beats, so the full-FIFO cover
drives one fixed sweep of detections at full rate into a run builder that
takes nothing. A record that carries a drop count reaches the sink only after
the plots queued ahead of it, each a store read of PLX_SLOT cycles apart, so
the report cover stops at the push of that count. The record itself lies
beyond the depth that a cover reaches in 300 seconds, and the induction
covers it.

The same properties are concurrent assertions of the same names in
``pk_plx_in_chk``, ``pk_plx_run_chk`` and ``pk_plx_fin_chk``. In simulation
every record is checked rather than one symbolic record. ``a_in_det_item``
and ``a_in_det_sweep`` compare each DET item with the accepted detections
kept in order, and ``a_fin_cells`` and ``a_fin_drops`` compare each plot
record with the plots taken and judged before it, reading the cell count of a
close from its store entry when the report unit takes it. The checkers add
three counting forms, ``a_in_dets``, ``a_fin_cell_sum`` and
``a_fin_drop_sum``, which compare the detections and cells taken, sent,
rejected and held, and the last of which stops once a lost count has
saturated. These three checkers are bound in the unit testbenches. The
top-level testbench does not list them, so the top-level runs reported for
them add their files through ``PLX_EXTRA``.

9 Plot extractor
================

The plot extractor ``pk_plx`` has its own testbench, which plays a case
written by the plot extractor model and compares every plot record, the
register reads and the ``pslverr`` values with the model's. Each feature
has a cover point in the bound checker ``pk_plx_cov``, on port events and
on the handshakes between the units.

A reset test lowers ``rst_n`` 3 time units after a falling edge, once
``reset_at`` records are in, while a beat that is not the first of its
record is offered with ``s_axis_tready`` high. It checks that no output
changes before the next rising edge, winds the inputs down as a source
that keeps the protocol would, offers the rest of the cut record from the
first cycle after release, with an ID read timed to complete in that cycle,
and replays the case.

``make coverage-plx`` runs every run of ``make test-plx`` in Verilator on a
coverage build, side by side and each with its own coverage file: the named
cases, the sink cases at a ready percentage of 60 (``<case>_sink``), the
reset tests (``<case>_reset``), the random initial state runs
(``<case>_random``) and the chained runs behind ``pk_cfar``
(``<case>_chain``). It merges them and fails when line or branch coverage
of ``rtl/plx/`` is below 90%, an exclusion lacks a reason or no longer
matches, a run fails, or a cover point listed here is not hit by the run
named beside it. A run that fails counts for no coverage. Exclusions are
kept, each with its reason, in ``dv/coverage/plx_exclusions.txt``.

9.1 Records and input errors
----------------------------

Every record type is covered on its first beat, and every input error of
the Plot Extractor Interface Specification, Section 3.4, is covered in the
cycle it is detected.

=============================  ======================  ===========================
Cover point                    Run                     Event
=============================  ======================  ===========================
c_plx_in_detection             plx_record              Detection record accepted
c_plx_in_summary               plx_record              Summary record accepted
c_plx_rec_ok                   plx_record              Record passes every check
c_plx_out_plot                 plx_record              Plot record sent
c_plx_err_type                 plx_malformed           Type other than 1 or 2
c_plx_err_short                plx_malformed           tlast on the first or
                                                       second beat
c_plx_err_long                 plx_malformed           No tlast on the third beat
c_plx_err_order                plx_malformed           Range not above the
                                                       previous detection's
c_plx_err_level                plx_err_level           X0 not above T
c_plx_err_ended                plx_cfar_reset          Sequence number of the
                                                       last ended sweep
=============================  ======================  ===========================

9.2 Sweeps, FLUSH and ENABLE
----------------------------

A sweep end is covered where the input unit hands it to the run builder. A
flush at a boundary is requested while no sweep is in progress, and one in
mid-sweep while a sweep is in progress, so it waits for that sweep's pass.

=============================  ======================  ===========================
Cover point                    Run                     Event
=============================  ======================  ===========================
c_plx_end_summary              plx_record              Sweep ended by its summary
c_plx_end_sequence             plx_cfar_reset          Sweep ended by a record of
                                                       another sequence number
c_plx_end_stall                plx_cfar_reset          Stalled sweep ended by a
                                                       due flush
c_plx_flush_boundary           plx_flush_midsweep      FLUSH written between
                                                       sweeps
c_plx_flush_midsweep           plx_flush_midsweep      FLUSH written inside a
                                                       sweep
c_plx_flush_run                plx_flush_midsweep      Flush started
c_plx_flush_done               plx_flush_midsweep      Flush ended
c_plx_enable_set               plx_enable_midsweep     STATUS.ENABLED set
c_plx_enable_cleared_midsweep  plx_enable_midsweep     ENABLE cleared inside an
                                                       enabled sweep
=============================  ======================  ===========================

9.3 Cuts and association
------------------------

The cuts are covered in the run builder when the detection that causes them
is taken. The closes are covered in the association pass, apart from the
age-out of a plot alone, which is covered where its close is queued.

=============================  ======================  ===========================
Cover point                    Run                     Event
=============================  ======================  ===========================
c_plx_cut_valley               plx_split_drop          Valley cut in range
c_plx_cut_extent               plx_record              Run cut at EXT_R cells
c_plx_cut_live                 plx_cut_first_cell      Run cut at a live boundary
c_plx_merge                    plx_merge_late          Plot merged into another
c_plx_split_az                 plx_cut_split           Azimuth split confirmed
c_plx_close_extent             plx_cut_extent          Plot closed at EXT_AZ
c_plx_close_extent_first       plx_extent_first        First plot of a component
                                                       closed at EXT_AZ when a run
                                                       joins it
c_plx_close_ageout             plx_gap_az_limits       Plot closed by age on
                                                       arrival
c_plx_close_age_alone          plx_gap_az_limits       Plot alone closed by age
c_plx_capacity_drop            plx_capacity            Plot not started, PLOT_MAX
                                                       open
c_plx_queue_drop               plx_close_queue_full    Close dropped at a full
                                                       close queue
=============================  ======================  ===========================

A plot whose live boundary follows it with no run or new cut between them
is taken with that boundary, and its component is sealed until the next
item. Four named cases drive these items, as given in the table below, and
run in ``make test-plx`` on both simulators. ``plx_seal_walk`` also runs in
the reset runs, with the reset 30 cycles after the summary of the sweep
whose pass walks the list.

======================  ============================  ================================
Case                    Stimulus                      Expected
======================  ============================  ================================
plx_seal_ageout         A split pair above a lone     The age-out close leaves before
                        plot, the lower one of the    the close by age at 100 and the
                        pair ageing out on arrival    close by azimuth split at 300
                        with its boundary             (Section 4.5, rule 2)
plx_seal_pass_end       A pair whose upper plot ages  The boundary is discarded, so a
                        out behind the lower one at   shallow run over both is not
                        the end of a pass, then       cut, and both flushes complete
                        flushes of a list of one
                        plot and of an empty list
plx_seal_walk           Eight plots with boundaries   Closes in stream order, and the
                        that age out on arrival,      boundary between the two
                        close by age or are           survivors stays live
                        extended in one pass
plx_seal_new_cut        A valley cut in the run       The plot joins the lower run,
                        below a plot, inside the      and the run between the cuts
                        plot's interval               starts a plot
======================  ============================  ================================

9.4 Report path and handshakes
------------------------------

The flags are covered on the first beat of a record accepted by the sink,
and the sink stall on a beat after the first, with the record under way.

=============================  ======================  ===========================
Cover point                    Run                     Event
=============================  ======================  ===========================
c_plx_reported                 plx_record              Plot reported
c_plx_rejected                 plx_lost_rejected       Plot failing qualification
c_plx_sink_stall               plx_record_stall        Sink stall inside a record
c_plx_flag_merged              plx_merge_late          MERGED in a sent record
c_plx_flag_split               plx_sticky_cut          SPLIT in a sent record
c_plx_flag_truncated           plx_cut_extent          TRUNCATED in a sent record
c_plx_flag_incomplete          plx_back_to_back        INCOMPLETE in a sent record
c_plx_flag_flushed             plx_flush_full          FLUSHED in a sent record
c_plx_in_wait                  plx_flush_full          Input item held by the run
                                                       builder
c_plx_run_wait                 plx_band                Run held by the
                                                       association unit
=============================  ======================  ===========================

9.5 Parameters and interrupt
----------------------------

The interrupt case reads PARAM, raises every IRQ_STATUS source, and clears
each bit by writing 1. It checks ``irq`` after every event, every
IRQ_ENABLE write and every clear, one cycle after the last register access,
against the OR of the bits that the model has set in both registers. The
PLOT source stays masked until every record has left, because the cycle in
which it is set depends on the sink.

=============================  ======================  ===========================
Cover point                    Run                     Event
=============================  ======================  ===========================
c_plx_param_read               plx_irq                 PARAM read
c_plx_irq_enable_write         plx_irq                 IRQ_ENABLE written
c_plx_irq_set                  plx_irq                 ``irq`` asserted
c_plx_irq_clear                plx_irq                 ``irq`` deasserted
=============================  ======================  ===========================

9.6 Random scenes
-----------------

Six cases are constrained random scenes written by
``dv/model/plxmodel/random_scenes.py``, each on its own fixed seed and each
run in ``make test-plx`` like the named cases. Targets move in range over a
span of sweeps with a beam-shaped level in azimuth, some with several
humps in range or a fade of a few sweeps, among random single-cell
clutter. Fields that the extractor ignores (mode, depth, the other summary
flags, lost and dropped counts) are random in every record. Records follow
the detector's slots of 8 cycles a cell, and every sweep is followed by
3 PLOT_MAX + 160 cycles for its pass and a flush. A record whose pass
closes plots waits until the sink has taken every earlier plot, so the
close queue never fills while the sink is open. Between some sweeps the
scenes read STATUS, the input, sweep, drop and capacity counters and the
settled IRQ_STATUS bits. The themes are given in the table below.

=====================  ========  ===================================================
Case                   PLOT_MAX  Stimulus
=====================  ========  ===================================================
plx_random_dense       256       25 to 40 small crowded targets and clutter, random
                                 legal configuration, merges, splits and cuts
plx_random_extended    256       Long targets with valleys and bands of clutter,
                                 EXT_R of 6 to 48 cells and EXT_AZ of 3 to 20 sweeps
plx_random_capacity    8         12 to 24 targets and dense clutter, so that runs
                                 are lost at PLOT_MAX
plx_random_config      256       Legal and refused writes of every configuration
                                 register between sweeps, and some inside sweeps
plx_random_errors      256       Malformed records, level, range and sequence
                                 errors, sequence gaps and a wrap, a sector scan
                                 through azimuth 0, OVERFLOW and MERGED summaries,
                                 missing summaries, FLUSH and ENABLE writes inside
                                 and between sweeps, and a detector that stops
                                 inside a sweep until it stalls
plx_random_stall       8         A sink ready percentage of 10 to 95 and one full
                                 stall over 8 to 20 sweeps that fills the close
                                 queue, with rejected plots behind the held ones
=====================  ========  ===================================================

The stall theme draws MIN_CELLS and MIN_SWEEPS like the other themes. Its
seeds kept before that draw (``plx_random_stall_s22``, ``_s32``, ``_s36`` and
``_s39``) still run with both at 1, as they failed. ``make plx-soak`` runs every
theme on further seeds (``PLX_SOAK_SEEDS``, 20 by default, from
``PLX_SOAK_FIRST``) in both simulators and lists each failing theme and
seed. It is not part of ``make check`` and is run before a release. A seed
that fails there is kept as a case named after its theme and seed (for
example ``plx_random_errors_s8``), which ``make test-plx`` runs with the
named cases. The kept seeds run in ``make test-plx`` alone, because
``make coverage-plx`` fails on any failing run. The 23 seeds kept so far
found the faults fixed in the association's split close and in
STATUS.SWEEP and STATUS.FLUSHING, and all of them pass now.

9.7 Requests in one cycle
-------------------------

The rows of the concurrent request table of the Plot Extractor Interface
Specification, Section 7.1, are covered in the cycle where the two requests
meet. A case places a write against a sweep start from the start lag of
Section 3.2 of that specification, and the testbench counts the
configuration writes that fall one cycle before, in and one cycle after a
start, the ENABLE writes in a start cycle and the FLUSH writes in and one
cycle after a start, against the counts in the case's params.txt, in both
simulators.

The probe ``pk_plx_start_probe``, bound to ``pk_plx_in_seq``, gives the
testbench the start strobe, the pass end, the flush start and end, and the
configuration in force. The testbench keeps a shadow of every register write
seen at the port and asserts the properties below.

* ``a_start_config``: the configuration and ENABLE taken at a start equal the
  shadow before the write of the start cycle.
* ``a_flush_first``: no sweep starts after a FLUSH write until a flush
  starts, nor in the cycle of the write when a pass ends in it.
* ``a_irq_clear_event``: FLUSH_DONE is still set after a clear written in the
  cycle a flush ends.

=============================  ======================  ===========================
Cover point                    Run                     Event
=============================  ======================  ===========================
c_plx_start_cfg_write          plx_start_write         Configuration write in the
                                                       start cycle
c_plx_start_enable_write       plx_start_enable        ENABLE write in the start
                                                       cycle
c_plx_start_flush_write        plx_start_flush         FLUSH write in the start
                                                       cycle
c_plx_flush_pass_end           plx_flush_pass_end      FLUSH written as a pass
                                                       ends, a sweep waiting
c_plx_flush_end_write          plx_same_cycle          FLUSH written as a flush
                                                       ends
c_plx_stall_beat               plx_stall_beat          Beat accepted as the open
                                                       sweep would stall, flush due
c_plx_flush_before_start       plx_flush_waiting       Flush started with a sweep
                                                       waiting
c_plx_flush_disabled           plx_start_enable        FLUSH run with ENABLE and
                                                       STATUS.ENABLED clear
c_plx_enable_reset_midsweep    plx_enable_midsweep     ENABLE set again inside an
                                                       enabled sweep
c_plx_irq_clear_event          plx_irq_clear_flush     FLUSH_DONE cleared as a
                                                       flush ends
c_plx_count_read_increment     plx_count_read          Counter read in the cycle
                                                       of its increment
c_plx_close_at_free            plx_close_at_free       Close in the cycle a full
                                                       close queue frees its head
=============================  ======================  ===========================

The case that drives each row of the concurrent request table is given in
the table below.

==================================================  =====================  =================================
Requests in one cycle                               Case                   Check
==================================================  =====================  =================================
Configuration write and a sweep start               plx_start_write        Plots, ``a_start_config``
ENABLE write and a sweep start                      plx_start_enable       Plots, ``a_start_config``
FLUSH write and a sweep start                       plx_start_flush        Plots, ``a_flush_first``
FLUSH write and the end of a pass                   plx_flush_pass_end     ``a_flush_first``
FLUSH write and the end of a flush                  plx_same_cycle         Plots, FLUSH and FLUSH_DONE
A beat accepted and the stall of the open sweep     plx_stall_beat         Plots and counters
A waiting flush and a waiting sweep start           plx_flush_waiting      Plots, ``a_flush_first``
FLUSH while ENABLE is clear                         plx_start_enable       FLUSH_DONE and counters
ENABLE cleared and set again before the pass ends   plx_enable_midsweep    Plots and counters
Counter read and its increment                      plx_count_read         Counter values, read placement
IRQ_STATUS clear and a new event on that bit        plx_irq_clear_flush    ``a_irq_clear_event``
A close and the report path freeing a queue entry   plx_close_at_free      Lost count, CNT_DROPPED
A drop and the next queued close                    plx_close_queue_full   Lost count in the plot records
==================================================  =====================  =================================

In ``plx_start_write`` each of GAP_R, SPLIT_DROP, MIN_CELLS, EXT_AZ and
GAP_AZ is written once at each of the three offsets, and a model test
checks that taking any of these writes on the other side of its start
changes the plots or the counters.

``plx_flush_pass_end`` writes FLUSH once per sweep, each time one cycle
later, from 8 to 55 cycles after the summary of the sweep is accepted, so
that one write meets the end of its pass. A waiting sweep starts in the
cycle after its pass ends, so the FLUSH written in that cycle is pending
before the start. The records are the same in either order, so only the
assertion sees a fault here, and ``a_flush_pass_end_no_start`` in the start
probe checks the same rule inside the block. ``a_flush_first`` holds in
every run of ``make test-plx`` on ``tb_plx``. The chained runs on ``tb_chain`` do not
carry these assertions.

``plx_start_flush`` writes FLUSH one cycle before, in and one cycle after
the start of a sweep from idle, each in a block of its own. The sweep before
the raced one opens a plot, and the raced sweep extends it. A write in or
after the start cycle leaves the sweep to start, and the flush after its
pass closes the plot with 2 sweeps. The write before the start is due when
the sweep would start, so the flush runs first and closes the plot with 1
sweep, and the raced sweep starts a new plot that ages out. The testbench
counts the writes in and after a start, and it counts the write before as
the one flush that starts with a sweep waiting.

``plx_irq_clear_flush`` follows each of three flushes with a train of
FLUSH_DONE clears, the trains one cycle apart, so that one clear meets the
end of a flush. The last clears come after the flush, so the final
IRQ_STATUS read does not show the race, and only the assertion does.

The two remaining races are placed from the event cycles of the Plot
Extractor Interface Specification, Section 7.2. The testbench checks their placement at the ports alone,
so a race that slips by a cycle fails the case even where the values would
not show it.

``plx_count_read`` reads CNT_RECORDS, CNT_INPUT_ERR and CNT_SWEEPS with the
setup cycle one cycle before, in and one cycle after the increment, which
falls 2 cycles after the ``s_axis_tlast`` beat of the second detection, of a
detection whose level is not above its threshold and of the summary of a
sweep. The reads before and in the increment cycle return the old count and
the read after it the new one. The plot of those sweeps then closes into a
stalled sink. The sink is released so that a read of CNT_REPORTED has its
setup cycle in the cycle of the ``m_axis_tlast`` beat, which returns 0, and
a read 3 cycles later returns 1. The testbench counts the reads against the
tlast beats (3 before, 4 in and 3 after an increment).

``plx_close_before_free``, ``plx_close_at_free`` and ``plx_close_after_free``
run at PLOT_MAX 8 with the sink stalled. Ten closes fill the report path and
the close queue while one target stays open. The sink is released, and the
head entry is freed at the end of cycle 3 after the ``m_axis_tlast`` beat of
the held record. A FLUSH write from idle closes the open plot in cycle 2, 3
or 4 after that beat. The close in cycle 2 or 3 is dropped, so CNT_DROPPED
reads 1 and the plot closed by the final flush carries a lost count of 1.
The close in cycle 4 takes the freed entry and is reported with FLUSHED. The
cover point ``c_plx_close_at_free`` is hit by a close, queued or dropped, in
the cycle of the free.

``plx_flush_many_early``, ``plx_flush_many_before_free`` and
``plx_flush_many_at_free`` flush four plots in the same arrangement, from
cycle 1, 2 or 3 after the beat, with four ids in the free-id pool. The flush
from cycle 1 drops closes in cycles 1 and 2, which fills the pool and holds
the free until its last close, so all four plots are dropped and the plot
closed by the final flush carries a lost count of 4. From cycle 2 or 3 the
entry is freed at the end of cycle 3, the close in cycle 4 takes it (the
third plot with a lost count of 2, or the second with 1) and the other
closes are dropped. The model closes such a flush one plot per cycle
against the free.

The testbench checks that the FLUSH write of each of these six cases has its
access cycle at the gap that the case places from an ``m_axis_tlast`` beat.
The gap is one cycle before the beat for ``plx_flush_many_early`` and 0, 1
or 2 cycles after it for the others.

9.8 Report path, capacity and input timing
------------------------------------------

Four named cases check rules of the Plot Extractor Interface Specification
that the random scenes reach only by chance. They are given in the table
below and run in ``make test-plx`` on both simulators.

=========================  ===============================  ===============================
Case                       Stimulus                         Expected
=========================  ===============================  ===============================
plx_spec_rejected_held     PLOT_MAX 8, MIN_CELLS 2, sink    The first rejected plot is
                           stalled. One close per sweep:    discarded at once. The second
                           a reported plot, a rejected      keeps a queue entry, so 7
                           one, a reported one, a           reported plots are queued, 2
                           rejected one and 10 reported     are dropped, and the first
                           ones, then the sink released     plot after the release carries
                                                            a lost count of 2 (Section 5.1)
plx_spec_merge_room        PLOT_MAX 8 open, two of them     The plot below is lost to
                           merged by one run in the next    PLOT_FULL and the plot above
                           sweep, with a new target below   starts in the room of the
                           the pair and one above it        merge (Section 4.7)
plx_spec_input_full        PLOT_MAX 256. A pass that ages   ``s_axis_tready`` falls after
                           250 plots and a flush, while     132 records of the waiting
                           the next sweep's 200 records     sweep and one beat more, and
                           are offered back to back         no record is lost (Section
                                                            3.5)
plx_spec_walk_hold         PLOT_MAX 128, 128 split plots    ``s_axis_tready`` never falls
                           with 127 live boundaries, the    (Section 3.5)
                           pass of an empty sweep and a
                           flush, behind a burst of 20
                           records and then one record
                           per 8 cycles
=========================  ===============================  ===============================

No target checks the pass bound of Section 4.4, because the testbench does
not see the runs or the sweep start. It was measured on 1,918 passes: every
named and random case, the two chained cases of ``make perf-plx``, and
scenes built to slow the pass (runs that each merge two plots, records
waiting in the FIFO, plots separated by live boundaries). Every pass ended
at least 19 cycles within the bound, and none used more than 65% of it.

9.9 Chained scenes
------------------

The chained testbench ``tb_chain`` connects the record stream of ``pk_cfar``
to ``pk_plx`` and plays a detector case on the detector's input. The plot
extractor model is then fed with the records that the detector actually
sent, and every plot record and counter read must match it bit for bit.
Besides ``smoke_ca`` and ``ca_family``, the chain runs radar scenes written
by ``dv/model/chain_scenes.py``, each on the fixed seed listed in its table.
Targets span several cells in range and are shaped by a beam in azimuth,
most with Swerling 2 fluctuation from sweep to sweep. The scenes are given
in the table below.

=====================  ===  ======  ===========================  ================================
Case                   L    Groups  Detector                     Stimulus
=====================  ===  ======  ===========================  ================================
chain_extended         256  28      OS, N 32, k 24               Three targets of 3, 5 and 8
                                                                 cells, beams 4 to 6 sweeps wide
chain_split_pair       192  24      OS, N 32, k 24               A 10-cell target with a 2-cell
                                                                 valley 10 dB deep, and two
                                                                 4-cell targets that overlap in
                                                                 range, 10 sweeps apart
chain_merge_bridge     128  18      OS, N 32, k 24               Two 3-cell targets 3 cells
                                                                 apart, joined from the seventh
                                                                 sweep by a third between them
chain_azimuth_wrap     128  20      GO, N 16                     Targets across azimuth tag 0,
                                                                 staggered repetition intervals
                                                                 with a range gate, two missed
                                                                 and two header triggers
chain_sea_edge         256  24      GO, then ACOSD forward,      Lognormal clutter (sigma 0.355)
                                    N 24, p 16                   with a 10 dB edge, targets on
                                                                 both sides and at the edge, the
                                                                 detector reprogrammed mid-scan
chain_clutter_patch    320  16      ACCAD backward, N 36,        Weibull clutter (beta 1.5) with
                                    p 24, M 2                    a 12 dB patch and a target in it
chain_long_target      64   72      CA, N 16                     A fixed 2-cell target in every
                                                                 sweep, beyond EXT_AZ
chain_dense            512  8       OS, N 16, k 8, M 2           A strong cell in every other
                                                                 cell, and a group clipped at
                                                                 full scale (SATURATED)
chain_held_link        128  48      OS, N 32, k 24               A fixed 4-cell target and three
                                                                 fluctuating targets of 3 to 6
                                                                 cells in every sweep, run again
                                                                 with the link held
=====================  ===  ======  ===========================  ================================

Each scene also writes the extractor settings that suit it into
``plx_regs.txt`` in its case folder, one line per register with its name,
address and value in hex. The testbench writes them over APB in file order
before it sets ENABLE and logs every write, and the model applies the logged
writes in the same order. ``smoke_ca`` and ``ca_family`` have no such file
and run at the reset values. The settings are given in the table below, and
every register not listed keeps its reset value.

=====================  =====================================================
Case                   Settings
=====================  =====================================================
chain_extended         GAP_R 2, MIN_CELLS 4, MIN_SWEEPS 2
chain_split_pair       SPLIT_DROP 0x0600, GAP_AZ 1
chain_merge_bridge     GAP_R 0, SPLIT_DROP 0, GAP_AZ 3
chain_azimuth_wrap     GAP_AZ 4, MIN_SWEEPS 2
chain_sea_edge         GAP_R 0, MIN_CELLS 3
chain_clutter_patch    EXT_R 4, MIN_CELLS 2
chain_long_target      EXT_AZ 16, MIN_SWEEPS 3
chain_dense            GAP_R 3, EXT_R 32, SPLIT_DROP 0, MIN_CELLS 8
chain_held_link        GAP_AZ 3, MIN_CELLS 2
=====================  =====================================================

Every chained run has a plot sink that is ready on 70% of cycles at random.
``chain_extended``, ``chain_split_pair`` and ``chain_dense`` run once more
at 25% (``PLX_CHAIN_SINK_PCT``). Both runs are part of ``make test-plx`` on
both simulators. The plots that each scene yields are given in the table
below, from ``dv/model/chain_scenes.py summary``, which runs the extractor
model with the scene's settings on the detector model's records. The
record, plot, rejected and INCOMPLETE counts of every run with the link
free, in both simulators, equal these figures. No plot was dropped in any
scene.

=====================  =======  =====  ===========  =========  ======  ======  ==========================
Case                   Records  Plots  Multi-cell,  Rejected   Most    Most    Plots with MERGED, SPLIT,
                                       multi-sweep             cells   sweeps  TRUNCATED, INCOMPLETE
=====================  =======  =====  ===========  =========  ======  ======  ==========================
chain_extended         235      12     12           11         43      16      0, 12, 0, 0
chain_split_pair       272      11     4            0          91      17      0, 4, 0, 3
chain_merge_bridge     216      8      3            0          144     18      1, 0, 0, 3
chain_azimuth_wrap     87       7      7            13         24      16      0, 3, 0, 0
chain_sea_edge         164      6      6            19         34      15      0, 5, 0, 1
chain_clutter_patch    127      6      6            5          31      10      0, 2, 3, 0
chain_long_target      298      14     14           27         33      16      0, 5, 5, 1
chain_dense            2,031    9      9            7          256     8       2, 0, 9, 8
chain_held_link        657      28     28           2          192     48      0, 27, 0, 2
=====================  =======  =====  ===========  =========  ======  ======  ==========================

The testbench option ``+link_hold=H`` holds the link between the two blocks
for stretches of H/2 to 3H/2 cycles, and ``+link_free=F`` sets the free
stretches between them in the same way. The hold is ANDed into both
``tvalid`` toward ``pk_plx`` and ``tready`` toward ``pk_cfar``, so no beat is
lost or duplicated. A hold never starts while a beat that ``pk_plx`` has seen
is still waiting, so ``tvalid`` is never withdrawn. The link is released for
good when the detector's input ends, so the last summaries always reach
``pk_plx`` and no sweep has to stall before the final flush. ``pk_cfar``
then drops detection records with OVERFLOW and merges summaries with MERGED,
and ``pk_plx`` marks INCOMPLETE every plot that an incomplete sweep extends.
The extractor model is fed the beats that ``pk_plx`` accepted, as in every
other chained run. A held case must be written for a report sink that is not
always ready, so that the detector's drop counts and flags are not checked
against the detector model, and the testbench refuses the option otherwise.

Every chained run, held or not, also checks that each record of the
detector case either reached ``pk_plx`` or is counted by ``pk_cfar`` in
CNT_RPT_DROP or CNT_SUM_LOST, and that the lost counts of the summaries on
the link add up to CNT_SUM_LOST. With the link free both counters must
read 0, and ``s_axis_tready`` of ``pk_plx`` must never fall in any run.

``make test-plx`` runs ``chain_held_link`` with the link held
(``PLX_CHAIN_HOLD_CASES``, stretches of about 6,000 cycles held and 3,000
free, from ``PLX_CHAIN_HOLD`` and ``PLX_CHAIN_FREE``) on both simulators,
besides its run with the link free. The run gives the figures in the table
below, the same in both simulators on seed 1, and all match the model.

=====================  =====  ==========  =========  =========  =========  =========  =====  ========  ==========
Case                   Holds  Records in  Detection  Summaries  Summaries  Lost       Plots  Rejected  INCOMPLETE
                                          records    with       with       summaries                   plots
                                          dropped    OVERFLOW   MERGED
=====================  =====  ==========  =========  =========  =========  =========  =====  ========  ==========
chain_held_link, held  7      364 of 657  285        17         4          8          23     0         13
=====================  =====  ==========  =========  =========  =========  =========  =====  ========  ==========

The chained runs with the link held are not part of ``make coverage-plx``,
which runs every chained case with the link free.

10 Clutter map
==============

10.1 Method
-----------

The clutter map is tested in a chained testbench, ``pk_cfar`` feeding
``pk_cmap`` through the tap and the return, with ``pk_cmap``'s AXI4 master on
a memory model that randomizes ready on every channel and the response
latency, injects error responses and checks every rule of the protocol.
Each case is written by ``dv/model/gen_cmap_case.py`` into ``build/`` and is
played by the testbench, which writes a log. ``dv/cmap/cmap_check.py`` reads
the case and the log and replays the log through the clutter map model
(``dv/model/cmapmodel``) and the detector's expected decisions. It checks
every tap level, every return, every decision and record, the counters and
the final memory image bit for bit, prints ``TB FAIL`` lines and exits 1 on
any difference or unreadable line, and prints ``TB PASS <case>`` otherwise.
It lists up to 40 differences, of which up to 12 are records, so that one
fault does not hide another. The record stream is aligned with the expected
one, so a lost or extra record is reported as such. A record's trigger time
is the time base that ``pk_cfar`` latched at the trigger pulse of its group,
taken from the log.

The model is given which groups were mapped and accumulated and which
visits had read errors, because these depend on memory timing. From them it
computes every row, every return and every word written. It also checks the
rules that need no timing: a group whose row has count 0 is mapped, a
mapped group is followed by mapped groups in its visit, no group is mapped
from a row read with an error, and flagged and oversize groups are never
accumulated. The rule that a group is unmapped only when its row was not
complete at its first cell is checked in SystemVerilog by a bound checker.

The model also reads every row burst from the log and checks three rules
that depend on memory timing. The update of a visit whose row has count 0
must start within 24 cycles of the later of the visit's end and the update
unit becoming free, which is the previous update's start plus 16 cycles
per row word and 16 more, the last response of the row write before it, or
the clear that dropped a visit ended before it.
A visit that ended before a CLEAR or a geometry change and still waits for
its on-demand read is dropped, and every other ended visit is updated after
it. The read error that an update reports must be the outcome of the
visit's row read, the first read of its row since the last clear that ends
after the visit began, whether that read was the visit's own or one it
shares with another buffer.
The testbench counts the failures of its bound checkers and of the memory
model, and its own pass line is printed only when there were none.

10.2 Case files
---------------

A case folder holds the detector's case files and ``cmap_groups.txt``, one
line per group with its sequence number, L, M, azimuth tag, short and lost
flags and CMAP_MODE. ``cmap.txt`` holds one item per line, as given in the
table below. In a case with two instances each instance has its own files
with the suffix 0 or 1, and MEM sits in ``cmap0.txt``. A case whose
memory timing is fixed can also hold ``cmap_exp.txt``, with a line MAPPED
<seq> or ACCUMULATED <seq> for each group that the interface specification
requires to be mapped or accumulated under that timing, and the checker
fails when such a group was not.

========================================  =====================================================
Item                                      Meaning
========================================  =====================================================
CW <label> <addr> <data>                  APB write to ``pk_cmap`` when the detector host
                                          reaches barrier <label>, or at the start for 0.
                                          Writes that follow an RST at the same label are
                                          issued from the first cycle after that reset ends.
MEM <lat_min> <lat_max> <ready> <seed>    Memory latency in cycles and ready percentage
RERR <bin> <n> [<beat>]                   Error response on beat <beat> (default 0) of the
                                          n-th row read of <bin>, counted from 0
WERR <bin> <n> [<burst>]                  Error response on burst <burst> (default 0) of the
                                          n-th row write of <bin>
LAT <label> <lat_min> <lat_max>           Memory latency from barrier <label> on
DLY <R|W> <bin> <n> <cycles>              Latency of <cycles> for every burst of the n-th row
                                          read (R) or write (W) of <bin>, counted from 0
TCUT <seq> <beats>                        Only the first <beats> tap beats of group <seq>
                                          reach ``pk_cmap``, as when ``pk_cfar`` is reset
                                          during the group, so the next ``tap_first`` cuts it
RST <label> <hold> [<beats>|return]       Reset ``pk_cmap`` and its memory port for <hold>
                                          cycles when <label> is reached. With <beats>, the
                                          reset waits for the next write burst and is
                                          asserted in the cycle after its AW handshake (0)
                                          or after <beats> W beats that are not the last of
                                          their burst. With return, it is asserted in a
                                          cycle with a valid return, and with an AXI valid
                                          high when one comes within 4,096 cycles
OPT random_init 1                         Run from random initial state
========================================  =====================================================

10.3 Log
--------

The testbench writes one event per line, in the formats given in the table
below. Numbers are decimal unless marked hex. In a case with two instances
every line but Z starts with I0 or I1.

==========================================================  =========================================
Line                                                        Event
==========================================================  =========================================
T <cycle> <seq> <range> <level hex>                         Tap beat
M <cycle> <valid> <threshold hex>                           Return, for every tap beat 6 cycles
                                                            later and for every other cycle with
                                                            ``map_valid`` high
G <cycle> <seq> <bin> <mapped> <valid> <acc>                Group probe, for every group seen out of
                                                            reset, accepted or not
V <cycle> <bin> <groups> <read_err>                         Visit probe
W <cycle> <addr hex> <data hex> <pslverr>                   APB write to ``pk_cmap`` in its access
                                                            cycle
D <cycle> <seq> <range> <hit> <level hex> <threshold hex>   Decision port
R <beat0 hex> <beat1 hex> <beat2 hex>                       Record on the report stream
E <cycle> <R|W> <bin> <resp>                                Error response given, at its handshake
Q <cycle> <R|W> <addr hex> <issue> <error>                  Last R beat or B response of a burst, with
                                                            the cycle of its address handshake and 1
                                                            when any response was not OKAY
X <cycle>                                                   ``rst_n`` of ``pk_cmap`` falls, 3 time
                                                            units into the cycle
P <cycle> <time base hex>                                   Trigger pulse seen by ``pk_cfar``, with
                                                            the time base it latches
C <name> <value>                                            Counter read once the memory is idle
Z <addr hex> <data hex>                                     Final memory word, for every word that
                                                            the map wrote
==========================================================  =========================================

The checker replays the events of one cycle in the order X, T of a first
cell, W, V and E. Each X is replayed two cycles after its own cycle, when
the block enters reset. At every fall of ``rst_n`` of ``pk_cmap``, ARVALID,
AWVALID and WVALID must be low from the fall on, and every other output must
hold until the next rising edge. A write error is applied to the count table
at its E line, so write errors are injected on rows whose bin is not visited
again within the memory's latency.

10.4 Cases
----------

The cases are listed in the table below. Unless stated, L = 64, M = 1,
N = 16 in CA mode, RS = 0, AB = 4, K = 1, LEARN = 2, OFFSET = 2.0, one group
per bin, 16 bins per scan, CMAP_MODE 1 and a memory of 4 to 40 cycles with
ready always high.

===========================  ============================================================================
Case                         Stimulus
===========================  ============================================================================
cmap_land_point              Land patches and a point return learned over 6 scans
cmap_moving_targets          As cmap_land_point in CMAP_MODE 2, with three targets moving 3 to 6 cells a
                             scan
cmap_buoy_rs2                RS = 2, points in one range cell of a map cell, targets moving beside them
cmap_sector_scan             Sector scan over bins 1 to 6 with a reversal at each end
cmap_sector_slow             As cmap_sector_scan with a memory of 800 to 3,000 cycles, ready 60%
cmap_staring                 300 groups in one bin (past VISIT_MAX), K = 3
cmap_enable_toggle           ENABLE cleared and set between two groups of one bin, three times
cmap_stagger                 Staggered repetition intervals of 1,300 to 2,100 cycles
cmap_clear_geom              CLEAR mid-scan, then RS changed mid-scan, then BASE changed
cmap_change_m                M changed from 1 to 2 mid-scan, CMAP_MODE 2
cmap_change_l                L changed from 64 to 72 mid-scan
cmap_short_sweeps            M = 2, short sweeps in land bins and a sweep without trigger, CMAP_MODE 2
cmap_oversize                Two groups at L = 1,032 (1,032 map cells) between groups at L = 64
cmap_read_error              Read errors on the third read of bin 3 and on beat 0 of the fourth of bin 9
cmap_read_error_slow         A memory of 1,500 to 3,000 cycles, ready 50%, and read errors on the third
                             read of bin 6, beat 0 of the second of bin 9 and beat 3 of the second of
                             bin 1, each on a row that a visit takes, so that three visits are updated
                             after a read error
cmap_write_error             Write errors on the second write of bin 4 and the third of bin 9
cmap_learn_k7                K = 7, LEARN = 12, CMAP_MODE 2, 20 scans of 4 bins from a cleared map
cmap_mode0                   CMAP_MODE 0 with a moving target
cmap_ab10                    AB = 10, RS = 2, LEARN 1, bins 96 to 141 in steps of 3 and across the wrap
cmap_k0                      K = 0, LEARN 1, a moving target
cmap_wrap                    Scans across azimuth 0 (bins 12 to 15 and 0 to 3)
cmap_step2                   Bin steps of two
cmap_slow_memory             Memory of 1,000 to 4,000 cycles, ready 30%
cmap_reset_burst             ``pk_cmap`` reset after the fifth W beat of a row write mid-scan, and
                             reconfigured from the first cycle after it
cmap_reset_slow              As cmap_reset_burst with a memory of 200 to 900 cycles, ready 50%
cmap_reset_return            As cmap_reset_burst with the reset in a cycle with a valid return
cmap_random_init             As cmap_land_point from random initial state
cmap_two_instances           Two instances on one memory (RS 0 and AB 4, RS 2 and AB 5), the first
                             reset mid-scan while the second runs
cmap_offset_max              As cmap_land_point with OFFSET = 60.0, so that valid returns saturate
cmap_count_max               Bins 2 and 3 visited alternately over 258 scans with LEARN 1, so that
                             the count of both bins saturates at 255
cmap_zero_after_read         RS = 2, AB = 6, LEARN 1 and a memory of exactly 1,400 cycles. After bins
                             0, 4, 10, 15 and 20 learn, a visit jumps to bin 4, a visit of count 0 in
                             bin 7 follows it and ends while the next visit's row is read. The group
                             in bin 10 after them must be accumulated, so the update of bin 7 must
                             start right after that of bin 4
cmap_zero_clear              RS = 2, AB = 6, LEARN 1, every count 0 and a memory of exactly 5,000
                             cycles. The visit in bin 4 ends without a buffer behind two unanswered
                             row writes and a visit waiting for the update, then CLEAR is written.
                             It must be updated after the clear, and the groups after the memory has
                             drained must find every count at 0
cmap_zero_behind_read        RS = 2, AB = 6, LEARN 1. Bins 0, 4, 10, 15 and 20 learn, then a visit
                             jumps to bin 4 with its read held 1,400 cycles, a visit in bin 7 of count
                             0 follows, and visits jump to bins 0, 10 and 15 with a memory of 500
                             cycles. The bin 7 update must start once the bin 4 update is done.
cmap_clear_zero_queue        Visits in bins 1 to 4 of count 0, the write of bin 1 answered 5,000
                             cycles late, then CLEAR. All four are updated after the clear.
cmap_clear_zero_behind_read  A visit in bin 3 waits 3,000 cycles for its read, a visit in bin 9 of
                             count 0 ends behind it, then CLEAR. Bin 3 is dropped and bin 9 updated.
cmap_clear_cut_zero          Writes of bin 1 and the read of the cut group's bin 12 held 4,000
                             cycles, the group cut after 5 beats by a group in bin 5 of count 0,
                             then CLEAR. The bin 5 visit is updated after the clear.
cmap_clear_stale_prefetch    The prefetch of bin 4 held 4,000 cycles, CLEAR, a visit in bin 4 of
                             count 0 while that read is in flight, then a second CLEAR. The bin 4
                             visit is updated after the second clear.
cmap_cut_shared_row          Bin 8 of count 0 written with a late response, a reversal into bin 6
                             read on demand to 8 cycles before a cut after the fifth beat, by a
                             group again in bin 6, and the response of bin 8 3 cycles after the cut.
                             The visit after the cut takes the row from the cut visit's buffer, and
                             its second group must be mapped.
cmap_cut_shared_late         As cmap_cut_shared_row with the cut after the 63rd beat, 94 cycles
                             before the cutting ``tap_first``
cmap_cut_free_buffer         Visits in bins 3, 7, 11 and 14, each cut after the fifth beat of its first
                             group by a group of its own bin while a row buffer is free. The new visit
                             reads its row again on demand, held 3,000 cycles, so its second group
                             must be unmapped and its eighth mapped.
cmap_clear_read_wait         A visit in bin 3 ended while its read is held 3,000 cycles, then CLEAR.
                             The visit is dropped.
cmap_geom_read_wait          As cmap_clear_read_wait with RS changed in place of CLEAR
cmap_pending_reversal        Reads and writes of 3,000 cycles. A visit in bin 5 ends after one group
                             with its read in flight and the antenna turns back into bin 5. The new
                             visit waits for the first update and takes count 2. Again in bin 12
                             with an error on the read, after which the visit takes count 1.
cmap_staring_zero            262 groups into bin 3 from reset at LEARN 1. The 256th group starts a
                             visit in a pending row while the count table reads 0, and the later
                             groups of that visit take count 1.
cmap_toggle_long             ENABLE cleared and set within bin 6 at 1,024 map cells with bursts of
                             20,000 cycles, so the next visit in bin 6 finds its row pending.
cmap_clear_disable           One CTRL write clears ENABLE and sets CLEAR while a count-0 visit is
                             open. The visit is dropped and bin 4 keeps count 0.
cmap_prefetch_error          The visit in bin 9 takes the prefetch of bin 9 in flight, which ends
                             with an error. It is not read again, the visit is never mapped and its
                             update writes count 1.
cmap_zero_geom               Bursts of 20,000 cycles. A count-0 visit in bin 4 ends without a
                             buffer before a change of RS, and again before a CLEAR. It is updated
                             with its own n, and the padding of its last word is written as 0.
===========================  ============================================================================

``cmap_two_instances`` resets the first instance in the cycle after the AW
handshake of a row write, so the interconnect must complete the cut burst to
the shared memory and drop its response.

A group cut by a ``tap_first`` beat is made in the chained testbench by
keeping the rest of the group from ``pk_cmap`` (TCUT), as a reset of
``pk_cfar`` in mid-group does, while the detector runs on. ``pk_cfar`` sends
at least 94 cycles from the last beat it sends of a group to the next
``tap_first`` at L = 64, the shortest sweep, so a successor 40 to 60 cycles
after the cut cannot be made there, and ``cmap_cut_shared_late`` comes
nearest. The bring-up testbench of ``pk_cmap`` alone (``make
test-cmap-top``) carries the directed scene ``cut_same_bin``. A group in
bin 6 is cut by a group in the same bin while a slow row write of bin 8 and
a slow prefetch of bin 4 hold the other buffers, and the successor's second
group is cut in turn about 50 cycles after its first cell. The second group
of each successor must be valid, and the bound checkers must not fire. The
scene ``cut_geom`` cuts a group at M = 4 by one at M = 1 in the same bin with
no buffer free, and every return of the new visit must be invalid, because
the geometry change clears the map before the lookup.

10.5 Cover points
-----------------

The cover points are given in the table below, each with the case that
must reach it. The bound checker ``cmap_grp_chk`` carries them with the
prefix ``c_cmap_``, and ``make coverage-cmap`` counts them from this table.

=====================  =====================  ==============================================
Cover point            Case                   Event
=====================  =====================  ==============================================
prefetch_hit           cmap_land_point        A visit mapped from its first group
on_demand              cmap_enable_toggle     First group of a visit unmapped, later mapped
pending_takeover       cmap_staring           Visit started in a pending row
visit_max              cmap_staring           Visit ended after 255 groups
enable_toggle          cmap_enable_toggle     Visit ended by ENABLE with no group open
clear_drop             cmap_clear_geom        Visit dropped by CLEAR
geometry_drop          cmap_change_m          Visit dropped by a change of M
oversize               cmap_oversize          Oversize group
flagged                cmap_short_sweeps      Flagged group mapped and not accumulated
acc_held               cmap_slow_memory       Group not accumulated, accumulator held
read_error             cmap_read_error_slow   Visit with a read error updated as count 0
write_error            cmap_write_error       Count set to 0 by a write error
count_saturated        cmap_count_max         Update from count 255
reset_mid_burst        cmap_reset_burst       Reset with a write burst outstanding
threshold_saturated    cmap_offset_max        Return of 0xFFFF
map_used               cmap_land_point        Decision with the MAP bit set
zero_behind_read       cmap_zero_behind_read  Visit of count 0 ended while a row read is open
cut_same_bin           cmap_cut_shared_row    Group cut by a group in the same bin
clear_read_open        cmap_clear_read_wait   CLEAR while a row read is open
=====================  =====================  ==============================================

10.6 Formal properties
----------------------

The properties planned for the clutter map's proofs are given in the table
below. Each is also written as concurrent SVA and runs in simulation.

==============================  ==============================================================
Property                        Statement
==============================  ==============================================================
AXI valid held                  Every valid stays high with a stable payload until its
                                handshake
AXI bursts                      INCR, size 3, at most 16 beats, no 4 KiB crossing, WLAST on
                                the last beat only, all strobes set
AXI outstanding                 At most 4 read and 4 write bursts outstanding
AXI reset                       No valid while ``rst_n`` is low, during reset and in the
                                first cycle after it
Read after write                No row read is issued while a write of the same row has no
                                response
Buffer ownership                Each row buffer has exactly one role, and the cell path, the
                                prefetch and the update never use the same buffer
Accumulator ownership           An accumulator is used by one visit at a time and is zero when
                                a visit takes it
Fixed return latency            Every tap beat is answered exactly 6 cycles later, and
                                ``map_valid`` is low in every other cycle
Whole groups                    The return is valid for every cell of a group or for none
==============================  ==============================================================

``make formal-cmap`` runs the clutter map's proofs, which ``make formal``
also runs. The AXI engine ``pk_cmap_axi`` is proved alone at full size
against a memory that returns read beats and write responses only for
bursts it was given, and is otherwise free in its ready, latency and
response. Row commands are on the 2,048-byte pitch with 1 to 256 beats, and
reset may fall in any cycle. The induction carries invariants that tie the
engine's counters, the write data queue and the lengths of the bursts in
flight to the memory's view, and they are proved with the properties.

The cell path ``pk_cmap_cell`` is proved alone for every depth, under the
rules by which the visit unit decides a group: the decisions are loaded
with the group's first beat, one cycle after the tap, and only beats at
that stage are decided. The whole block is checked for a bounded depth with
every RAM read returning a free value, groups of 1 to 3 cells whose azimuth
falls in four bins of the reset geometry, an APB host that writes CTRL
alone and reads any address, and the same memory as above. ``rst_n`` is low
in the first two cycles, and because the synchronizer's stages start free,
the checks wait until the block's own reset has been seen and has ended.
The AXI valids are checked from the first cycle instead, and must be low
while ``rst_n`` is low whatever the state of the engine. The bounded check also
asserts the rules of the cell proof on the visit unit, so the two compose
within its depth. At 24 cycles from the start it reaches the start of an update
(first at cycle 12, after ENABLE is cleared behind a group), but neither a
row read after a row write nor a valid return, which needs four updates of
one bin at the reset LEARN. Read after write order and ownership are
therefore proved only for what fits in that depth, and beyond it they rest
on the bound checkers in simulation.

The proofs, their kind and the times measured on a shared machine are given
in the table below.

=================  =======================  ====================================  ========
Proof              Kind                     Properties                            Time (s)
=================  =======================  ====================================  ========
cmap-axi-held      k-induction, depth 2     Valid held, stable payload            10
cmap-axi-form      k-induction, depth 2     INCR, size 3, AxLEN <= 15, no 4 KiB   6
                                            crossing, strobes
cmap-axi-wlast     k-induction, depth 2     W behind its AW, WLAST on the last    6
                                            beat only
cmap-axi-out       k-induction, depth 2     At most 4 bursts outstanding each     7
                                            way, quiet in the engine's reset
cmap-axi-cover     cover, depth 60          4 bursts outstanding each way, row    2
                                            read and write ending together
cmap-cell          k-induction, depth 8     Return 6 cycles after its beat,       5
                                            valid as its group was decided, 0
                                            when invalid
cmap-top           bounded, depth 24        Read after write, buffer and          300
                                            accumulator ownership, loading
                                            rules, return slot, whole groups,
                                            AXI valids low while ``rst_n`` is
                                            low
cmap-top-cover     cover, depth 24          An update start                       25
=================  =======================  ====================================  ========

The properties are also asserted in simulation by the bound checkers in
``dv/cmap/checkers/``: the AXI rules by ``pk_cmap_axi_chk`` and
``pk_cmap_axi_order_chk``, the order of reads and writes by
``pk_cmap_vis_chk``, ownership by ``pk_cmap_own_chk`` and the return by
``pk_cmap_cell_chk``. No proof shows that an accumulator is zero when a
visit takes it, because the first group of a visit writes its sums without
a read.

10.7 Mutant rows
----------------

The clutter map has rows M80 to M112 of the mutant table, deliberate test
bugs drawn by ``make mutants-draw-cmap`` with the seed ``clutter-map``, by
file group in rough proportion to its logic lines and half in control
logic. Rows M83, M84 and M88 were retired when their lines moved from the
visit unit to ``pk_cmap_slot.v``, and M110 to M112 replace them there with
the seed ``clutter-map-second``. The rows of the AXI engine, the row update
and the register unit are run against their unit tests. Every other row runs
one chained case in the simulator, the first case in order of run time that
kills it, and M111 runs with a cycle limit of 400,000 because its fault keeps
the memory busy after the stimulus. The results of ``scripts/mutants.py run``
on these rows are given in the table below.

=======================  ============  =====  ======  ======  ====================================
Rows                     Unit          Count  Killed  Waived  Case or remark
=======================  ============  =====  ======  ======  ====================================
M92 to M95               AXI engine    4      4       0
M96 to M99               Registers     4      4       0       M98 survived the first run and is
                                                              killed by the BASE check at every AB
M100 to M103             Row update    4      4       0
M80, M82, M89, M90       Visit         4      4       0       cmap_wrap
M87                      Visit         1      1       0       cmap_cut_free_buffer
M85                      Visit         1      1       0       cmap_sector_scan
M86                      Visit         1      1       0       cmap_sector_slow
M81, M91                 Visit         2      0       2       Survive every chained case
M104 to M106             Cell path     3      3       0       cmap_wrap
M107 to M109             Top level     3      3       0       cmap_wrap
M110 to M112             Slots         3      3       0       cmap_wrap
=======================  ============  =====  ======  ======  ====================================

M81 makes the visit unit take a free buffer that still holds a row before a
clean one. The overwritten row could have served a later visit of its bin
without a read, but the interface specification requires a mapped group only
for a row read since the last visit of its bin, so no case can tell the fault
from the design. M91 sets the unused fourth entry of the buffer index space in
the slot reference vector. The loop below it sets the three entries in use,
and no visit, row engine or slot holds index 3, so no reader selects the
entry. That argument is taken from the RTL and has not been proved with a
miter, because the visit unit has no miter harness.

M87 leaves a new visit without its buffer for one cycle after the visit
starts, so the visit looks its bin up again in that cycle. Mostly it takes
the same buffer one cycle late, which delays the prefetch allocation and the
row engine's preference for the visit's own read by that cycle. After a cut
with a free buffer, the cut visit's buffer still carries the bin in that
cycle, and the fault takes it when its index is the higher one. The visit
then maps its second group from the cut visit's row and drops its own
on-demand read, which ``cmap_cut_free_buffer`` detects in bin 14.

10.8 Coverage
-------------

``make coverage-cmap`` runs every chained case of ``make test-cmap`` and the
runs of the three unit tests in Verilator, on coverage builds with every
bound checker of the clutter map, and judges line and branch coverage of
``rtl/cmap/`` against 90% and the cover points of Section 10.5. A run that
fails counts for no coverage, and any failed run fails the target. The
figures measured over its 61 runs in ``make check``, all of which pass, are
given in the table below. No exclusion is listed.

=============  ===============  ==============
Unit           Lines            Branches
=============  ===============  ==============
pk_cmap        21/21    100.0%  22/22   100.0%
pk_cmap_axi    182/182  100.0%  60/60   100.0%
pk_cmap_buf    131/135   97.0%  54/56    96.4%
pk_cmap_cell   141/141  100.0%  48/48   100.0%
pk_cmap_cnt    17/17    100.0%  10/10   100.0%
pk_cmap_csr    141/141  100.0%  24/24   100.0%
pk_cmap_div    40/40    100.0%  14/14   100.0%
pk_cmap_slot   130/130  100.0%  42/42   100.0%
pk_cmap_upd    89/89    100.0%  34/34   100.0%
pk_cmap_vis    205/206   99.5%  69/70    98.6%
Total          1097/1102 99.5%  377/380  99.2%
=============  ===============  ==============

The lines left in the visit and buffer units are reachable. They are a CLEAR
while a group is open and the row engine losing its request while it looks
up a count or waits to issue the read. Every cover point of Section 10.5 is hit by its case. The
cover of a decision that takes the map threshold (c_cmap_map_used) sits in
``cmap_map_cov``, bound beside the detector's threshold unit in the chained
testbench, because the MAP bit is set in the detector.

10.9 Statistics
---------------

``make stats-cmap`` runs the model alone in map-only mode on lognormal
clutter at RS = 0, after convergence, and compares the false-alarm rate with
the closed form of the clutter map interface specification (Section 13).
The standard error is taken over the map cells, which are independent,
because the scans of one map cell share its mean. The results are given in
the table below.

=====  ==  =====  ======  =======  ========  ===========  ==============
K      g   sigma  OFFSET  Cells    Measured  Closed form  Standard error
=====  ==  =====  ======  =======  ========  ===========  ==============
3      2   0.7    2.0     393,216  0.02563   0.02569      0.00024
0      1   0.355  1.5     196,608  0.01930   0.01918      0.00031
7      2   0.7    2.0     98,304   0.02362   0.02394      0.00048
=====  ==  =====  ======  =======  ========  ===========  ==============

Every point falls within three standard errors.

10.10 Rate
----------

``make perf-cmap`` plays steady rotations against a memory of 1,000 cycles
with ready at 50%, learns for two scans and then counts the groups mapped.
Every run must also pass the clutter map checker. Groups at the repetition
interval must all be mapped, and back-to-back groups at L = 64 (597 cycles)
may be left unmapped, which the run reports. Mapped and unmapped count the
groups after learning. The results of a run in Verilator are given in the
table below. The simulator's run has not been made.

=================  =====  ==  ====  ===============  ======  ========
Run                L      RS  Step  Interval (clk)   Mapped  Unmapped
=================  =====  ==  ====  ===============  ======  ========
l64_step1          64     0   1     2,000            32      0
l64_step2          64     0   2     2,000            32      0
l4096_step1        4,096  2   1     40,000           16      0
l4096_step2        4,096  2   2     40,000           16      0
l64_b2b_step1      64     0   1     597              6       26
l64_b2b_step2      64     0   2     597              4       28
=================  =====  ==  ====  ===============  ======  ========
