.. ============================================================================
.. cmap_interface.rst : clutter map ports, behaviour and registers
.. ============================================================================

=============================================
Papakura Clutter Map Interface Specification
=============================================

1 Overview
==========

The clutter map (top module ``pk_cmap``) keeps a scan-to-scan estimate of the
clutter level in every range-azimuth map cell and returns a second threshold
for every cell that ``pk_cfar`` detects. Returns from land, breakwaters and
buoys come back from the same map cells on every scan and raise them, while a
moving target crosses a map cell too quickly to raise it. The map itself
lives in the chip's memory, which the block reaches through an AXI4 master.
Only the rows in use are held on chip.

One ``pk_cmap`` serves one ``pk_cfar``. It runs on the same ``clk`` (80 MHz
target) and has its own asynchronous active-low reset ``rst_n``, its own
APB4 port and its own interrupt. The cell tap and the map-threshold return
are the only link to the detector, and the return never stalls it.

Levels, thresholds and map entries are unsigned Q6.10 codes, the same code
as the detector's cell level. Field widths, register offsets and the return
latency are kept in ``rtl/include/pk_cmap_link.vh`` and
``rtl/include/pk_cmap_defs.vh``, and for software in ``sw/pk_cmap_regs.h``.

2 Ports
=======

The ports are listed in the table below. Every input is sampled on the rising
edge of ``clk``, and every output is driven from a register, apart from the
gating of the three AXI valids by ``rst_n`` (Section 12). ``rst_n`` also
serves as ARESETn of the AXI4 port.

==================  =====  ====  ==============================================
Port                Width  Dir   Description
==================  =====  ====  ==============================================
clk                 1      in    Clock
rst_n               1      in    Asynchronous reset, active low
tap_valid           1      in    One beat per cell of every group
tap_range           12     in    Range index r, 0 .. L-1
tap_level           16     in    Cell level X0, Q6.10
tap_first           1      in    First cell of the group (r = 0)
tap_last            1      in    Last cell of the group (r = L-1)
tap_len             13     in    Group length L, 1 .. 4,096
tap_m               5      in    Sweeps integrated in the group, M, 1 .. 16
tap_azim            16     in    Azimuth tag of the group
tap_seq             16     in    Group sequence number
tap_short           1      in    SHORT flag of the group
tap_lost            1      in    NO_TRIG or OVERRUN flag of the group
map_valid           1      out   Map threshold valid for this return beat
map_threshold       16     out   Map threshold, Q6.10
psel                1      in    APB4 select
penable             1      in    APB4 enable
pwrite              1      in    APB4 write
paddr               12     in    APB4 byte address
pwdata              32     in    APB4 write data
pstrb               4      in    APB4 write strobes
pprot               3      in    APB4 protection, ignored
prdata              32     out   APB4 read data
pready              1      out   APB4 ready
pslverr             1      out   APB4 error
m_axi_awaddr        32     out   Write address
m_axi_awlen         8      out   Write burst length minus one, at most 15
m_axi_awsize        3      out   Always 3 (8 bytes)
m_axi_awburst       2      out   Always 1 (INCR)
m_axi_awcache       4      out   AXI_ATTR.CACHE
m_axi_awprot        3      out   AXI_ATTR.PROT
m_axi_awvalid       1      out   Write address valid
m_axi_awready       1      in    Write address ready
m_axi_wdata         64     out   Write data
m_axi_wstrb         8      out   Always 8'hFF
m_axi_wlast         1      out   Last beat of a write burst
m_axi_wvalid        1      out   Write data valid
m_axi_wready        1      in    Write data ready
m_axi_bresp         2      in    Write response
m_axi_bvalid        1      in    Write response valid
m_axi_bready        1      out   Write response ready
m_axi_araddr        32     out   Read address
m_axi_arlen         8      out   Read burst length minus one, at most 15
m_axi_arsize        3      out   Always 3 (8 bytes)
m_axi_arburst       2      out   Always 1 (INCR)
m_axi_arcache       4      out   AXI_ATTR.CACHE
m_axi_arprot        3      out   AXI_ATTR.PROT
m_axi_arvalid       1      out   Read address valid
m_axi_arready       1      in    Read address ready
m_axi_rdata         64     in    Read data
m_axi_rresp         2      in    Read response
m_axi_rlast         1      in    Last beat of a read burst
m_axi_rvalid        1      in    Read data valid
m_axi_rready        1      out   Read data ready
irq                 1      out   Interrupt, active high
==================  =====  ====  ==============================================

The AXI4 port uses one transaction ID and has no ID, lock, QoS, region or
user signals. The interconnect drives the ID it needs as a constant.

3 Cell tap and map return
=========================

3.1 Tap
-------

