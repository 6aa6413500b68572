.. ============================================================================
.. interface.rst : ports, protocols and registers
.. ============================================================================

=====================================
Papakura-CFAR Interface Specification
=====================================

1 Overview
==========

Papakura-CFAR (top module ``pk_cfar``) detects targets in one radar channel.
It integrates M sweeps of pulse-compressed I/Q into a sweep buffer, converts
every integrated cell to a log2 level and gives one decision per range cell
at a fixed latency, in range order. Detections and a summary of every sweep
leave as records on a report stream. All logic runs on one clock, ``clk``,
with a target of 80 MHz, and one asynchronous active-low reset, ``rst_n``.
The arithmetic behind every decision is defined in the detector arithmetic
document.

The top has two parameters. ``WIN_MAX`` is the largest window N_max (48) and
``BUF_DEPTH`` is the sweep buffer depth L_max (4,096). K_max is N_max/2 and
L_min is 2(4 + K_max) + 1 rounded up to a multiple of 8, which gives 64 at the
default sizes.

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
s_axis_tdata       48     in    Header or sample beat (Section 3)
s_axis_tuser       1      in    High on a header beat
s_axis_tlast       1      in    High on the last sample beat of a sweep
trig               1      in    Sweep trigger, one cycle per pulse
timebase           64     in    Free-running time base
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
dec_valid          1      out   Decision valid, one cycle per cell
dec_hit            1      out   Cell level above threshold
dec_range          12     out   Range index r
dec_level          16     out   Cell level X0, Q6.10
dec_threshold      16     out   Threshold T, Q6.10
dec_depth          6      out   Reported depth
dec_first          1      out   First cell of the sweep
dec_last           1      out   Last cell of the sweep
dec_seq            16     out   Group sequence number
tap_valid          1      out   Clutter map tap beat, one cycle per cell
tap_range          12     out   Range index r of the tapped cell
tap_level          16     out   Level X0 of the tapped cell, Q6.10
tap_first          1      out   First cell of the group (r = 0)
tap_last           1      out   Last cell of the group (r = L-1)
tap_len            13     out   Sweep length L of the group
tap_m              5      out   Integration count M of the group
tap_azim           16     out   Azimuth tag of the group
tap_seq            16     out   Group sequence number
tap_short          1      out   SHORT flag of the group
tap_lost           1      out   NO_TRIG or OVERRUN flag of the group
map_valid          1      in    Map threshold of the tapped cell is valid
map_threshold      16     in    Map threshold, Q6.10
m_axis_tvalid      1      out   Report beat valid
m_axis_tready      1      in    Report beat accepted when both are high
m_axis_tdata       64     out   Report beat (Section 6)
m_axis_tlast       1      out   High on the third beat of every record
irq                1      out   Interrupt, active high
=================  =====  ====  ==============================================

3 Sample input
==============

3.1 Beats
---------

A sweep arrives as one header beat followed by L sample beats. The beat
formats are given in the table below. Bits not listed are ignored.

=========  ===========  ====================================================
Beat       tuser        tdata
=========  ===========  ====================================================
Header     1            [15:0] azimuth tag. tlast is ignored.
Sample     0            [17:0] I and [41:24] Q, both two's complement.
                        tlast marks the last sample of the sweep.
=========  ===========  ====================================================

``s_axis_tready`` is high in every other cycle after reset, on a fixed phase,
and low while the block is in reset (Section 9). A source at 40 MS/s that holds ``s_axis_tvalid`` for at
most one extra cycle therefore loses nothing.

3.2 Trigger and time base
-------------------------

A ``trig`` pulse latches ``timebase``. A header takes the most recently
latched time. When ``trig`` is high in the cycle in which a header is
accepted, that trigger belongs to the header, which takes the value of
``timebase`` in that cycle. A header is flagged NO_TRIG when no trigger has
arrived since the previous header (or since reset), and then takes the time
of the last trigger, or 0 after reset.

3.3 Integration groups
----------------------

M consecutive sweeps form an integration group. The first header accepted
while no group is open starts a group when CTRL.ENABLE is set. At that
header the group samples the sweep length L (SWEEP_LEN), the integration
count M (ACT_INTEG, Section 7.5) and the commit tag, claims a free bank, and
takes the trigger time and azimuth of that header. Sample i of every sweep
of the group (i = 0 .. L-1) is cell i. The first sweep writes each cell's
power, later sweeps add to it, and the sum saturates at 2^36 - 1. A cell that
no sweep of the group wrote reads as power 0.

