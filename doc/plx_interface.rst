.. ============================================================================
.. plx_interface.rst : plot extractor ports, records and registers
.. ============================================================================

==================================================
Papakura Plot Extractor Interface Specification
==================================================

1 Overview
==========

The plot extractor (top module ``pk_plx``) turns the record stream of one
``pk_cfar`` into plots, one record per target. A plot gathers the detections
of one target over neighbouring range cells and neighbouring sweeps. Its
record gives the weighted centroid in range and azimuth, the extent, the
peak and the trigger time of the peak sweep. The input port takes the
``m_axis`` stream of ``pk_cfar`` unchanged, and the plot records leave on a
stream of their own. All logic runs on ``clk`` (80 MHz target) with one
asynchronous active-low reset, ``rst_n``.

The top has one parameter, ``PLOT_MAX``, the largest number of open plots.
It is a power of two from 8 to 2,048 and is 256 by default. Sizes and field
positions are kept in ``rtl/include/pk_plx_defs.vh`` and, for software, in
``sw/pk_plx_regs.h``.

Levels, thresholds and weights are Q6.10 as in the Papakura-CFAR Interface
Specification. All arithmetic below is on integers in these units.

2 Ports
=======

The ports are listed in the table below. Every input is sampled on the rising
edge of ``clk`` and every output is driven from a register.

=================  =====  ====  ==============================================
Port               Width  Dir   Description
=================  =====  ====  ==============================================
clk                1      in    Clock
rst_n              1      in    Asynchronous reset, active low
s_axis_tvalid      1      in    Input beat valid
s_axis_tready      1      out   Input beat accepted when both are high
s_axis_tdata       64     in    Record beat (Section 3)
s_axis_tlast       1      in    High on the third beat of every record
psel               1      in    APB4 select
penable            1      in    APB4 enable
pwrite             1      in    APB4 write
paddr              12     in    APB4 byte address
pwdata             32     in    APB4 write data
pstrb              4      in    APB4 write strobes
pprot              3      in    APB4 protection, ignored
prdata             32     out   APB4 read data
pready             1      out   APB4 ready
pslverr            1      out   APB4 error
m_axis_tvalid      1      out   Plot beat valid
m_axis_tready      1      in    Plot beat accepted when both are high
m_axis_tdata       64     out   Plot record beat (Section 5.4)
m_axis_tlast       1      out   High on the fifth beat of every record
irq                1      out   Interrupt, active high
=================  =====  ====  ==============================================

3 Input records and sweeps
==========================

3.1 Records used
----------------

The input records are the detection records (type 1) and summary records
(type 2) of the Papakura-CFAR Interface Specification, Section 5. The fields
that the extractor uses are given in the table below. Every other field is
ignored.