``pk_cfar`` presents every cell of every group it detects once on the tap, in
range order, one beat every 8 cycles, at the fixed cycle of the cell's slot
in which its level is known. The group fields (``tap_len``, ``tap_m``,
``tap_azim``, ``tap_seq``, ``tap_short``, ``tap_lost``) are the same on every
beat of a group. The fields are ignored while ``tap_valid`` is low.

A group is open in ``pk_cmap`` from the beat with ``tap_first`` to the beat
with ``tap_last``, and only when it was accepted (Section 5.2). Beats that do
not belong to an open group are ignored apart from their return. ``pk_cfar``
always sends the L beats of a group without interruption. A beat with
``tap_first`` that arrives while a group is still open cuts that group
(Section 8).

3.2 Return
----------

Every tap beat is answered by one return beat exactly PK_CMAP_LAT (6) cycles
later, whatever the configuration, the state of the map and the memory. In
every other cycle ``map_valid`` is low. Within a group the return is valid
for every cell or for none, so a group never changes state partway. When the
return is valid, ``map_threshold`` is min(m + OFFSET, 0xFFFF), with m the
entry of the cell's map cell in the row as it stood when the visit began.
When the return is invalid, ``map_threshold`` is 0.

3.3 Use by the detector
-----------------------

``pk_cfar`` combines the two thresholds by DET_CFG.CMAP_MODE as the
Papakura-CFAR Interface Specification states. Mode 0 uses the CFAR threshold
alone, mode 1 uses the map threshold when the return is valid and the map
threshold is strictly greater than the CFAR threshold, and mode 2 uses the
map threshold whenever the return is valid. Without a valid return the CFAR
threshold is used in every mode. The decision compares the cell level with
the threshold used, which the decision port and the detection record carry,
and bit 32 of the record's beat 0 (MAP) is set when that threshold came from
the map. The decision latency does not change.

4 Map geometry and memory
=========================

4.1 Map cells and rows
----------------------

A map cell spans 2^RS range cells and one azimuth bin. The bin of a group is
the upper AB bits of its azimuth tag, b = tap_azim >> (16 - AB). A row holds
the map cells of one bin, and a group of length L covers the

    n = ceil(L / 2^RS)

map cells 0 .. n-1 of its bin's row. Range cell r lies in map cell
j = r >> RS, and the last map cell of a group can be partly filled. A row
holds at most 1,024 map cells. A group with n above 1,024 is oversize
(Section 8).

4.2 Memory layout
-----------------

The map occupies 2,048 bytes per bin from BASE, so the whole map takes
2,048 x 2^AB bytes (32 KiB to 2 MiB) and must end at or below 2^32. Entry j
of the row of bin b is the 16-bit little-endian half-word at byte address

    BASE + 2,048 b + 2 j

One 64-bit word holds entries 4w to 4w + 3, entry 4w + i in bits
[16i + 15 : 16i]. The values of the layout are given in the table below.

===========================  =============================================
Quantity                     Value
===========================  =============================================
Words moved per row          ceil(n / 4), 1 .. 256
Bursts per row               ceil(ceil(n / 4) / 16), 1 .. 16
Burst i of a row             Starts at BASE + 2,048 b + 128 i
Beats of burst i             16, except the last burst of the row, which
                             carries the remaining words
===========================  =============================================

Because a row starts on a 2,048-byte boundary and a burst covers at most 128
bytes from a 128-byte boundary, no burst crosses a 4 KiB boundary.

Entries n .. 4 ceil(n/4) - 1 of the last word are padding. They are written
back as the row buffer holds them: as read from memory when the row was read
or taken from the previous update, and as 0 when the row was taken with
count 0 (Section 6.1). Memory beyond word ceil(n/4) - 1 of a row is never
read or written.

5 Visits and mapping
====================

5.1 Bin state
-------------

Each bin has a count, the number of visits its row has absorbed, from 0 to
255. A count of 0 means that the row in memory holds nothing valid. Such a
row is never read. Its old entries are taken as 0 and are not used, because
its return is never valid and its update writes the scan sample (Section
6.2). Reset, CLEAR and a change of geometry set every count to 0 and write no
memory. There is no register view of the counts.

5.2 Groups
----------

Configuration is sampled at the first cell of each group, the cycle of its
``tap_first`` beat. A group is accepted when ENABLE is set in that cycle. A
group that is not accepted is ignored: it is not counted, not mapped, not
accumulated and belongs to no visit, and all its returns are invalid.

The geometry of an accepted group is RS, AB and BASE as sampled and L and M
from the tap. When it differs from the geometry of the previous accepted
group, the map is cleared as by CLEAR (Section 5.6) before the group is
looked up, so the group sees every count at 0. The first accepted group
after reset has no previous group and clears nothing. Note that M moves the
level of the same clutter by several dB, which is why a change of M clears
the map.

5.3 Visits
----------

A visit is a run of consecutive accepted groups in one bin. It is open from
its first group until one of the following ends it:

* an accepted group in another bin,
* an accepted group that would be the 256th of the visit (VISIT_MAX is 255),
  which starts a new visit in the same bin,
* an oversize group (Section 8),
* the first cycle in which ENABLE is clear and no group is open,
* CLEAR or a geometry change.

A visit ended by CLEAR, a geometry change or a cut group is dropped, and so
is a visit that still waits for its on-demand read at a later clear (Section
5.6). Any other visit is updated when at least one of its groups was
accumulated, and otherwise leaves its row and its count unchanged.

A visit takes its row's count when its row becomes complete, and that count
decides whether its returns are valid and how its update weighs the new
sample. A later write error on the row changes the count table but not the
count that the visit took.

5.4 Mapping
-----------

A group is mapped when it is accepted, it is not oversize, and its bin's row
is complete in the current-row buffer when its decisions are taken. A
group's returns are valid when it is mapped and the count that its visit
took is at least LEARN, with LEARN as sampled at the group's first cell.
Otherwise every return of the group is invalid.

A row becomes complete in one of the five ways below. The first way is
checked first, so the count-0 rule of the second applies only outside a
pending bin.

* for a pending row (Section 7.3), when the update of the previous visit of
  the bin finishes and hands over its buffer, even while the count table
  still reads 0 for the bin,
* at once, when the bin is not pending and its count is 0, whatever the row
  buffers, the row reads and the memory are doing,
* when the prefetched row of the bin is complete as the visit starts,
* when the last beat of its on-demand read arrives without an error,
* when another row buffer holds the newest row of the bin or is reading it
  and the visit takes that buffer, at once or when that read ends without
  an error.

The fifth way applies only to a buffer that no ended visit, update or row
write holds. A buffer that an ended visit holds, even one whose on-demand
read is still in flight, makes its bin pending, and the new visit waits for
that visit's update and takes its row and count.

A row shared in the fifth way is the visit's own from the cycle in which the
visit takes the buffer, and so is the outcome of its read. After a shared
read that ends with an error the row never becomes complete, the read is
not issued again, the visit is updated as after a read error of its own
(Section 6.1), and the error is counted once. A prefetch still in flight as
the visit starts is shared in this way. So is the buffer of a visit that
ends without an update or is dropped. A new visit does not take that buffer
at its first cell, but when it is in the same bin and takes no other buffer
there, it takes that buffer in the next cycle. It never takes it when the
map is cleared in the cycle of its first cell, by CLEAR or by its own
geometry change (Section 5.2). When no row buffer is free as a group cuts a
group of its own bin (Section 8), the geometry is unchanged and the bin's
count is not 0, the new visit thus has its first group unmapped and its
later groups mapped once the row is complete. The cut visit writes nothing,
so its buffer holds the bin's newest row.

A row read with an error never becomes complete, so no group of that visit
is mapped. The decisions of a group are taken once, in the cycle after its
``tap_first`` beat. A row read is complete for them when the handshake of
its last R beat is at least one cycle before the ``tap_first`` beat, and a
pending row when the update finishes in the cycle of the ``tap_first`` beat
or earlier. A group whose row becomes complete later stays unmapped, and the
following groups of the visit are mapped.

5.5 Accumulation
----------------

A group is accumulated when it is accepted, it is not oversize, neither
``tap_short`` nor ``tap_lost`` is set, and its visit's accumulator is free
at its first cell. Two accumulators alternate by visit. An accumulator is
held by the last visit that accumulated into it until that visit's update
has read it out or the visit is dropped, so a group that finds it still held
is not accumulated and is counted.
Flagged groups are mapped as usual, because their returns are still useful,
but they are not accumulated, because a short sweep's missing cells read as
the floor code.

For an accumulated group, each map cell j receives the largest level among
its range cells j 2^RS .. min((j + 1) 2^RS, L) - 1, added into its 24-bit sum
S_j. The largest level is taken, not the mean, so that a point return in one
range cell raises its whole map cell. The visit counts its accumulated
groups, g, from 1 to 255. The sums cannot overflow, because S_j is at most
255 x 65,535 = 16,711,425.

5.6 CLEAR, geometry changes and dropped visits
----------------------------------------------

CLEAR and a geometry change set every count to 0 at once. A row fetched or
being fetched before then is not used afterwards, and every row stops being
pending, because a row with count 0 is never read.

The open visit is dropped as soon as none of its groups is open, so a group
that is open finishes its returns and its accumulation first. At a geometry
change that is at once, because the group that brings the change starts a
new visit. A
dropped visit is not updated. Its accumulator is cleared and released as
after an update, its row is not written, and no count changes.

An update that is running, or a row write that has not had its last
response, completes in memory under the configuration with which it
started, and is counted in CNT_ROWS_WR or CNT_WRITE_ERR. It never changes
the count table, and a write error on it sets no count to 0.