A sweep ends at its L-th sample, at a sample with ``tlast``, or at the next
header, whichever comes first. When the M-th sweep of a group ends, the
group is complete and is queued for the detector with its descriptor. Groups
are numbered in completion order from 0 after reset (the group sequence
number, 16 bits, wrapping).

3.4 Input errors
----------------

Every error case has the outcome given in the table below. Flags are ORed
into the group's flags and appear in its summary (Section 6.3). A beat that
is dropped is still accepted on the stream.

=============================================  ===========================================================
Case                                           Outcome
=============================================  ===========================================================
Sample beat with no open sweep                 Dropped, CNT_PROTO + 1
Header with no trigger since the last header   Accepted, NO_TRIG flag, CNT_PROTO + 1
Header while a sweep is open                   The open sweep ends short, SHORT flag, CNT_LENGTH + 1.
                                               The header starts the next sweep.
Sample with ``tlast`` before the L-th sample   The sweep ends short, SHORT flag, CNT_LENGTH + 1
L-th sample without ``tlast``                  The sweep ends. Further samples up to and including the
                                               next ``tlast`` or header are dropped, and if there is at
                                               least one, LONG flag and CNT_LENGTH + 1, counted when the
                                               run ends. When the sweep was the last of its group, the
                                               group is already queued, and LONG passes to the next group
                                               that starts.
First header of a group finds no free bank     Overrun. The whole sweep is dropped, CNT_OVERRUN + 1, and
                                               the next group that starts carries the OVERRUN flag. A
                                               missing trigger on that header still counts in
                                               CNT_PROTO.
CTRL.ENABLE clear at the first header          The sweep is dropped without counting
CTRL.ENABLE cleared while a group is open      The group is discarded and its bank freed. The rest of
                                               an open sweep is dropped without counting. The next
                                               header with ENABLE set starts a new group.
Integrated power clipped at 2^36 - 1           SATURATED flag
=============================================  ===========================================================

A dropped sweep (overrun or disabled) ends like any other sweep, at its L-th
sample, at a sample with ``tlast`` or at the next header, and a sample after
that end has no open sweep. A dropped sweep counts no length error. While
ENABLE is clear every beat is accepted and dropped without counting,
including the end of a run of samples past L. A dropped sweep (overrun or
disabled) still consumes a trigger. A discarded group takes its flags with
it, OVERRUN and a passed-on LONG included, while a commit tag passes to the
next group that starts.

The block acts on a cleared ENABLE in the cycle after the write's access
cycle, so an open group is discarded then, and a read set up in that cycle
still shows the group in STATUS. A completed group is queued for the
detector, and counted in CNT_GROUPS, 5 cycles after the beat that completes
it. A group starts in the cycle its
first header is accepted.

4 Detection
===========

4.1 Sweep schedule
------------------

The detector starts a sweep when a group is ready and the last decision of
the previous sweep has appeared, so a group that is ready by then starts its
sweep in the cycle after that decision. It frees the group's bank after its
last read of the sweep buffer, in the slot of cell L-1, so a new group can
claim the bank before the last decision appears. It then gives the decisions
of cells 0 to L-1 of the group in range order, exactly 8 cycles apart.
Completed groups are detected in order. The sweep length may differ from
group to group.

Every decision appears a fixed number of cycles after its cell leaves the
sweep buffer, in every mode, configuration and censoring depth. The figures
are stated in the README together with the sweep duration, which is the time
from the start of the sweep to its last decision.

4.2 Modes
---------

DET_CFG selects the mode, window and constants. The modes are listed below.

=====  =======  =============================================================
Code   Mode     Threshold
=====  =======  =============================================================
0      CA       Mean of the window in use plus an offset
1      GO       Greater of the two subwindow means plus an offset
2      SO       Smaller of the two subwindow means plus an offset
3      OS       Ranked sample X(kos) plus an offset
4      ACOSD    Automatic censoring by order statistic
5      ACCAD    Automatic censoring by cell averaging, location-scale form
6      EXC      Adaptive excision greater-of
=====  =======  =============================================================

Every formula, rounding and saturation is given in the detector arithmetic
document. Near the sweep ends only the complete subwindow is used and the
edge row of constants applies.

4.3 Decision port
-----------------