===========  ====  =======  =================================================
Record       Beat  Bits     Field
===========  ====  =======  =================================================
Both         0     63:60    Type
Detection    0     55:44    Range index r
Detection    0     31:16    Cell level X0
Detection    0     15:0     Threshold T
Detection    1     63:0     Trigger time
Both         2     63:48    Group sequence number (the sweep's sequence)
Detection    2     47:32    Azimuth tag
Summary      0     47:32    Sweep flags, of which OVERFLOW (bit 0) and
                            MERGED (bit 6) are used
===========  ====  =======  =================================================

The weight of a detection is w = X0 - T, which lies in 1 .. 65,535 for every
valid detection. A sweep's azimuth tag and trigger time are those of its
first detection record. Later records of the same sweep are not compared
with them.

3.2 Sweeps
----------

Sweeps are delimited by the record stream alone. A sweep is open from its
first record until it ends. A record whose sequence number differs from that
of the open sweep, or any record while no sweep is open, opens a sweep with
that sequence number. A sweep ends in one of three ways:

* at a summary record with its own sequence number,
* at a record with another sequence number, which ends it without a summary
  and then opens the next sweep, or
* without a summary when it has stalled while a flush is due (Section 6.3).

A summary record that opens a sweep also ends it at once, so a sweep with no
detections still ages the open plots. The sweeps elapsed at an opening are
d = (s - s_prev) mod 2^16, where s is the new sequence number and s_prev
that of the previous sweep of the stream. Missing sequence numbers therefore
age the open plots as well. The first sweep after reset has d = 1. The list
of open plots is empty for the first sweep after reset, after a flush and
after ENABLE is set, so d has no effect there.

The sweeps are processed in stream order. A sweep starts when the pass of
the previous sweep and any flush that is due have ended, and it is in
progress from its start until its own pass ends (Section 4.4). Its records
wait in the input FIFO until then. When no sweep is in progress, no flush is
due and the input FIFO is empty, a sweep starts 7 cycles after the first beat
of its opening record is accepted, with the three beats of that record
accepted in consecutive cycles. Whether a sweep is in progress decides
only STATUS.SWEEP, when a flush runs and when the next sweep starts. It has
no effect on where a sweep ends. Each sweep is processed with the
configuration sampled at its start (GAP_R, GAP_AZ, SPLIT_DROP, EXT_R,
EXT_AZ, MIN_CELLS, MIN_SWEEPS and CTRL.ENABLE).

3.3 Incomplete sweeps
---------------------

A sweep is incomplete when any of the following holds:

* it is the first sweep started after reset, or the first that starts with
  ENABLE set while STATUS.ENABLED is clear,
* it ends at its own summary and that summary has OVERFLOW or MERGED set,
* it ends without its own summary.

A sweep arrives without its summary when ``pk_cfar`` merged that summary into
an earlier one because its queue was full, or when ``pk_cfar`` was reset
during the sweep. A sweep also ends without it when its records stop
(Section 6.3). In none of these cases can the extractor tell whether records
of the sweep were lost. Every plot extended or started in an incomplete
sweep carries INCOMPLETE. The flag is known only at the sweep's
end and is applied in the next pass or flush, before the plot can close.

3.4 Input errors
----------------

A record that breaks the format is dropped up to and including the beat with
``s_axis_tlast``, counted once in CNT_INPUT_ERR and raises
IRQ_STATUS.INPUT_ERR. It has no other effect, and it neither starts nor ends
a sweep. The cases are given in the table below.

=============================================  ===================================
Case                                           Beats dropped
=============================================  ===================================
Type other than 1 or 2 on the first beat       Up to the next beat with tlast
tlast on the first or second beat              Up to that beat
No tlast on the third beat                     Up to the next beat with tlast
Detection whose range is not above that of     The record
the previous detection of its sweep
Detection with X0 not above T                  The record
Record with the sequence number of the last    The record
ended sweep
=============================================  ===================================

A reset of the extractor in the middle of a record therefore costs one input
error, because the stream realigns at the next ``s_axis_tlast``. Every
record that passes these checks is counted in CNT_RECORDS, whether ENABLE is
in force or not.

3.5 Input flow
--------------

``s_axis_tready`` is high whenever the input FIFO has room and low while the
block is in reset (Section 8). The FIFO holds every record that ``pk_cfar`` can send while a pass
ends and a flush runs, so with ``pk_cfar`` as the source ``s_axis_tready``
never falls, whatever the data and whatever the plot sink does.

A record waits from the cycle in which its ``s_axis_tlast`` beat is accepted
until the run builder takes it. At most PLX_IN_DEPTH + 4 records wait, with
PLX_IN_DEPTH given in the table below. ``s_axis_tready`` falls in the second
cycle after the ``s_axis_tlast`` beat of the record that brings the waiting
records to that number, so one more beat can be accepted first, and it rises
again once a record has been taken. A source faster than ``pk_cfar`` can
therefore send PLX_IN_DEPTH + 4 records ahead of the extractor without a
stall.

============  ============
PLOT_MAX      PLX_IN_DEPTH
============  ============
8, 16         32
32, 64, 128   64
256           128
512           256
1,024         512
2,048         1,024
============  ============

4 Plot formation
================

4.1 Runs
--------

The run builder takes the detections of one sweep in range order. A
detection joins the current run when all of the following hold, and
otherwise ends it and starts a new run:

1. its range r satisfies r <= r_last + GAP_R + 1, where r_last is the range
   of the run's last detection,
2. no live boundary b (Section 4.3) satisfies r_last <= b < r,
3. the run holds fewer than EXT_R cells.

The rules are tested in order, and the first that fails ends the run. When
rule 2 ends it, the run is cut at b and the cut takes the kind of the
boundary. When several live boundaries lie in r_last .. r - 1, the run is
cut at the lowest and takes its kind. When rule 3 ends it, it is cut at
b = r_last and the cut is new, of kind extent. A run ended by rule 1 carries
no cut at that end, even when a live boundary lies in the gap. The run that ends at a cut and the run that starts after it both
carry the cut's kind at their facing ends. A run keeps its first and
last range, its cell count, the sum of w, the sum of w times r, and its peak,
the highest X0 with its range (the first on a tie).

4.2 Valley split in range
-------------------------

With SPLIT_DROP (D) above 0, a run is also cut at a valley. After the
detection c has passed the tests of Section 4.1 and joined the run, the
following steps are taken in order. The first detection of a run becomes
its peak, with no candidate, and skips them.

1. When a valley candidate v exists, peak - X0(v) >= D and
   X0(c) - X0(v) >= D, the valley is confirmed. The run is cut after v, and
   the cut is new, of kind valley, at b = r(v). The cells up to and including
   v form one run, and the cells after v up to c form the current run, whose
   peak is c.
2. Otherwise, when X0(c) is above the run's peak, c becomes the peak and the
   candidate is cleared.
3. Otherwise, when no candidate exists or X0(c) is below X0(v), c becomes the
   candidate.

The candidate is thus the lowest cell after the peak, the earliest on a tie.
The run builder keeps the run's sums at the candidate, so it never holds
cells. With D = 0 no valley is confirmed. Runs carry the kind of a cut at
each end, so a plot that takes a run cut at a valley carries SPLIT and one
that takes a run cut by extent carries TRUNCATED.

4.3 Cut boundaries
------------------

A cut lies between cells b and b+1. It separates the targets on its two sides
for as long as open plots lie next to it on both sides, so a later run over
both targets is cut there again by rule 2 of Section 4.1 even when its own
valley is too shallow. The list of open plots (Section 4.5) holds each live
boundary with the plot below it, and the pass writes the boundaries in range
order into the boundary queue from which the next sweep's run builder reads
them.

The boundaries of a pass, old and new, are grouped before any of them is
discarded. A group is a maximal set of boundaries with no plot of the new
list between them in stream order. A group is kept when the new list
receives a plot below it and a plot above it, and then only its lowest
boundary, with its kind, stays live. Otherwise every boundary of the group is
discarded. The new list thus holds at most one boundary between two
neighbouring plots. A plot that replaces a neighbour of a boundary, whether
it starts from a run, by an azimuth split, by an extent close or by a merge,
keeps that boundary alive. So does the close of a plot that lay between two
boundaries, while open plots remain below and above them.

4.4 Association
---------------

Each open plot holds the interval [lo, hi] of the runs that last extended it.
A run [a, e] and a plot [lo, hi] touch when a <= hi + GAP_R + 1 and
lo <= e + GAP_R + 1. Touching never crosses a boundary.

The pass merges three ordered sources into one stream: the old list of open
plots, the live boundaries, and the sweep's runs together with their new
cuts. Every item has a key: 2 lo for a plot, 2 a for a run and 2 b + 1 for a
boundary at b. Items are taken in ascending key order, and a run is taken
before a plot with the same key. Components are formed in stream order:

* A boundary ends the current component.
* A run joins the current component when the component holds a plot and
  a <= (largest hi of its plots) + GAP_R + 1.
* A plot joins the current component when the component holds a run and
  lo <= (largest e of its runs) + GAP_R + 1.
* Any other run or plot ends the current component and starts a new one.

A component therefore holds one plot alone, one run alone, or at least one
plot and at least one run, and each joining item touches an earlier item of
the component.

While GAP_R has not been raised since the oldest open plot started, a
component is the whole set of runs and plots that touch, directly or through
each other. Two neighbouring open plots with no live boundary between them
then lie at least GAP_R + 2 cells apart, so a run that touches both has a
lower key than the upper one. After GAP_R is raised, a run can touch two such
plots and still have a higher key than the upper one. It then joins the upper
plot alone, and the lower plot ages. The two merge only in a later sweep in
which a run touches both while the lower plot is still open. This late merge
is the specified behaviour.

A pass ends at most 1.5 D + 3 P + 5 R + 32 cycles after the later of its
sweep's start and the sweep's end at the input, where D is the number of
detections of the sweep, R the number of its runs and P the number of plots
open at its start (at most PLOT_MAX). The sweep's end at the input is the
cycle in which the ``s_axis_tlast`` beat of the record that ends it is
accepted, or for a stalled sweep the stall (Section 6.3). A sweep with no
detections ends its pass within 2 P + 32 cycles. The factor on D is above 1
because the input FIFO is not read in a cycle in which a record of the next
sweep is written.

4.5 Rules within one component
------------------------------

The pass of sweep s runs the following rules. They are listed in the order in
which they take effect, and closes leave in this order too.

1. **Incomplete mark.** A plot arriving with age 0 was extended in the
   previous sweep. It takes INCOMPLETE when that sweep was incomplete.
2. **Age out.** A plot with age + d - 1 > GAP_AZ closes on arrival and takes
   no part in the pass. It neither joins nor ends a component, and its close
   leaves before that of the component being formed. Age counts the sweeps since the plot was last
   extended and saturates at 31.
3. **Extent.** A plot of a component that holds a run closes with TRUNCATED
   when (s - first) mod 2^16 + 1 > EXT_AZ, where first is the sequence number
   of its first sweep. The test is made at the plot's arrival, or for the
   first plot of a component at the arrival of the first run. The closed plot
   still links the component. When any plot of the component closes by this
   rule, the plots that leave the component also take TRUNCATED. These are
   the merged plot of rule 4, whether rule 5 closes it or rule 6 extends it,
   and the plot that the runs start by rule 5 or rule 7.
4. **Merge.** The remaining plots of the component merge into one in stream
   order. Counts and sums add, ranges and azimuths combine as in Section 5.3,
   and the higher peak is kept, the one met first on a tie. The merged plot
   keeps the id and the azimuth split state of the plot whose peak it keeps.
   It carries MERGED when two or more plots merged. The earliest first sweep,
   the largest (s - first) mod 2^16, gives the first sweep and azimuth, and
   the plot with the least age gives the last sweep and azimuth.
5. **Azimuth split.** With the sweep peak q, the highest X0 of the
   component's runs, the test of Section 4.6 is applied to the merged plot.
   When it confirms a split, the merged plot closes with SPLIT at the end of
   the component, and the runs start a new plot with SPLIT.
6. **Extension.** Otherwise the runs extend the merged plot, which gets age 0,
   interval [smallest a, largest e] of the runs, and this sweep as its last.
   A run peak that is above the plot's peak replaces it.
7. **New plot.** When no plot remains, the runs start a new plot with
   interval [smallest a, largest e], first and last sweep s, age 0, and
   their peak, the first met on a tie. It needs room (Section 4.7).
8. **Ageing.** A plot alone gets age = age + d and closes when this exceeds
   GAP_AZ. Otherwise it is written back unchanged.

A plot's flags are the OR of the flags of the plots merged into it and of the
cut kinds of its runs, with SPLIT, TRUNCATED and INCOMPLETE added as stated
above.

Note that a plot closed by azimuth split keeps its sweeps from the valley up
to the sweep before the rise, which biases both of its centroids toward the
second target. This is the specified behaviour.

4.6 Azimuth split
-----------------

With SPLIT_DROP (D) above 0, each plot keeps a valley flag and a valley level
V. With the sweep peak q of an extending sweep and the plot's peak level P,
the following steps are taken in order:

1. When the valley flag is set and q - V >= D, the split is confirmed.
2. Otherwise, when q > P, the valley flag is cleared (the peak is replaced by
   rule 6).
3. Otherwise, when the valley flag is set, V = min(V, q).
4. Otherwise, when P - q >= D, the valley flag is set and V = q.

A new plot starts with the valley flag clear. With D = 0 no split occurs and
the valley flag and level are not updated.

4.7 Capacity
------------

At most PLOT_MAX plots are open. A component that needs a new plot (rule 7)
while PLOT_MAX are open loses its runs, adds one to CNT_PLOT_FULL and raises
IRQ_STATUS.PLOT_FULL. Plots that close in the pass before the component's end
free their room first, so rules 3 and 5 never lose runs. A merge (rule 4)
frees the room of all its plots but one in the same way, so a component that
ends after it in the same pass can start a plot there. Room freed by a close
or a merge later in the stream comes too late for an earlier component.
Closed plots waiting for the report path do not count.

5 Close and report
==================

5.1 Order and the close queue
-----------------------------

Plots leave in the order in which they close. Within one pass this is stream
order, each close taking place at the step of Section 4.5 that causes it. A
flush closes the open plots in list order, which is range order.

Closed plots wait in a close queue of PLOT_MAX entries. The report path holds
at most two plots more, one whose record is being computed and one whose
beats are being sent. A queue entry stays in use until the report path has
taken the plot's sums and the plot's storage has been released to the pass.
The report path takes the plot at the head of the queue only while it holds
fewer than two plots, and this applies to a plot that it will reject as
well. A rejected plot therefore keeps its entry while a stalled sink holds
two plots, and a later close can be dropped for want of that entry.
A plot that closes while the queue is full is dropped, counted in
CNT_DROPPED and raises IRQ_STATUS.DROPPED. Nothing in the pass waits for the
sink.

The report path takes a plot at the earliest in the fourth cycle after its
close, 8 cycles after its previous take and, while it holds two plots, in
cycle 2 after the ``m_axis_tlast`` beat that ends one of them. The entry is
freed at the end of the cycle after the take at the earliest. Both can come
later in cycles in which the pass reads or writes the plot storage or
returns ids, so outside the arrangements of Section 7.2 a close into a full
queue after that earliest free may either be dropped or take the freed
entry.

5.2 Qualification
-----------------

A closed plot is reported when its cell count is at least MIN_CELLS and it
spans at least MIN_SWEEPS sweeps. Otherwise it is discarded and counted in
CNT_REJECTED. Qualification is applied as the report path takes the plot
from the close queue, so a plot dropped at a full queue is counted in
CNT_DROPPED alone, whether or not it would have qualified. The values used are
those sampled at the start of the sweep in whose pass the plot closed. For a
plot closed by a flush they are those of the last sweep that started before
the flush.

5.3 Sums and centroids
----------------------

A plot keeps the sums given in the table below, over every cell it holds.
None of them can overflow, because a plot spans at most 255 sweeps of at
most 4,096 cells.

================  =====  ========  =========================================
Sum               Width  Sign      Definition
================  =====  ========  =========================================
N                 20     unsigned  Cell count
SW                36     unsigned  Sum of w
SWR               48     unsigned  Sum of w r, r absolute
SWA               52     signed    Sum of w da
================  =====  ========  =========================================

The azimuth offset of a sweep is da = sd(az - az_first), where az_first is
the plot's first azimuth and sd(x) is x modulo 2^16 read as a signed 16-bit
value. A sector scan that reverses and a plot that crosses azimuth 0 need no
special case. A sweep that extends a plot adds SW_s sd(az_s - az_first) to
SWA, where SW_s is the sum of w of the component's runs. When a merge
replaces the first azimuth of the accumulated plot by an earlier one, the
accumulated SWA first gains SW sd(az_old - az_new), and each member's own
SWA gains its SW sd(az_member - az_new) in the same way before it is added. The members are
accumulated in stream order, so the result is defined even where these
offsets wrap.

The centroids are rounded to nearest with halves away from zero, in the
integer form given below, with floor division on non-negative operands.

* Range centroid, 12.4: RC = floor((32 SWR + SW) / (2 SW)).
* Azimuth offset, signed: AO = sign(SWA) floor((32 abs(SWA) + SW) / (2 SW)).
* Azimuth centroid, 16.4: AC = (16 az_first + AO) mod 2^20.

5.4 Plot record
---------------

A plot record has five 64-bit beats, the fifth with ``m_axis_tlast``. Its
fields are given in the table below. Unlisted bits are zero.

=====  =======  =============================================================
Beat   Bits     Field
=====  =======  =============================================================
0      63:60    Type, 3
0      59:52    Flags: MERGED (52), SPLIT (53), TRUNCATED (54), INCOMPLETE
                (55), FLUSHED (56)
0      51:36    Plot sequence number, counting records sent since reset,
                wrapping
0      35:20    Plots lost before this one, saturating at 65,535
0      19:0     Cell count N
1      63:48    Range centroid RC
1      47:28    Azimuth centroid AC
1      27:16    Smallest range of the plot
1      11:0     Largest range of the plot
2      63:48    First azimuth (of the first sweep)
2      47:32    Last azimuth (of the last extending sweep)
2      31:16    Peak level
2      11:0     Peak range
3      63:48    Peak azimuth (of the peak's sweep)
3      47:40    Sweeps spanned, (last - first) mod 2^16 + 1
3      35:0     SW, saturating at 2^36 - 1
4      63:0     Trigger time of the peak's sweep
=====  =======  =============================================================

The plots lost before a record are those dropped at a full close queue after
the previous reported plot closed and before this one closed. A rejected
plot does not end that interval, so the drops counted before it are carried,
saturating at 65,535, to the next reported plot. FLUSHED marks a plot closed
by a flush.

5.5 Output stream
-----------------

``m_axis_tvalid`` stays high from the first beat of a record to its fifth and
the beats do not change while ``m_axis_tready`` is low. Records are never
split. The report path takes at most one plot every 8 cycles from the close
queue, while a sink that accepts every beat would take one every 5. The
budget is set by the sweeps instead. Every plot starts from a run, and a
sweep of L cells holds at most L runs and lasts 8 L + 85 cycles at
``pk_cfar``, so over any stretch of sweeps no more plots close than the
report path can take, apart from the plots already open at its start. With a
sink that accepts every beat, the close queue therefore only absorbs bursts,
such as a flush or the age-out of many plots in one pass.

6 Registers
===========

6.1 Access
----------

The APB4 port has no wait states. If ``rst_n`` rises in cycle r, ``pready``
is high from cycle r + 2 (Section 8), and it is low while the block is in
reset. ``pslverr`` is
raised, the access has no effect and a read returns 0 for an unmapped
address, an address with ``paddr[1:0]`` other than 0, a write to a read-only
register, a write with ``pstrb`` other than 4'hF and a configuration write
whose value is out of range. A write takes effect at the end of its access
cycle. A read samples its register in its setup cycle.

6.2 Map
-------

The registers are listed in the table below. Types are RW (read-write), RO
(read-only) and W1C (write 1 to clear). Unlisted addresses are unmapped.

======  ===============  =====  ==========  ===================================
Offset  Name             Type   Reset       Description
======  ===============  =====  ==========  ===================================
0x000   ID               RO     0x504B5058  Block identifier
0x004   CTRL             RW     0           [0] ENABLE, [1] FLUSH
0x008   STATUS           RO     0           State (6.4)
0x00C   PARAM            RO     PLOT_MAX    [12:0] PLOT_MAX
0x010   GAP_R            RW     1           Missing cells bridged in range
0x014   GAP_AZ           RW     2           Missed sweeps before a close
0x018   SPLIT_DROP       RW     0x0800      Split depth, Q6.10, 0 for none
0x01C   EXT_R            RW     64          Cells per run
0x020   EXT_AZ           RW     64          Sweeps per plot
0x024   MIN_CELLS        RW     1           Cells to report a plot
0x028   MIN_SWEEPS       RW     1           Sweeps to report a plot
0x060   IRQ_STATUS       W1C    0           Interrupt sources (6.5)
0x064   IRQ_ENABLE       RW     0           Enables, as IRQ_STATUS
0x080   CNT_RECORDS      RO     0           Input records accepted
0x084   CNT_SWEEPS       RO     0           Sweeps ended
0x088   CNT_REPORTED     RO     0           Plot records sent
0x08C   CNT_REJECTED     RO     0           Plots failing qualification
0x090   CNT_DROPPED      RO     0           Plots dropped at the close queue
0x094   CNT_PLOT_FULL    RO     0           Plots not started, PLOT_MAX open
0x098   CNT_INPUT_ERR    RO     0           Input records dropped as errors
======  ===============  =====  ==========  ===================================

The legal values of the configuration registers are given in the table
below. The whole 32-bit value is checked, so a write with a bit set above the
field is refused. The reset values form a legal configuration with ENABLE
clear.

============  ==============
Register      Legal values
============  ==============
GAP_R         0 .. 3
GAP_AZ        0 .. 15
SPLIT_DROP    0 .. 65,535
EXT_R         1 .. 255
EXT_AZ        1 .. 255
MIN_CELLS     1 .. 255
MIN_SWEEPS    1 .. 16
============  ==============

Counters are 32 bits, wrap, and are cleared only by reset. CNT_SWEEPS counts
every sweep that ends, whether ENABLE is in force or not. Unused bits of CTRL,
IRQ_STATUS and IRQ_ENABLE read as 0 and are ignored on write.

6.3 CTRL, ENABLE and FLUSH
--------------------------

ENABLE is sampled at each sweep start. A sweep that starts with ENABLE clear
is consumed and counted without forming plots. A flush is due when FLUSH is
pending, or when ENABLE is clear and STATUS.ENABLED is set. It runs while no
sweep is in progress, before the next one starts, so a sweep that has started
completes its pass before the flush.

An open sweep has stalled when the input FIFO holds none of its records and
no beat has been accepted on ``s_axis`` for 65,536 cycles. When a flush is
due and the open sweep has stalled, the sweep ends at once without its
summary, so it is incomplete. Its pass runs and the flush follows. A later
record with its sequence number is an input error (Section 3.4). A sweep of
``pk_cfar`` lasts at most 32,845 cycles, so a sweep whose records are still
coming never stalls. The rule ends a sweep whose source has stopped, for
example after a reset of ``pk_cfar`` alone, which would otherwise hold the
flush and the open plots for good.

A flush closes every open plot with FLUSHED in list order, one plot per
cycle from its first cycle, empties the list and the boundary queue, and
ends in the cycle after its last close, so it takes at most PLOT_MAX cycles.
It applies rule 1 of Section 4.5 to each plot first, and its closes are
qualified and queued like any others. When it ends, FLUSH reads 0 again and
IRQ_STATUS.FLUSH_DONE is set. STATUS.ENABLED is set when a sweep starts with
ENABLE set and cleared when a flush ends with ENABLE clear.
Writing 1 to FLUSH requests a flush. It reads 1 until the flush ends, and a
further request while it is pending has no effect. A request written in the
cycle in which a flush ends is a new one (Section 7). A flush with no open
plots still completes and sets FLUSH_DONE.

6.4 STATUS
----------

The STATUS fields are given in the table below.

===========  =====  ========================================================
Field        Bits   Meaning
===========  =====  ========================================================
ENABLED      0      Plots are being formed (ENABLE in force)
FLUSHING     1      A flush is requested or running
SWEEP        2      A sweep is in progress
DISCARD      3      An erroneous record is being dropped up to its tlast
OPEN         28:16  Open plots
===========  =====  ========================================================

6.5 Interrupt
-------------

IRQ_STATUS bits are set by the events listed below and cleared by writing 1.
``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

===  ===========  ==================================================
Bit  Name         Event
===  ===========  ==================================================
0    PLOT         The last beat of a plot record was accepted
1    PLOT_FULL    A plot was not started because PLOT_MAX were open
2    DROPPED      A plot was dropped at a full close queue
3    INPUT_ERR    An input record was dropped as an error
4    FLUSH_DONE   A flush ended
===  ===========  ==================================================

7 Concurrent requests
=====================

7.1 Outcomes
------------

Wherever two requests meet on one register or resource, the outcome is given
in the table below. For a read the cycle is its setup cycle, and for a write
its access cycle.

===============================================  ============================================
Requests in one cycle                            Outcome
===============================================  ============================================
Configuration write and a sweep start            The sweep uses the value before the write
ENABLE write and a sweep start                   The sweep sees the old ENABLE
FLUSH write and a sweep start                    The sweep starts, and the flush runs after
                                                 its pass
FLUSH write and the end of a pass                The flush runs before the next sweep starts
FLUSH write and the end of a flush               The write is a new request. FLUSH stays 1,
                                                 and a second flush runs before the next
                                                 sweep starts and sets FLUSH_DONE again
A beat accepted and the stall of the open        The sweep does not stall, and the count of
sweep                                            idle cycles starts again
A waiting flush and a waiting sweep start        The flush runs first
FLUSH while ENABLE is clear                      The flush runs and sets FLUSH_DONE, with no
                                                 plots to close once the list is empty
ENABLE cleared and set again before the pass     Only the value at the end of the pass
ends                                             counts, so no flush runs
Counter read and its increment                   The read returns the value before the
                                                 increment
IRQ_STATUS clear and a new event on that bit     The bit stays set
A close and the report path freeing a queue      The close sees the queue before the entry
entry                                            is freed, so it is dropped if the queue
                                                 was full
A drop and the next queued close                 The drop is counted in that plot's lost
                                                 count
===============================================  ============================================

At most one plot closes per cycle, so closes are never ordered by anything
but the pass.

7.2 Event cycles
----------------

The cycles below place each event of Section 7.1 relative to the ports.
Cycle 0 is the cycle in which the named beat is accepted or the named APB
write has its access cycle, and cycle n is the n-th cycle after it. A counter
changes at the end of its increment cycle, so a read whose setup cycle is the
increment cycle returns the old value and a read one cycle later returns the
new value. An IRQ_STATUS bit is set at the end of the same cycle as its
counter increments, and FLUSH_DONE at the end of the cycle in which the flush
ends.

The increment cycles of the counters are given in the table below.

=============  ================================================================
Counter        Increment cycle
=============  ================================================================
CNT_RECORDS    Cycle 2 after the ``s_axis_tlast`` beat of the record
CNT_INPUT_ERR  Cycle 2 after the beat at which the error is found. This is the
               first beat for an unknown type, the beat with ``s_axis_tlast``
               for a record that ends early, the third beat for a missing
               ``s_axis_tlast``, and the ``s_axis_tlast`` beat in the other
               cases of Section 3.4.
CNT_SWEEPS     Cycle 2 after the ``s_axis_tlast`` beat of the record that ends
               the sweep. A summary that ends two sweeps adds one in cycle 2
               and one in cycle 3. A stalled sweep (Section 6.3) ends in cycle
               65,537 after the last accepted beat, or in the first later cycle
               in which a flush is due, and the count increments in the cycle
               after it ends.
CNT_REPORTED   The cycle in which the ``m_axis_tlast`` beat is accepted
CNT_DROPPED    The cycle of the close
CNT_REJECTED   Cycle 1 after the report path takes the plot from the queue
CNT_PLOT_FULL  Cycle 17 after the summary's ``s_axis_tlast`` beat, for the
               arrangement given below
=============  ================================================================

A flush that is requested while no sweep is in progress and no flush runs
starts in cycle 2 after the access cycle of the FLUSH write. It closes the
open plots in list order in cycles 2 to P + 1, where P is the number of open
plots, and it ends in cycle P + 2, or in cycle 3 when no plot is open. FLUSH
therefore reads 0 and FLUSH_DONE reads 1 from a read whose setup cycle is one
cycle later.

The report path takes a closed plot from the queue in the fourth cycle after
its close when the queue held no earlier plot, no close follows in the next
cycle, the report path holds no plot and its previous take was at least 8
cycles earlier. A flush of one open plot into an idle report path thus takes
that plot in cycle 6 after the FLUSH write, and a rejected plot adds to
CNT_REJECTED in cycle 7.

When the report path holds two plots and the close queue is full, the entry
at the head of the queue is freed by the end of a record. With the
``m_axis_tlast`` beat accepted in cycle 0, the report path reads the head
plot's storage in cycle 1 and takes it in cycle 2. This holds when its
previous take was at least 8 cycles before cycle 2, unless the pass reads or
writes the plot storage in cycle 1, which a flush never does. The entry is
freed at the end of the first cycle from cycle 3 on that begins with at most
five ids in the pool of the free-id FIFO, because only then does the pool
take the plot's id back. Every close up to that cycle finds the queue full
and is dropped, a close in the next cycle takes the freed entry, and later
closes are dropped until the next free.

The pool holds the ids that the pass allocates next. A plot start takes one
id from it. A merge and a dropped close each put their id into it at the end
of their own cycle, and the report path puts its id in at the end of the
cycle of the free. A pool of fewer than four ids is refilled to four while
free ids remain outside it, and in a cycle that begins with six or more ids
in the pool and starts no plot, one id leaves the pool for the rest of the
FIFO. A free id is one of the 2 PLOT_MAX ids that belongs to no open plot
and no close queue entry.

With at least four ids free, a plot start that finds at most five ids in the
pool leaves four there until the next merge, drop or id return. A flush that
starts with four ids in the pool and closes plots in both cycle 1 and cycle
2 brings the pool to six ids, and every further drop keeps it there. All its
closes are then dropped, and the entry is freed at the end of cycle L + 2,
where L is the cycle of its last close. Any other flush that starts with
four ids in the pool leaves the free at the end of cycle 3, so a close in
cycle 3 is dropped and a close in cycle 4 takes the freed entry. A flush of
four plots that closes in cycles 2 to 5 thus queues its third plot alone,
with a lost count of 2.

CNT_PLOT_FULL is placed with the following arrangement. PLOT_MAX plots are
open, no sweep is in progress, no flush is due and the input FIFO is empty.
A sweep then opens with one detection record whose range lies more than
GAP_R + 1 cells below every open plot, followed by its summary, the six beats
accepted in consecutive cycles. The run of that detection needs a new plot,
and CNT_PLOT_FULL increments in cycle 17 after the summary's
``s_axis_tlast`` beat.

A sweep that opens while no sweep is in progress, no flush is due and the
input FIFO is empty starts in cycle 7 after the first beat of its opening
record (Section 3.2). A FLUSH write whose access cycle is cycle 7 or later
leaves that sweep to start first, and the flush runs after its pass. A FLUSH
write whose access cycle is cycle 6 or earlier makes the flush due before the
start, so the flush runs first and the sweep starts once it has ended. The
sweep samples the configuration and ENABLE in cycle 7, so it takes the old
value of a write whose access cycle is cycle 7 and the new value of one in
cycle 6 or earlier. Note that clearing ENABLE while STATUS.ENABLED is set
makes a flush due, as a FLUSH write does.

8 Reset
=======

``rst_n`` is sampled on every rising edge of ``clk`` by a two-stage reset
synchronizer, and the block is in reset in cycle c + 2 exactly when
``rst_n`` is low in cycle c. Here ``rst_n`` falls in cycle f when the edge
that ends cycle f is the first to sample it low, and rises in cycle r when
the edge that ends cycle r is the first to sample it high. A change close
to an edge is resolved by the synchronizer into one of the two cycles
beside that edge. The block therefore enters and leaves reset only just
after a rising edge, and no output changes when ``rst_n`` falls or rises.

If ``rst_n`` falls in cycle f, the block runs normally through cycle f + 1.
Every beat and APB access sampled at the edges that end cycles f and f + 1
is taken as usual, and the block is in reset from cycle f + 2. ``rst_n``
must therefore stay low for at least two rising edges of a running clock,
and a block whose clock is stopped does not enter reset.

Reset clears every control state, the lists, the boundary queue, the close
queue, the free-id FIFO, the input FIFO, counters and the lost count, and
loads the reset values of Section 6. RAM contents are not cleared and are
never read before they are written. While the block is in reset,
``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq`` are low. If
``rst_n`` rises in cycle r, the block leaves reset in cycle r + 2.
``s_axis_tready`` and ``pready`` rise together in cycle r + 2, and an input
beat or an APB access is accepted from that cycle.

A reset of the extractor alone discards every open and closed plot and every
record in flight without a record or a count, and leaves ``pk_cfar``
running. ``pk_cfar`` sees ``s_axis_tready`` low from cycle f + 2 and reports
what it loses as its own overflow. The first sweep seen after reset is
incomplete, and an input record cut by the reset costs one input error.

A plot record cut by the reset ends without ``m_axis_tlast``. The sink
realigns at the next ``m_axis_tlast``, so it receives the beats of the cut
record and those of the first record sent after the reset as one record of
six to nine beats. A sink that checks the length discards them together,
which loses that first record as well.

9 Worked examples
=================

In both examples every sweep ends at its own summary with no flag set, and
ENABLE was set before an empty sweep that precedes the first sweep shown, so
no plot carries INCOMPLETE.

9.1 Valley split and a sticky cut
---------------------------------

GAP_R is 0, SPLIT_DROP is 2.0 (0x0800), EXT_R is 64, GAP_AZ is 2 and every
threshold is 4.0. Sweep 10 (azimuth 0x0100) and sweep 11 (azimuth 0x0102)
hold the detections given in the table below, as levels.

=======  =====  =====  =====  =====  =====  =====  =====
Sweep    100    101    102    103    104    105    106
=======  =====  =====  =====  =====  =====  =====  =====
10       6.0    9.0    7.5    6.5    7.0    9.5    6.0
11       7.0    8.5    8.0    7.75   7.625  8.625  7.0
=======  =====  =====  =====  =====  =====  =====  =====

In sweep 10 the peak is cell 101 (9.0). Cell 103 (6.5) becomes the candidate
and is 2.5 below the peak, and cell 105 (9.5) rises 3.0 above it, so the run
is cut at b = 103. The runs 100 .. 103 and 104 .. 106 start plots A and B,
both with SPLIT, and the boundary at 103 is kept. In sweep 11 the lowest cell
after the peak (104, 7.625) lies only 0.875 below it, so no valley is
confirmed, but the live boundary cuts the run at 103 again and each run
extends its own plot. Sweeps 12, 13 and 14 hold only summaries, so both
plots close in sweep 14, A first. Their records hold the values given in the
table below.

==========  =======  =======  ==========  ==================  ======
Plot        Cells    SW       RC          AC                  Flags
==========  =======  =======  ==========  ==================  ======
A           8        0x7100   0x658       0x01011             SPLIT
B           6        0x5700   0x68F       0x01011             SPLIT
==========  =======  =======  ==========  ==================  ======

Both span 2 sweeps. The peaks are 9.0 at 101 in sweep 10 for A and 9.5 at
105 in sweep 10 for B.

9.2 Merge
---------

GAP_R is 1, SPLIT_DROP is 2.0, GAP_AZ is 2 and every threshold is 4.0.
Sweep 20 (azimuth 0x0200) holds cells 200 and 201 at 8.0 and cells 204 (9.0)
and 205 (8.0). Two cells are missing between 201 and 204, so the runs
200 .. 201 and 204 .. 205 start plots C and D. Sweep 21 (azimuth 0x0202)
holds cells 200 .. 205 at 8.0, 8.5, 8.0, 8.0, 9.0 and 8.0, one run with no
confirmed valley. The run is taken first (key 400), C joins it and D joins
because 204 <= 205 + 2. C and D merge with MERGED. The peak 9.0 of D in
sweep 20 is above that of C (8.0 at 200) and equal to the run's, so the
earlier peak at 204 in sweep 20 is kept. The plot closes in sweep 24 with 10
cells, SW 0xAA00, RC 0xCA9, AC 0x02013 and 2 sweeps.