A visit that ended before the clear, with its row complete or its read
ended with an error, is still updated after the clear with its own bin, n,
BASE and K. Its update is counted in CNT_VISITS and writes its row to
memory as above, and it enters no count. A visit that ended before the clear
and still waits for its on-demand read is dropped.

6 Update
========

6.1 Start
---------

When a visit with g >= 1 ends, its row and accumulator pass to the update.
The update starts when the update unit is free and the visit's row is
complete or its read has ended with an error. Updates start in the order in
which their visits ended. A visit whose row read ended with an error is
updated as a row of count 0.

The update works in a row buffer. A visit that ended without one takes the
next buffer that becomes free before any other use of the buffers, so the
update of a visit of count 0 can also wait for a row write or row read in
progress to free a buffer. It waits for no row read of its own.

A visit that took its row from the buffer of the previous update of its bin
(Section 7.3) is updated in that same buffer, so its update also waits for
the last response of the previous row write. A finished row waits for its
write while another row write is in progress, and no update starts while a
row waits, so at most one row write waits behind the one in progress.

The update takes from the visit its bin, n, g, its count c (0 after a read
error or for a row of count 0) and K. K is the value in force at the end of
the visit: the value sampled at the first cell of the group that ends it, or
the register value in the cycle that ends it when no group does.

6.2 Arithmetic
--------------

For every map cell j < n the update computes, in integers:

    x  = floor((2 S_j + g) / (2 g))

which is S_j / g rounded half up, 0 .. 65,535. With the old entry m:

    k  = min(K, floor(log2(c + 1)))
    m' = x                                  when c = 0 or k = 0
    m' = m + floor((x - m + 2^(k-1)) / 2^k)   otherwise

The difference x - m takes 17 bits, signed, and the shift is arithmetic, so
m' is x - m divided by 2^k and rounded half up, and it lies between m and x.
The gain 2^-k grows from 1 for a new row to 2^-K, so the first visits are
averaged with a growing memory instead of keeping the first visit's weight
for 2^K scans. The values of k are given in the table below.

===========  =========================
Count c      k
===========  =========================
0            No old entry, m' = x
1, 2         min(K, 1)
3 .. 6       min(K, 2)
7 .. 14      min(K, 3)
2^i - 1 ..   min(K, i), up to K at 255
===========  =========================

The new count is min(c + 1, 255), or 1 after a read error. Entries j >= n
are left as the row buffer holds them (Section 4.2). The update handles one
map cell per 4 cycles or better, so a row is finished well within one group
of the same length.

6.3 Write back
--------------

The new count is entered in the count table when the update finishes, and
the row is then written to memory in ceil(n/4) words. CNT_VISITS counts the
visit when its update starts, and CNT_ROWS_WR counts the row when the last
response of its last burst arrives. When any response of the row is not
OKAY, the bin's count is set to 0 when that last response arrives, and
CNT_WRITE_ERR counts the row. The visit in that bin that has already taken
the row keeps the count it took, and its own update then writes the whole
row again.

A row written before a CLEAR or a geometry change follows Section 5.6.

7 Row buffers and memory order
==============================

7.1 Buffers
-----------

Three row buffers of 256 words rotate between three roles: the current row,
read by the cell path; the next row, filled by the prefetch; and the update
row, read by the update, overwritten in place with the new row and written
out from there. Two accumulators alternate by visit. A buffer is owned by
exactly one role at a time and an accumulator by one visit.

7.2 Prefetch
------------

While a visit runs in bin b, the row of bin (b + s) mod 2^AB is fetched into
the next-row buffer, where s is the signed step of the last change of bin,
taken in -2^(AB-1) .. 2^(AB-1) - 1 and +1 after reset. An antenna that moves
two bins per group is therefore followed, and after a reversal the prefetch
follows the new direction. The step is kept across CLEAR and geometry
changes. The first accepted group after a geometry change does not change
it, and the next change of bin is measured from that group's bin. A row of
count 0 needs no read. A pending row is not fetched. A prefetch that ends
with an error before another visit has taken it is issued again while the
visit that issued it runs, and each such read counts in CNT_READ_ERR. A
prefetch that a later visit has taken is that visit's own read (Section
5.4) and is not issued again. A prefetched row is dropped when no visit is
open.
Whether a prefetched row that the next visit does not take is still held
for a later visit is free.

When a visit starts in the prefetched bin and its row is complete, its
groups are mapped from the first. A visit that starts while that prefetch
is in flight, or in a bin whose row another buffer holds or is reading,
shares that row, and a visit in a pending bin waits for the update (Section
5.4). Otherwise the row is read on demand, and the first group after a jump
or a reversal is not mapped. The on-demand
read is requested when the visit starts. It is issued once no other row
read is in progress and a row buffer is free, which can be after the visit
has ended, and the visit's update then waits for it. Waiting reads are
issued for the open visit first, then for ended visits in the order in which
they ended, and the prefetch last.