``dec_valid`` is high for one cycle per cell and has no ready signal. The
fields are valid in that cycle. ``dec_depth`` is the censoring depth d in
ACOSD and ACCAD, the window size n in CA, GO, SO and OS, and the number of
kept reference cells in EXC. ``dec_seq`` is the group sequence number.
``dec_threshold`` is the threshold used for the decision (Section 4.4).

4.4 Clutter map link
--------------------

A clutter map can be attached to the tap and return ports. The tap presents
every cell of every sweep once, in range order, and the map answers each tap
beat with a threshold of its own, which the detector combines with the CFAR
threshold T as DET_CFG.CMAP_MODE selects. A detector without a map ties
``map_valid`` low and leaves the tap open.

``tap_valid`` is high for one cycle per cell, and the beats of a sweep are
exactly 8 cycles apart. ``tap_level`` equals the ``dec_level`` of the same
cell and ``tap_seq`` its ``dec_seq``. The group fields (``tap_len``,
``tap_m``, ``tap_azim``, ``tap_seq``, ``tap_short`` and ``tap_lost``) are
those of the group the sweep detects and are constant over the sweep.
``tap_short`` is the group's SHORT flag and ``tap_lost`` is set when the
group carries NO_TRIG or OVERRUN. The tap fields hold their values between
beats and have no meaning while ``tap_valid`` is low.

The map must answer a tap beat exactly PK_CMAP_LAT = 6 cycles after it,
with ``map_valid`` and ``map_threshold`` in that cycle. The detector samples
the return in that cycle only and ignores both inputs in every other cycle.
PK_CMAP_LAT is defined in ``rtl/include/pk_cmap_link.vh``, which the map
reads too.

The timing of cell r is given in the table below, in cycles after the start
of its sweep. Every figure holds for every N, G, mode, depth and CMAP_MODE,
with or without a map.

==================================================  ============
Event                                               Cycle
==================================================  ============
Cell r read out of the sweep buffer                 32 + 8r
Tap beat of cell r                                  42 + 8r
Return of cell r sampled                            48 + 8r
Decision of cell r on ``dec_valid``                 93 + 8r
==================================================  ============

The tap beat of a cell thus comes 51 cycles before its decision, and the
decision latency D, from the cell's read out of the sweep buffer to its
decision, is 61 cycles.

The threshold used for a decision is given in the table below, where T is
the CFAR threshold of the mode (Section 4.2) and M_T is ``map_threshold``.

==========  ===============================================================
CMAP_MODE   Threshold used
==========  ===============================================================
0           T. The return is ignored.
1           M_T when ``map_valid`` is set and M_T > T, otherwise T
2           M_T when ``map_valid`` is set, otherwise T
==========  ===============================================================

The decision is hit = X0 > threshold used. ``dec_threshold`` and the
threshold field of the detection record carry the threshold used, and the
record's MAP bit is set when it is M_T. ``dec_depth`` is the depth of the
CFAR threshold in every case. CMAP_MODE belongs to the shadow set, so it
changes only at a commit and a sweep uses one mode throughout.

5 Reports
=========

5.1 Records
-----------

Every record has three 64-bit beats, the third with ``m_axis_tlast``. A
detection record is sent for every cell with ``dec_hit`` set and a summary
record ends every sweep. Their formats are given in the tables below.
Unlisted bits are zero.

Detection record:

=====  =======  ===============================================
Beat   Bits     Field
=====  =======  ===============================================
0      63:60    Type, 1
0      59:56    Mode code
0      55:44    Range index
0      43:38    Reported depth
0      32       MAP, the threshold came from the clutter map
0      31:16    Cell level
0      15:0     Threshold used
1      63:0     Trigger time
2      63:48    Group sequence number
2      47:32    Azimuth tag
=====  =======  ===============================================

Summary record:

=====  =======  ===============================================
Beat   Bits     Field
=====  =======  ===============================================
0      63:60    Type, 2
0      55:48    Lost summaries merged into this one, saturating at 255
0      47:32    Sweep flags (Section 6.3)
0      31:16    Detection records dropped, saturating at 65,535
1      63:0     Trigger time
2      63:48    Group sequence number
2      47:32    Azimuth tag
2      28:16    Detections (cells with ``dec_hit`` set)
2      12:0     Cells decided
=====  =======  ===============================================

5.2 Queues and ordering
-----------------------

Detection records pass through a FIFO of 16 records, and summaries through a
queue of 4 summaries of their own. A record leaves its FIFO or queue when its
third beat is loaded for output. A sweep's summary is queued in the cycle of
its last decision. ``m_axis_tready`` never reaches the
detector. The output sends records in sweep order, and within a sweep the
detection records in range order before the summary. A summary is sent as
soon as every accepted detection record of its sweep has been sent, so when
a summary and a detection record of a later sweep are both waiting, the
summary goes first. Records are never split.

A detection record that finds the FIFO full is dropped. It is counted in the
summary and in CNT_RPT_DROP, and the sweep's OVERFLOW flag is set. A summary
that finds the summary queue full is merged into the newest queued summary.
That summary keeps its own fields, ORs in the new summary's flags and the
MERGED flag, and adds one plus the new summary's lost count to its lost
count. CNT_SUM_LOST counts merged summaries.

6 Sweeps, flags and the histogram
=================================

6.1 Per-sweep counts
--------------------

Every sweep counts its decided cells, its detections and its dropped
detection records. The depth histogram has 49 bins, one for each reported
depth value 0 to 48, and counts every decision of the sweep.

6.2 Readable copy
-----------------

When a sweep's last decision appears, its summary fields and histogram
become the readable copy (SUM_* and HIST registers) in one step, and
CNT_SWEEPS and IRQ_STATUS.SWEEP_DONE are updated. While CTRL.HOLD is set the
readable copy is frozen. A sweep completing then still sends its summary
record and counts, but its histogram and summary fields are discarded. The
copy updates again at the first sweep end after HOLD is cleared.

6.3 Sweep flags
---------------

The flags of a sweep are listed in the table below.

===  =========  ===============================================================
Bit  Name       Set when
===  =========  ===============================================================
0    OVERFLOW   A detection record of the sweep was dropped
1    SHORT      A sweep of the group ended short
2    LONG       A sweep of the group ran past L
3    NO_TRIG    A header of the group had no trigger
4    OVERRUN    A sweep was dropped by overrun before this group started
5    SATURATED  The integrator clipped a cell of the group
6    MERGED     The summary absorbed one or more lost summaries
7    COMMIT     The group was the first to start after a COMMIT (Section 7.5)
===  =========  ===============================================================

7 Registers
===========

7.1 Access
----------

The APB4 port has no wait states. If ``rst_n`` rises in cycle r, ``pready``
is high from cycle r + 3 (Section 9), and it is low while the block is in
reset and in cycle r + 2. ``pslverr`` is raised, and the access has no effect, for an
unmapped address, a write to a read-only register, a write with ``pstrb``
other than 4'hF, a configuration write that fails its range check, and a
write to a shadow register while a commit is pending. A write takes effect
at the end of its access cycle (``penable`` high), and an event in that
cycle sees the value before the write. A read samples its register in its
setup cycle (``psel`` high, ``penable`` low), so it returns the value before
any event in that cycle. A shadow write is refused when a commit is pending
at the start of its access cycle.

7.2 Map
-------

The registers are listed in the table below. Unlisted addresses are
unmapped, and so is every address with ``paddr[1:0]`` other than 0. An
access refused with ``pslverr`` reads as 0. Types are RW (read-write), RO (read-only), SH (shadow, read-write,
takes effect by COMMIT), W1C (write 1 to clear) and LIVE (read-write, used
at the next group start).

======  ===============  =====  ============  ==================================
Offset  Name             Type   Reset         Description
======  ===============  =====  ============  ==================================
0x000   ID               RO     0x504B4346    Block identifier
0x004   CTRL             RW     0             ENABLE, COMMIT, HOLD
0x008   STATUS           RO     0             Banks, detector, commit, hold
0x00C   DET_CFG          SH     see 7.3       Mode, direction, G, N, p, kos,
                                              CMAP_MODE