7.3 Pending rows and read-after-write order
-------------------------------------------

A row is pending from the end of a visit in its bin that passes it to the
update until the last response of its row write arrives. A pending row is
read only by the on-demand read of the visit that made it pending, when that
visit ended before its row arrived, and no other read of a pending row is
issued. A visit that starts in a pending row, which happens to a staring
antenna at VISIT_MAX, to ENABLE cleared and set within one bin and to a
reversal, reads no memory. It waits for the update to finish and takes the
new row and the new count from the update's buffer, and its groups whose
decisions come before that are not mapped. Every other row is read only
after every write of it has had its response, so a visit always starts from
what the last update of its bin wrote.

A row read is never issued while a write of the same row waits to be
issued or has no response, and the update of a visit never starts before
its own row is complete or its read has ended with an error.

8 Errors and special groups
===========================

Every error case has the outcome given in the table below. Each counted case
also sets its IRQ_STATUS bit where one is listed (Section 10.6).

=============================================  ==============================================
Case                                           Outcome
=============================================  ==============================================
Oversize group, n above 1,024                  Not mapped, not accumulated, returns invalid.
                                               Ends the open visit and opens none.
                                               CNT_OVERSIZE, CNT_UNMAPPED, CNT_NOT_ACC + 1,
                                               OVERSIZE. CNT_FLAGGED + 1 as well when
                                               the group carries ``tap_short`` or
                                               ``tap_lost``.
Group with ``tap_short`` or ``tap_lost``       Mapped as usual, not accumulated, part of its
                                               visit. CNT_FLAGGED, CNT_NOT_ACC + 1.
Accumulator still held at the first cell       Mapped as usual, not accumulated.
                                               CNT_ACC_HELD, CNT_NOT_ACC + 1, NOT_ACC.
Row not complete at the decisions              Not mapped, accumulated as usual.
                                               CNT_UNMAPPED + 1.
RRESP other than OKAY on any beat of a row     The row never becomes complete and the visit
                                               is not mapped. The update treats the row as
                                               count 0, writes x and sets the count to 1.
                                               CNT_READ_ERR + 1 at the row's last beat,
                                               READ_ERR.
BRESP other than OKAY on any burst of a row    The bin's count is set to 0 at the row's last
                                               response. CNT_WRITE_ERR + 1, WRITE_ERR.
                                               CNT_ROWS_WR + 1 as well.
Group cut by a ``tap_first`` while open        Its visit is dropped (Section 5.6) and the new
                                               group starts a visit. The cut group is counted
                                               as it was at its first cell.
=============================================  ==============================================

All beats of a burst are taken, whatever their response. A response of
EXOKAY counts as an error, since the master never asks for exclusive
access. The place of a read beat in its burst is known from the count of
beats, and ``m_axi_rlast`` is not checked. A memory port that breaks the
protocol, for example with a response while nothing is outstanding, is
outside this specification.

A slow memory can only leave groups unmapped or unaccumulated, both counted.
It never changes the return latency or a decision's timing.

9 AXI4 master
=============

The master keeps the rules given in the table below in every cycle after
reset.

====================================================  ====================================
Rule                                                  Values
====================================================  ====================================
Burst type and size                                   INCR, 8 bytes per beat
Burst length                                          1 to 16 beats
4 KiB boundary                                        Never crossed
Write strobes                                         All set on every beat
WLAST                                                 On the last beat of each burst only
W beats                                               In the order of their bursts,
                                                      each burst from the cycle after
                                                      its AW handshake
Outstanding read bursts (AR handshake to last R)      At most 4
Outstanding write bursts (AW handshake to B)          At most 4
Valid held until handshake                            Every channel, payload stable
Valid independent of ready                            Every channel
``m_axi_rready``, ``m_axi_bready``                    High from cycle r + 2, with
                                                      ``rst_n`` rising in cycle r
                                                      (Section 12)
AxCACHE, AxPROT                                       AXI_ATTR as sampled at the first
                                                      cell of the latest accepted group
                                                      whose ``tap_first`` beat came at
                                                      least 4 cycles before the row's
                                                      first AR or AW valid, the same
                                                      for every burst of the row
``m_axi_arvalid``, ``m_axi_awvalid``,                 Low while ``rst_n`` is low, in
``m_axi_wvalid``                                      reset and in cycle r + 2
                                                      (Section 12)
====================================================  ====================================

Because a burst's data follows its address, a memory port that takes no
data before the address cannot stall the master. Any ready pattern and any
response latency are accepted. The responses of one direction arrive in
request order, as the protocol requires of one ID, and reads and writes are
ordered only by the rule of Section 7.3.