0x010   INTEG            SH     1             [4:0] M
0x014   SWEEP_LEN        LIVE   L_max         [12:0] L
0x018   ACT_CFG          RO     see 7.3       Active DET_CFG
0x01C   ACT_INTEG        RO     1             [4:0] M for the next group
0x020   OFF_CA_FULL      SH     0             [15:0] CA offset, full row
0x024   OFF_GO_FULL      SH     0             [15:0] GO offset, full row
0x028   OFF_SO_FULL      SH     0             [15:0] SO offset, full row
0x02C   OFF_OS_FULL      SH     0             [15:0] OS offset, full row
0x030   EXC_C0_FULL      SH     0             [15:0] C0, full row
0x034   EXC_GAM_FULL     SH     0             [15:0] gamma_D, full row
0x040   OFF_CA_EDGE      SH     0             Edge row, as 0x020
0x044   OFF_GO_EDGE      SH     0             Edge row, as 0x024
0x048   OFF_SO_EDGE      SH     0             Edge row, as 0x028
0x04C   OFF_OS_EDGE      SH     0             Edge row, as 0x02C
0x050   EXC_C0_EDGE      SH     0             Edge row, as 0x030
0x054   EXC_GAM_EDGE     SH     0             Edge row, as 0x034
0x060   IRQ_STATUS       W1C    0             Interrupt sources (7.6)
0x064   IRQ_ENABLE       RW     0             Interrupt enables, as IRQ_STATUS
0x080   CNT_GROUPS       RO     0             Groups completed
0x084   CNT_OVERRUN      RO     0             Sweeps dropped by overrun
0x088   CNT_PROTO        RO     0             Protocol errors
0x08C   CNT_LENGTH       RO     0             Length errors
0x090   CNT_RPT_DROP     RO     0             Detection records dropped
0x094   CNT_SUM_LOST     RO     0             Summaries merged
0x098   CNT_SWEEPS       RO     0             Detector sweeps completed
0x0A0   SUM_SEQ          RO     0             [15:0] group sequence number
0x0A4   SUM_TIME_LO      RO     0             Trigger time [31:0]
0x0A8   SUM_TIME_HI      RO     0             Trigger time [63:32]
0x0AC   SUM_AZIM         RO     0             [15:0] azimuth tag
0x0B0   SUM_CELLS        RO     0             [12:0] cells decided
0x0B4   SUM_DETS         RO     0             [12:0] detections
0x0B8   SUM_DROPS        RO     0             [15:0] records dropped
0x0BC   SUM_FLAGS        RO     0             [15:0] sweep flags
0x104+  CEN_FULL[k]      SH     0             k = 1 .. N_max-1 at 0x100 + 4k
0x204+  THR_FULL[d]      SH     0             d = 1 .. N_max at 0x200 + 4d
0x304+  CEN_EDGE[k]      SH     0             k = 1 .. K_max-1 at 0x300 + 4k
0x384+  THR_EDGE[d]      SH     0             d = 1 .. K_max at 0x380 + 4d
0x400+  HIST[b]          RO     0             b = 0 .. N_max at 0x400 + 4b
======  ===============  =====  ============  ==================================

Counters are 32 bits, wrap, and are cleared only by reset. Table entries
hold 20 bits ([19:0]) and scalar constants 16 bits. Unused bits read as 0
and are ignored on write. The summary registers show the last completed
sweep's own fields, never merged ones, and HIST[b] its bin b.

7.3 DET_CFG
-----------

DET_CFG holds every field that is checked together, so any legal
configuration can be reached from any other in one write. The fields are
given in the table below.

=======  =====  ==========  ================================================
Bits     Name   Reset       Legal values
=======  =====  ==========  ================================================
2:0      MODE   0 (CA)      0 .. 6
3        DIR    0           0 forward, 1 backward
6:4      G      2           0 .. 4
13:8     N      N_max       even, 8 .. N_max
21:16    P      N_max/2     N/2 .. N-4
29:24    KOS    3N_max/4    N/2 .. N
31:30    CMAP   0           0 CFAR alone, 1 greater of CFAR and map, 2 map
                            (Section 4.4)
=======  =====  ==========  ================================================

A write with any field outside its range is refused. INTEG.M must be 1 to 16
and SWEEP_LEN.L must be L_min to L_max.

7.4 CTRL and STATUS
-------------------

The CTRL and STATUS fields are given in the table below.

============  ====  =========================================================
Field         Bit   Meaning
============  ====  =========================================================
CTRL.ENABLE   0     Accept sweeps. Clearing it discards an open group.
CTRL.COMMIT   1     Write 1 to request a commit. Reads 1 while pending.
CTRL.HOLD     2     Freeze the readable summary and histogram
STATUS        1:0   Bank 0 state: 0 free, 1 integrating, 2 ready, 3 detecting
STATUS        3:2   Bank 1 state, as bank 0
STATUS        4     Detector busy
STATUS        5     Commit pending, no group tagged yet
STATUS        6     Commit pending, a group carries the tag
STATUS        7     HOLD in force
============  ====  =========================================================