One row read and one row write can be in progress at once. A row's bursts
are issued in address order. The rate needed is modest. A visit of one group
at L = 64 lasts 597 cycles and moves one 128-byte row each way, and at L =
4,096 and RS = 2 a visit of one group lasts 32,853 cycles and moves 2 KiB
each way.

10 Registers
============

10.1 Access
-----------

The APB4 port has no wait states. If ``rst_n`` rises in cycle r, ``pready``
is high from cycle r + 2 (Section 12), and it is low while the block is in
reset. ``pslverr`` is
raised, the access has no effect and a read returns 0 for an unmapped
address, an address with ``paddr[1:0]`` other than 0, a write to a read-only
register, a write with ``pstrb`` other than 4'hF and a write that fails its
range check. A write takes effect at the end of its access cycle (``penable``
high), and an event in that cycle sees the value before the write. A read
samples its register in its setup cycle (``psel`` high, ``penable`` low).

10.2 Map
--------

The registers are listed in the table below. Types are RW (read-write), RO
(read-only) and W1C (write 1 to clear). Unlisted addresses are unmapped.

======  ===============  =====  ===========  =================================
Offset  Name             Type   Reset        Description
======  ===============  =====  ===========  =================================
0x000   ID               RO     0x504B434D   Block identifier
0x004   CTRL             RW     0            [0] ENABLE, [1] CLEAR
0x008   STATUS           RO     0            State (10.4)
0x00C   BASE             RW     0            [31:12] map base, [11:0] zero
0x010   GEOM             RW     0x00000802   [2:0] RS, [11:8] AB
0x014   UPDATE           RW     0x00000403   [2:0] K, [15:8] LEARN
0x018   OFFSET           RW     0x00000C00   [15:0] OFFSET, Q6.10
0x01C   AXI_ATTR         RW     0x00000003   [3:0] CACHE, [6:4] PROT
0x060   IRQ_STATUS       W1C    0            Interrupt sources (10.6)
0x064   IRQ_ENABLE       RW     0            Enables, as IRQ_STATUS
0x080   CNT_GROUPS       RO     0            Groups accepted
0x084   CNT_MAPPED       RO     0            Groups mapped
0x088   CNT_UNMAPPED     RO     0            Accepted groups not mapped
0x08C   CNT_NOT_ACC      RO     0            Accepted groups not accumulated
0x090   CNT_VISITS       RO     0            Updates started
0x094   CNT_ROWS_WR      RO     0            Rows written
0x098   CNT_READ_ERR     RO     0            Rows read with an error
0x09C   CNT_WRITE_ERR    RO     0            Rows written with an error
0x0A0   CNT_OVERSIZE     RO     0            Oversize groups
0x0A4   CNT_FLAGGED      RO     0            Groups with SHORT or lost input
0x0A8   CNT_ACC_HELD     RO     0            Groups that found the
                                             accumulator held
======  ===============  =====  ===========  =================================

The reset values form a legal configuration with ENABLE clear: RS 2, AB 8,
K 3, LEARN 4, OFFSET 3.0 and a cacheable, bufferable memory type. Unused
bits of CTRL, IRQ_STATUS and IRQ_ENABLE read as 0 and are ignored on write.

10.3 Range checks
-----------------

The legal values of the configuration registers are given in the table
below. The whole 32-bit value is checked, so a write with a bit set outside
the fields is refused.

============  ==================================================================
Register      Legal values
============  ==================================================================
BASE          [11:0] zero, and BASE[31:12] + 2^(AB-1) <= 2^20 with the AB in
              GEOM, so that the map ends at or below 2^32
GEOM          RS 0 .. 4, AB 4 .. 10, and BASE[31:12] + 2^(AB-1) <= 2^20 with
              the BASE register
UPDATE        K 0 .. 7, LEARN 1 .. 255
OFFSET        0 .. 65,535
AXI_ATTR      PROT any, CACHE any value with CACHE[3:2] zero when CACHE[1] is
              zero (0100, 0101, 1000, 1001, 1100 and 1101 are refused)
============  ==================================================================

BASE and GEOM are checked against each other's register value, so a map
that grows while it moves is reached by writing BASE first when it moves
down and GEOM first when it moves up.

10.4 CTRL and STATUS
--------------------

The CTRL and STATUS fields are given in the table below. STATUS reports
internal state for software and tests do not time it to the cycle.

==============  ====  ===========================================================
Field           Bit   Meaning
==============  ====  ===========================================================
CTRL.ENABLE     0     Accept groups and keep the map
CTRL.CLEAR      1     Write 1 to clear the map (Section 5.6). Reads 0.
STATUS          0     ENABLE in force: set when a group is accepted, cleared when
                      the open visit ends because ENABLE is clear
STATUS          1     A visit is open
STATUS          2     The update is busy or has a visit waiting
STATUS          3     A row read or write is queued or outstanding
STATUS          4     A CLEAR is being applied
==============  ====  ===========================================================

Reset, CLEAR and a geometry change clear the count table in one cycle, so
every count reads as 0 from the cycle after the clear. STATUS bit 4 reads 1
only to a read whose setup cycle directly follows the access cycle of a
write that sets CTRL.CLEAR. Reset and geometry changes do not set it.

10.5 Counters
-------------

Counters are 32 bits, wrap, and are cleared only by reset. They satisfy
CNT_MAPPED + CNT_UNMAPPED = CNT_GROUPS. The cycle in which each is
incremented is given in the table below, where t is the cycle of the event
named. The counter shows the new value to a read set up in the cycle after
its increment.

===============  ============================================  ==================
Counter          Event                                         Incremented at
===============  ============================================  ==================
CNT_GROUPS       ``tap_first`` beat of an accepted group       End of t + 6
CNT_MAPPED       as CNT_GROUPS                                 End of t + 6
CNT_UNMAPPED     as CNT_GROUPS                                 End of t + 6
CNT_NOT_ACC      as CNT_GROUPS                                 End of t + 6
CNT_OVERSIZE     as CNT_GROUPS                                 End of t + 6
CNT_FLAGGED      as CNT_GROUPS                                 End of t + 6
CNT_ACC_HELD     as CNT_GROUPS                                 End of t + 6
CNT_VISITS       Start of the visit's update                   End of t
CNT_READ_ERR     Handshake of the row's last R beat            End of t + 1
CNT_ROWS_WR      Handshake of the row's last B response        End of t + 1
CNT_WRITE_ERR    Handshake of the row's last B response        End of t + 1
===============  ============================================  ==================

The group counters thus change in the cycle of the group's first return
beat. The start of an update depends on the memory, so a test reads
CNT_VISITS after the memory has gone idle.

10.6 Interrupt
--------------

IRQ_STATUS bits are set by the events listed below, in the cycle in which
the matching counter is incremented, and are cleared by writing 1. An event
in the cycle of the clearing write leaves the bit set. ``irq`` is registered
and is high in the cycle after a bit is set in both IRQ_STATUS and
IRQ_ENABLE.

===  ===========  ==========================================================
Bit  Name         Event
===  ===========  ==========================================================
0    READ_ERR     A row was read with an error
1    WRITE_ERR    A row was written with an error
2    OVERSIZE     An oversize group was accepted
3    NOT_ACC      A group was not accumulated because its accumulator was
                  held
===  ===========  ==========================================================

11 Concurrent requests
======================

Wherever two requests meet on one register or resource, the outcome is given
in the table below. For a read the cycle is its setup cycle, and for a write
its access cycle. A group's first cell is the cycle of its ``tap_first``
beat.

=================================================  =============================================
Requests in one cycle                              Outcome
=================================================  =============================================
Configuration write and a group's first cell       The group uses the value before the write
ENABLE set and a group's first cell                The group is not accepted
ENABLE cleared and a group's first cell            The group is accepted. The visit ends in the
                                                   cycle after its last beat, unless ENABLE is
                                                   set again by then.
ENABLE cleared and set while a group is open       No effect. ENABLE is only looked at at first
                                                   cells and while no group is open.
ENABLE cleared and set with no group open          The visit ends at the clearing write. The
                                                   next group in the same bin starts a new
                                                   visit and finds its row pending.
ENABLE cleared and CLEAR set by one write with no  The visit is dropped by the CLEAR. It has
group open                                         no update and no row write, and CNT_VISITS
                                                   and the counts do not change.
CLEAR and a group's first cell                     The group sees the counts before the clear.
                                                   Its visit is dropped in the cycle after the
                                                   group's last beat.
CLEAR and the first cell of a group in a new bin   The old visit ended at that first cell,
                                                   before the clear, so its update writes its
                                                   row but enters no count, unless it still
                                                   waits for its read and is dropped
                                                   (Section 5.6).
CLEAR while an update or row write runs            They complete in memory and enter no count
CLEAR and the last response of a row write         The response belongs to a write from before
                                                   the clear and changes no count
Geometry change (register, L or M) at a first      The map is cleared before the group is
cell                                               looked up, the group sees count 0 and starts
                                                   a new visit
L or M changed, then changed back                  Both changes clear the map
Visit at VISIT_MAX and the next group              The 256th group starts a new visit in a
                                                   pending row
Pending row met by a reversal                      The visit waits for the update and takes its
                                                   row. Its groups before that are unmapped.
Read of a row met by an update of the same bin     Cannot occur: a pending row is read only
                                                   for the visit that ended before its row
                                                   arrived, and that visit's update waits for
                                                   the read
Error response on the last beat of a row read      As on any beat: the row never becomes
                                                   complete