STATUS reports state for software and is not timed to the cycle.

7.5 Shadow set and COMMIT
-------------------------

The shadow set is DET_CFG, INTEG, the twelve scalar constants and the four
tables. Writing CTRL with COMMIT set requests a copy of the whole shadow set
into the active set, so that every sweep uses a complete set and each group
is detected with the constants that belong to its own M. The detector is idle
from the cycle after a sweep's last decision, and busy again from the cycle
after the next sweep starts.

* When the detector is idle, both banks are free and no group starts in the
  same cycle, the copy happens at once, at the end of the write cycle.
* Otherwise the commit is pending. The next group that starts takes M from
  the shadow INTEG and carries the commit tag (COMMIT flag). When the
  detector starts that group's sweep, the rest of the shadow set is copied
  into the active set in the cycle of the start, before any cell of the
  sweep is detected.
* A pending commit whose tag no group has taken is copied at once, as in
  the first case, in the first cycle in which the detector is idle, both
  banks are free and no group starts. A commit made while input is stopped
  therefore completes when the detector drains.
* If the tagged group is discarded by clearing ENABLE, the tag passes to the
  next group that starts.

While a commit is pending every shadow write is refused with ``pslverr``, and
a further COMMIT write has no effect on the commit but still sets ENABLE and
HOLD. The copy raises
IRQ_STATUS.COMMIT_DONE. ACT_CFG shows the active detector configuration and
ACT_INTEG the M that the next group will use.

7.6 Interrupt
-------------

IRQ_STATUS bits are set by the events listed below and cleared by writing 1.
An event in the cycle of the clearing write leaves the bit set. ``irq`` is
high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

===  ===========  ==================================================
Bit  Name         Event
===  ===========  ==================================================
0    SWEEP_DONE   A detector sweep completed
1    OVERFLOW     A detection record was dropped
2    OVERRUN      A sweep was dropped by overrun
3    PROTO        A protocol error was counted
4    LENGTH       A length error was counted
5    SUM_LOST     A summary was merged
6    COMMIT_DONE  The shadow set was copied into the active set
===  ===========  ==================================================

8 Concurrent requests
=====================

Wherever two requests meet on one register or resource, the outcome is given
in the table below. For a read, the cycle is its setup cycle, and for a
write, its access cycle.

===============================================  ============================================
Requests in one cycle                            Outcome
===============================================  ============================================
Shadow write and the commit copy                 Write refused (the commit is still pending)
COMMIT write and a sweep start                   The start sees no new commit. An untagged
                                                 sweep starts with the old set and the commit
                                                 becomes pending.
COMMIT write and a group start                   The group starts untagged, and the commit
                                                 becomes pending
Counter read and its increment                   The read returns the value before the
                                                 increment
HIST or SUM read and the end of a sweep          The read returns the old copy
HOLD write and the end of a sweep                The end of the sweep sees the old HOLD
IRQ_STATUS clear and a new event on that bit     The bit stays set
ENABLE write and a header                        The header sees the old ENABLE
Trigger and header acceptance                    The trigger belongs to the header
Summary and a later sweep's detection waiting    The summary is sent first
===============================================  ============================================

9 Reset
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
Every transfer, APB access and trigger sampled at the edges that end cycles
f and f + 1 is taken as usual, and the block is in reset from cycle f + 2.
``rst_n`` must therefore stay low for at least two rising edges of a
running clock, and a block whose clock is stopped does not enter reset.

Reset clears every control state, bank ownership, written-length marks,
counters, FIFOs and queues, and loads the reset values of Section 7. RAM
contents are not cleared and are never read before they are written. While
the block is in reset, ``s_axis_tready``, ``m_axis_tvalid``, ``dec_valid``,
``tap_valid``, ``pready`` and ``irq`` are low. If ``rst_n`` rises in cycle
r, the block leaves reset in cycle r + 2. ``s_axis_tready`` is first high
in cycle r + 3 and then in every other cycle, ``pready`` is high from cycle
r + 3, and the block accepts an input beat or an APB access from the first
cycle in which its ready is high. A ``trig`` pulse in cycle r or r + 1 is
ignored. A reset in mid-traffic discards every group, sweep and record in
flight.