Error response on the last B response of a row     As on any response: count 0 at that response
Write error and a visit that has taken the row     The table's count becomes 0, the visit keeps
                                                   its count, and its update writes the row
                                                   again with that count plus one
Last B response of a row and a visit start in      The row is still pending for that visit,
its bin                                            which takes the row from the update's buffer
Counter read and its increment                     The read returns the value before the
                                                   increment
IRQ_STATUS clear and a new event on that bit       The bit stays set
=================================================  =============================================

12 Reset
========

``rst_n`` is sampled on every rising edge of ``clk`` by a two-stage reset
synchronizer, and the block is in reset in cycle c + 2 exactly when
``rst_n`` is low in cycle c. Here ``rst_n`` falls in cycle f when the edge
that ends cycle f is the first to sample it low, and rises in cycle r when
the edge that ends cycle r is the first to sample it high. A change close
to an edge is resolved by the synchronizer into one of the two cycles
beside that edge. The block therefore enters and leaves reset only just
after a rising edge. Apart from the three AXI valids (see below), no output
changes when ``rst_n`` falls or rises.

If ``rst_n`` falls in cycle f, the block runs normally through cycle f + 1.
Every tap beat and APB access sampled at the edges that end cycles f and
f + 1 is taken as usual, every return in those cycles is given as usual,
and the block is in reset from cycle f + 2. ``rst_n`` must therefore stay low for at least two rising
edges of a running clock, and a block whose clock is stopped does not
enter reset.

Reset clears every control state, the count table (Section 10.4), the
prefetch step, the counters and the interrupt state, and loads the reset
values of Section 10. Buffer and accumulator contents are not
cleared, and none is read before it is written or cleared. While the block
is in reset, ``map_valid``, ``pready``, ``irq``, every AXI valid,
``m_axi_rready`` and ``m_axi_bready`` are low. If ``rst_n`` rises in cycle
r, the block leaves reset in cycle r + 2. ``pready``, ``m_axi_rready`` and
``m_axi_bready`` are high from cycle r + 2, an APB access is accepted from
that cycle, and no AXI valid rises before cycle r + 3. Tap beats in cycles
f + 2 to r + 1 are ignored, and their returns are invalid. The first group
accepted is one whose ``tap_first`` beat comes in cycle r + 2 or later, so a
group that was open when reset began is never completed. The returns of
that group in cycles f + 2 and later are invalid.

``rst_n`` is the ARESETn of the AXI4 port, and the protocol defines no reset
of one side of a link. The memory port that faces ``pk_cmap`` must therefore
be reset with it, from the same ``rst_n``. ``m_axi_arvalid``,
``m_axi_awvalid`` and ``m_axi_wvalid`` are low whenever ``rst_n`` is low,
from the fall itself, as the protocol requires of a master while ARESETn is
low. The AXI engine behind them runs on through cycle f + 1 and abandons
every transfer in flight when the block enters reset in cycle f + 2. No AXI
transfer completes in cycles f and f + 1, because the valids are low and
the memory port is in reset. A write burst cut by reset leaves its row partly
written, and the memory port's reset discards the rest of the burst and
every response still owed, so that no old response answers a new request.
Because reset has set every count to 0, no partly written row is ever read.

A reset of ``pk_cmap`` alone leaves ``pk_cfar`` running, which uses its CFAR
threshold while the return is invalid. A reset of ``pk_cfar`` alone stops
the tap partway through a group. That group is cut by the next ``tap_first``
beat and its visit is dropped (Section 8).

13 Map-only false alarms
========================

In map-only mode (CMAP_MODE 2) on clutter whose log level is Gaussian, the
false-alarm probability after convergence follows from the recursive mean.
At RS = 0 each map cell is one range cell, so the largest level of a map
cell in a group is that cell's level. Let the level of a cell be normal with
mean mu and standard deviation sigma (Q6.10 units), independent from group
to group, with g groups accumulated per visit. The scan sample is the mean
of g levels, with variance sigma^2 / g. Once the count exceeds 2^K - 1 the
update is m_n = (1 - a) m_(n-1) + a x_n with a = 2^-K, so after convergence
m is normal with mean mu and variance

    var(m) = (a / (2 - a)) sigma^2 / g

The threshold of a cell is m + OFFSET, with m taken from the row before the
visit, which is independent of the cell's own level. The cell level minus m
is therefore normal with mean 0 and variance sigma^2 (1 + a / (g (2 - a))),
and

    Pfa = Q( OFFSET / (sigma sqrt(1 + 2^-K / (g (2 - 2^-K)))) )

where Q is the upper tail of the standard normal. Rounding to Q6.10 and the
rounding of the update move this by far less than the statistical error of
the measurement in the Papakura-CFAR Test Plan. The expression holds while
OFFSET stays below 0xFFFF - m, so that the threshold does not saturate.
