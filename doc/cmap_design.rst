.. ============================================================================
.. cmap_design.rst : clutter map microarchitecture and unit interfaces
.. ============================================================================

===========================================
Papakura Clutter Map Design Description
===========================================

1 Structure
===========

The clutter map is built around three row buffers and two accumulators,
which sit in the top ``pk_cmap`` beside its units and ``pk_rst_sync``, whose
output is the reset of every unit. ``pk_cmap_cell`` is the per-cell path.
It returns the map threshold of every tap beat and adds each map cell's peak
into the visit's accumulator. ``pk_cmap_vis`` takes every decision at a
group's first cell. Its ``pk_cmap_buf`` owns the buffer table and runs the
row engine, which looks up counts and fills buffers. ``pk_cmap_slot`` holds the
ended visits, starts their updates and queues the row writes.
``pk_cmap_upd`` rewrites a row in its buffer, with ``pk_cmap_div`` for the
mean. ``pk_cmap_axi`` moves rows between the buffers and memory, and
``pk_cmap_cnt`` keeps the per-bin counts.

The units are listed in the table below.

============  =============================================================
Unit          Contents
============  =============================================================
pk_cmap_cell  Tap register, map cell index, row buffer lookup, offset and
              saturation, return register, peak and accumulation pipeline
pk_cmap_vis   Configuration sampling, group and visit decisions, geometry
              change, prefetch step, group events, STATUS sources
pk_cmap_buf   Buffer table and allocation, row engine and its pending
              checks, placed inside pk_cmap_vis
pk_cmap_slot  Two slots of ended visits, one per accumulator, update start,
              clear of the slots, write queue and write in flight, write
              error handling
pk_cmap_cnt   Count table, 1,024 valid flops beside a 1024 x 8 RAM
pk_cmap_upd   Row update, two cycles per map cell
pk_cmap_div   Rounded mean (2 S + g) / (2 g), nine cycles, pipelined
pk_cmap_axi   AXI4 master, one row read and one row write at a time
pk_cmap_csr   APB4 registers, counters, interrupt
============  =============================================================

Every internal handshake is valid and ready, and a transfer takes place in a
cycle in which both are high. Field widths and register offsets are taken
from ``rtl/include/pk_cmap_defs.vh``, and PK_CMAP_LAT from
``rtl/include/pk_cmap_link.vh``.

2 Cell path
===========

2.1 Return
----------

Every tap beat enters the tap register, whatever its group, and its return
leaves the return register PK_CMAP_LAT (6) cycles later. The decisions of a
group are taken by ``pk_cmap_vis`` in the cycle after its first beat
(``dec_load``), and ``pk_cmap_cell`` holds them for the whole group. A beat
of a group that was not accepted, or that is oversize, is not passed on
(``dec_beat`` low), so its return is invalid and its threshold is 0. The
stages are given in the table below, for a tap beat in cycle t.

=====  ==========================  ========================================
Cycle  Register loaded             Work in the cycle
=====  ==========================  ========================================
t      --                          Tap beat on the ports
t+1    ``s1_*`` (tap register)     Group decisions at a first beat
t+2    ``s2_*``, ``grp_*_q``       Map cell index j = r >> RS, running peak
t+3    ``cell_rd_en``,             Row buffer read of word j >> 2
       ``cell_rd_buf``,
       ``cell_rd_addr``
t+4    ``s4_*``                    Buffer select and entry select by
                                   j mod 4
t+5    ``s5_entry``                Offset add and saturation at 0xFFFF
t+6    ``ret_valid_q``,            ``map_valid``, ``map_threshold``
       ``ret_threshold_q``
=====  ==========================  ========================================

The buffer is read only for a group whose return is valid. When PK_CMAP_LAT
is set above 6, the return passes through PK_CMAP_LAT - 6 more registers
after the return register.

2.2 Accumulation
----------------

The peak of a map cell is the largest level of its range cells, kept at
stage 2 from the beat that opens the map cell to the beat that ends it (the
last range cell of the map cell or of the group). Only the ending beat
enters the accumulation, so each map cell costs one read and one write. The
accumulator is read at t+3, the old sum is taken at t+5, and the new sum is
written at t+6. Beats are at least 8 cycles apart, so a read never meets the
write of an earlier beat, and the port sees one access per cycle.

The first accumulated group of a visit writes its peaks without reading the
accumulator, and the update clears every entry that it reads. Nothing stale
is therefore ever added, and no accumulator needs clearing after reset or
after a dropped visit. ``cell_acc_busy`` is high for an accumulator while
any stage from t+2 to t+6 holds one of its entries, and an update does not
start on that accumulator until it falls.

3 Storage
=========

3.1 Arrays
----------

Every array goes through ``pk_ram_sp``, which has one port, a read latency
of one cycle and read data that holds until the next read. The arrays are
given in the table below.

================  =====  =====  ===========================================
Array             Depth  Width  Users
================  =====  =====  ===========================================
Row buffer 0, 1,  256    64     Row read fill, padding zero, update, cell
2                               path, write-out fetch (3.3)
Accumulator 0, 1  1,024  24     Cell path, update of the slot that owns it
Count RAM         1,024  8      Count read of the row engine, count write
                                at the end of an update
================  =====  =====  ===========================================

In synthesis, ``pk_ram_sp`` places an array of more than 4,096 bits on the
shallowest single-port SRAM macro family of the PDK that holds its depth
(256x48, 512x64, 1024x64, 2048x64, or 4096x16 with 4096x8), side by side in
width, with the last macro's spare bits written as zero. Arrays of 4,096
bits or fewer are flops. The result is given in the table below, 9 macros
in all.

===================  ===========  ===================
Array                Bits         Storage
===================  ===========  ===================
Row buffer 0, 1, 2   16,384 each  2 of 256x48 each
Accumulator 0, 1     24,576 each  1 of 1024x64 each
Count RAM            8,192        1 of 1024x64
Count valid bits     1,024        Flops
Write data FIFO      256          Flops
===================  ===========  ===================

The count RAM uses 8 of the 64 bits of its macro and each accumulator 24.
A narrower macro of the same depth is not in the families.

3.2 Buffer table
----------------

``pk_cmap_buf`` keeps one entry per row buffer, given in the table below.
The table and the slot fields are indexed over four entries, so that a
two-bit index never selects an unassigned entry, and the fourth entry is
never allocated.

===============  ============================================================
Field            Meaning
===============  ============================================================
``buf_tag_q``    Bin of the row
``buf_tagv_q``   The buffer holds, or will hold, the newest row of its bin
``buf_full_q``   Row complete
``buf_err_q``    Row read ended with an error
``buf_cnt_q``    Count of the row
``buf_need_q``   Waiting for the row engine
``buf_wr_q``     Row write queued or without its last response
===============  ============================================================

A buffer is referenced by at most these users: the open visit
(``cur_idx_q``), an ended visit in a slot, the row engine, the update and
the write in flight. The three roles of the interface specification,
Section 7.1, map onto them. The current row is the open visit's buffer, the
next row is a buffer tagged with the prefetch bin, and the update row is the
buffer of the head slot, which the update rewrites in place and the write
queue then writes out.

A buffer is free when no visit or slot references it, no write of it is
outstanding, it waits for no row and the row engine does not own it. An
allocation takes a free buffer without a valid tag first, and otherwise any
free buffer. One allocation is made per cycle, by the first of these that
asks for one:

1. a slot whose visit ended without a buffer,
2. a new visit in a bin that no buffer holds and that is not pending,
3. an open visit without a buffer, once its bin is not pending,
4. the prefetch of bin (b + s) mod 2^AB.

An allocation for a row whose count is known to be 0 marks the row
complete with count 0 and sets no request, so the row never waits for the
row engine. This holds for a new visit that finds the count valid bit
clear, for an open visit that took count 0 without a buffer and for a slot
of such a visit (``alloc_blank``). A slot from before a clear gets its
buffer without a valid tag (``alloc_tagged`` low), because its row is not
the bin's row after the clear.

A free buffer keeps its tag only while it holds the prefetch bin of the open
visit, and a waiting request for a bin that is no longer wanted is
cancelled. CLEAR and a geometry change drop every tag and every waiting
request in the cycle in which they apply.

The open visit holds its buffer from the cycle in which it takes it,
whether it matches the buffer at its first cell or links it later
(``link_take``). In that cycle the buffer is not free, so it is neither
dropped nor allocated, its request is not cancelled, and a read error
ending in that cycle keeps its tag. The visit thus takes the row of a
buffer that holds the bin's newest row or is reading it, and the outcome of
that read is its own.

3.3 Buffer port
---------------

Each row buffer has one port, shared by five users in the priority given in
the table below.

========  ==================  =======================  ====================
Priority  User                Access                   Buffer
========  ==================  =======================  ====================
1         Row read fill       Write of a read beat     ``own_fill_buf``
2         Padding zero        Write of the last word   ``zero_buf``
3         Update              Read or write            ``own_upd_buf``
4         Cell path           Read                     ``cell_rd_buf``
5         Write-out fetch     Read                     ``own_wout_buf``
========  ==================  =======================  ====================

The first four never meet on one buffer, because they own it in turn and the
bound checkers assert it. The fetch can meet the cell path, because a visit
that took its row from the update reads the buffer while that row is
written out. The cell path keeps its fixed cycle and the fetch is refused
(``wr_fetch_ready`` low) and retried in the next cycle.

4 Visits and the row engine
===========================

4.1 Decisions
-------------

``pk_cmap_vis`` registers the group fields and every configuration register
at the ``tap_first`` beat, and forms the bin and n from them in that cycle.
In the next cycle it decides, from flops, whether the group is accepted,
oversize, cuts an open group, changes the geometry, ends or drops the open
visit, starts a visit, is mapped, is valid and is accumulated. The geometry
is the word {RS, AB, BASE, L, M}, compared with that of the last accepted
group. The group events pass through five more registers, so the counters
increment at the end of t + 6.

A new visit looks up its bin among the buffer tags. A match that no slot
holds is mapped at once when its row is complete, or when it waits for the
engine and the count valid bit of the bin is clear. In the second case the
row is marked complete with count 0 in that cycle (``blank_take``) and its
request is withdrawn. Without a match and outside a pending bin, the visit
allocates a buffer when one is free, and it is mapped at once when the
valid bit is clear. A geometry change clears the map before the lookup, so
the group finds no match and count 0. The count valid bit is read
combinationally (``cnt_look_valid``), so a row of count 0 never waits for
the count RAM. A match that a slot holds, or a slot of the bin that waits
for a buffer, makes the bin pending, and that test comes before the count
valid bit, which reads 0 until the update finishes. A slot from before a
clear makes no bin pending, because every count is 0 after the clear.

A visit that ends without an update, or is dropped, gives up its buffer
(``release_now``), and the lookup in that cycle does not match it. When the
new visit is in the same bin and finds no free buffer, it links the given-up
buffer in the next cycle and takes its row from it. CLEAR or a geometry
change in the cycle of the first cell drops every tag first, so the link
never follows a clear. Otherwise the given-up buffer is free in the next
cycle and its tag is dropped.

An open visit that is not yet mapped takes its row's count in the first
cycle in which its buffer is complete, has no read error and is not held by
a slot. Its later groups are then mapped. An open visit without a buffer
links the buffer of its bin once one holds it, and otherwise allocates one
once its bin is not pending. A visit in a pending row thus links the
update's buffer and takes the new row from it once the update is done.

4.2 Prefetch
------------

The prefetch bin is (b + s) mod 2^AB, with b the bin of the open visit and
s the step register (``step_q``). The step is the difference between the
bins of consecutive accepted groups when they differ, and it is +1 after
reset. CLEAR does not change it. The first accepted group after a geometry
change does not update it, because the previous bin was taken under the old
geometry, but that group's bin becomes the base of the next difference. A
prefetch is requested while a visit is open and holds its buffer, in a cycle
without a first beat or a slot allocation, when no buffer holds the
prefetch bin, the bin is not that of the visit and is not pending, and a
buffer is free.

4.3 Row engine
--------------

The row engine serves one buffer at a time. It picks the open visit's
buffer first, then the head slot's, then the other slot's, then the lowest
waiting buffer. Its states are given in the table below.

=========  ==================================================================
State      Work
=========  ==================================================================
ENG_IDLE   Pick a waiting buffer and latch its bin
ENG_LOOK   Count read, which waits a cycle while the count RAM is written
ENG_DEC    Count known. Count 0 marks the row complete. A pending row goes
           back to ENG_IDLE.
ENG_REQ    Row read command offered to ``pk_cmap_axi``
ENG_FILL   Row read in flight, until ``rd_done``
=========  ==================================================================

A row is pending for the engine when another buffer of the same bin is held
by a slot or has a write outstanding, when a slot of that bin from since the
last clear waits for a buffer, when the update works on that bin, or when a write of that bin is
queued or in flight. The engine's own buffer is left out of the test,
because a visit that ended before its row arrived still needs that read. A
pending row sends the engine back to ENG_IDLE, and it retries with a fresh
count read. No read is therefore issued while a write of the row is
unanswered, and a pending row is read only for the visit whose own row it
is. The request is cancelled at CLEAR or a geometry change before the
command, and a read already in flight completes into a buffer that no
longer holds a tag, so its row is not used.

The engine serves only rows whose count is not yet known. A row of count 0
that a visit took at its first cell, or that a slot took with its count,
never enters the engine, so its visit does not wait for the reads of other
visits.

5 Update
========

5.1 Slots
---------

A visit that ends with at least one accumulated group is handed to
``pk_cmap_slot``, into the slot of its accumulator. The two accumulators
alternate by visit, so the two slots do as well, and the head slot is the
older one. A slot holds the bin, g, K, n, BASE, the count when the visit
took one, the buffer index when the visit had one, and a stale flag. A slot
without a buffer gets the next free buffer before any other request. When
the visit took count 0, the buffer is complete at once. Otherwise it waits
for the row engine like any other, so a visit's own row read can be issued
after the visit has ended.

The head slot starts the update when all of the following hold:

* its row is complete or its read has ended with an error, and the engine
  is done with the buffer,
* the buffer has no row write outstanding (``buf_wr_q`` clear),
* the update is idle and is not finishing in this cycle,
* no row write is queued,
* the cell path has written the last sums of its accumulator.

The second condition matters when the visit took its row from the update's
buffer, because the update then rewrites that buffer only after the
previous write from it has had its last response. The fourth keeps at most
one row write waiting behind the one in flight. The update takes count 0
after a read error, the count the visit took, or otherwise the buffer's
count, and enters min(c + 1, 255).

When the update works from count 0 without a read error, the slot writes
zero into the last word of the row (``zero_en``, word (n - 1) >> 2 of the
slot's own n) in the cycle in which the update starts. The update reads
that word later and passes the padding entries through, so a row taken with
count 0 is written back with zero padding, whatever the buffer held before.

At CLEAR or a geometry change, every slot and the running update are marked
stale, and so are the queued write and the write in flight. A slot whose row
is complete, whose read ended with an error or whose visit took count 0
still runs its update, the last one after it has got a buffer. The update
writes the row to memory, raises ``vis_event`` and CNT_VISITS, and enters
no count. A slot still waiting for its row read is dropped, and its
accumulator is released. A write error on a stale write sets no count to 0.

5.2 Row update
--------------

``pk_cmap_upd`` walks the row one 64-bit word at a time, eight cycles per
word, which is two cycles per map cell. Phase 0 reads the old word from the
buffer. The even phases read the sums of the four map cells from the
accumulator and the odd phases clear them. Entries at n and above pass
through unchanged and touch no accumulator entry. Each sum goes into the
divider with its old entry and a live bit as a tag. The recursive update
follows the divider and takes one cycle, and four new entries are packed
into a word and written back in a phase 1, when the port has no read. The
update finishes with ``upd_done`` exactly 8 ceil(n/4) + 11 cycles after
``upd_start``, 2,059 cycles for n = 1,024.

The step k = min(K, floor(log2(c + 1))) is fixed at the start, and k = 0
takes x as the new entry. Otherwise the difference x - m (17 bits, signed)
plus 2^(k-1) is shifted right arithmetically by k and added to m.

5.3 Divider
-----------

``pk_cmap_div`` computes floor((2 S + g) / (2 g)) with the numerator on 26
bits and the divisor 2 g on 9 bits. An operand register is followed by
eight stages of two restoring steps each, 16 quotient bits in nine cycles,
and one map cell enters per cycle. A quotient above 16 bits can only follow
from a sum that no visit builds, and it saturates at 0xFFFF. The same test
covers g = 0.

5.4 Write queue
---------------

At ``upd_done`` the row enters the write queue (``wq_*``) with its address,
its beat count and its bin, and ``buf_wr_q`` of its buffer is set. The
queue passes it to ``pk_cmap_axi`` when the engine is idle, and it becomes
the write in flight (``wf_*``) until ``wr_done``, which clears ``buf_wr_q``.
The last response of one row can arrive in the cycle in which the next row
is taken, and it still belongs to the row before. A write error on a row
that is not stale clears the bin's count valid bit (``wr_kill``), and the
count of the written buffer is set to 0 when it still holds that bin.

5.5 Count table
---------------

``pk_cmap_cnt`` keeps a count as nonzero only while its valid flop is set.
Reset, CLEAR and a geometry change clear the 1,024 flops in one cycle, so
the RAM is never walked and never needs initialising. The end of an update
sets the bit and writes the RAM, and that write takes the port, so a count
read of the row engine waits a cycle (``cnt_rd_ready``). A read returns 0
when the bin's bit was clear.

6 AXI engine
============

``pk_cmap_axi`` takes one row read command and one row write command at a
time, each when the previous row of its direction has ended. A row is split
into bursts of 16 beats, the last one shorter, at addresses 128 bytes
apart. An address register is loaded while fewer than 4 bursts of that
direction are in flight, counting from the load to the last beat or the
response, so at most 4 bursts are outstanding each way. The first AR or AW
of a row is valid exactly 2 cycles after its command's handshake. AxCACHE
and AxPROT are sampled at that handshake from the attributes of the latest
accepted group and hold for every burst of the row.

Read beats are always taken. A burst ends on its sixteenth beat or on the
last beat of the row, counted from the lengths issued, so ``m_axi_rlast``
is not used. Each beat is written into the buffer one cycle after its
handshake. An error on any beat is kept for the row, and ``rd_done`` is
high in the cycle after the last beat.

For a write, a fetch counter reads the row from its buffer into a
four-entry FIFO, counting the fetch in flight so that the data always finds
room a cycle later. W is valid when the FIFO holds a beat and more AW
handshakes than data bursts have been made, so a burst's data goes out only
after its own AW handshake. WLAST is set on the sixteenth beat of a burst
and on the last beat of the row. Responses are always taken, an error on any
of them is kept for the row, and ``wr_done`` is high in the cycle after the
last one.

7 Registers
===========

``pk_cmap_csr`` decodes APB4 as in the interface specification, Section 10.
``pready`` is the synchronized reset. Read data and the error are registered
in the setup cycle, and an access whose setup cycle fell in reset is answered
from the decode. A write of CTRL with CLEAR set gives a one-cycle pulse
(``csr_clear``) in the cycle after its access cycle. The STATUS bits are
driven as given in the table below.

===  ==========================================================================
Bit  Source
===  ==========================================================================
0    ``enabled_q`` of ``pk_cmap_vis``
1    A visit is open (``vis_open_q``)
2    A slot is valid or the update runs
3    The row engine is not idle, a write is queued or in flight, or the AXI
     engine has a row in progress
4    ``csr_clear``
===  ==========================================================================

8 Unit interfaces
=================

8.1 Top
-------

The ports of ``pk_cmap`` are those of the Papakura Clutter Map Interface
Specification, Section 2. ``rst_n`` drives ``pk_rst_sync``, and every unit
takes ``clk`` and the synchronized reset. ``pk_rst_sync`` samples ``rst_n``
on every edge with no asynchronous clear, so the reset asserts and releases
just after an edge. The top ANDs the AXI engine's ARVALID, AWVALID and
WVALID with ``rst_n`` itself, and no other output changes between edges.
The row buffers, the accumulators and their port multiplexers sit in the
top. The update owns the accumulator
of the slot it works on (``own_upd_acc``) and the cell path owns the other.

8.2 pk_cmap_cell
----------------

The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
tap_valid, tap_first,  1      in    Tap of the top
tap_last
tap_range              12     in
tap_level              16     in
s1_valid, s1_first,    1      out   Tap register, to ``pk_cmap_vis``
s1_last
dec_beat               1      in    Pass this beat on
dec_load               1      in    Load the group's decisions
dec_valid              1      in    Return valid for the group
dec_acc                1      in    Group accumulated
dec_acc_first          1      in    First accumulated group of its visit
dec_buf                2      in    Row buffer of the visit
dec_acc_sel            1      in    Accumulator of the visit
dec_rs                 3      in    RS
dec_offset             16     in    OFFSET
cell_rd_en             1      out   Row buffer read
cell_rd_buf            2      out
cell_rd_addr           8      out   Word j >> 2
buf_rdata              192    in    Read data of the three buffers
cell_acc_en            1      out   Accumulator access
cell_acc_we            1      out
cell_acc_sel           1      out
cell_acc_addr          10     out   Map cell j
cell_acc_wdata         24     out   Sum
acc_rdata              48     in    Read data of the two accumulators
cell_acc_busy          2      out   Accumulator in use by stages t+2 .. t+6
map_valid              1      out   Return of the top
map_threshold          16     out
=====================  =====  ====  =========================================

8.3 pk_cmap_vis
---------------

The ports are listed in the table below. The ``grp_*`` outputs are probes
read by the testbench.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
tap_*                  --     in    Tap group fields of the top
s1_valid, s1_first,    1      in    Tap register
s1_last
csr_*                  --     in    Configuration, ENABLE and the CLEAR pulse
dec_*                  --     out   Group decisions (8.2)
cnt_clear              1      out   Clear every count
cnt_look_bin           10     out   Bin of the group at its first cell
cnt_look_valid         1      in    Its count valid bit
cnt_rd_en, cnt_rd_bin  --     out   Count read of the row engine
cnt_rd_ready           1      in    Read taken in this cycle
cnt_rd_count           8      in    Count, one cycle after the read
axi_axcache            4      out   Attributes of the latest accepted group
axi_axprot             3      out
rd_cmd_valid           1      out   Row read command
rd_cmd_ready           1      in
rd_cmd_addr            32     out   BASE + 2,048 b
rd_cmd_beats           9      out   ceil(n/4)
rd_cmd_bin             10     out
rd_done, rd_done_err   1      in    Row read ended, with an error
wr_done                1      in    Row write ended
own_fill_buf           2      out   Buffer filled by read beats
own_upd_run            1      in    Update running
own_upd_buf            2      in    Buffer of the update
own_wout_buf           2      in    Buffer of the write in flight
upd_done, upd_enters   1      in    Update ended, and enters its count
upd_bin                10     in
upd_newcnt             8      in
slot_valid             2      in    Slot state (8.4)
slot_buf_valid         2      in
slot_buf               4      in
slot_bin               20     in
slot_head              1      in
slot_stale             2      in    Slot from before a clear
slot_alloc             1      in    Allocation for a slot in this cycle
slot_alloc_bin         10     in
slot_alloc_blank       1      in    Its visit took count 0
slot_alloc_stale       1      in    It is from before a clear
wq_have, wq_bin        --     in    Queued write
wf_have, wf_bin        --     in    Write in flight
wr_kill                1      in    Write error, clear the count
end_valid              1      out   Visit handed to a slot
end_acc                1      out   Its accumulator
end_ready              1      out   Its row is complete or read in error
end_cnt_valid          1      out   It took a count
end_cnt                8      out
end_buf_valid          1      out   It holds a buffer
end_buf                2      out
end_bin                10     out
end_groups             8      out   g
end_k                  3      out   K at the end of the visit
end_cells              11     out   n
end_base               20     out   BASE[31:12]
vis_clear              1      out   CLEAR or a geometry change applies
buf_full, buf_err,     4      out   Buffer table bits
buf_need, buf_wr
buf_eng                4      out   Buffer owned by the row engine
buf_cnt                32     out   Buffer counts
alloc_any              1      out   A buffer is free
alloc_idx              2      out   The buffer to allocate
ev_*                   1      out   Group events at t + 6
st_enabled, st_visit,  1      out   STATUS sources
st_row_busy
grp_*                  --     out   Group decisions, one cycle after them
=====================  =====  ====  =========================================

8.4 pk_cmap_slot
----------------

The ports are listed in the table below. The ``vis_*`` outputs other than
``vis_clear`` are probes read by the testbench.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
end_*, vis_clear       --     in    Visit hand-off and clear (8.3)
buf_*, alloc_*         --     in    Buffer table (8.3)
cell_acc_busy          2      in    Cell path still writes an accumulator
slot_valid             2      out   Slot holds an ended visit
slot_buf_valid         2      out   Slot holds a buffer
slot_buf               4      out
slot_bin               20     out
slot_head              1      out   Older slot
slot_stale             2      out   Slot from before a clear
slot_alloc             1      out   Take a free buffer for a slot
slot_alloc_bin         10     out
slot_alloc_blank       1      out   Its visit took count 0
slot_alloc_stale       1      out   It is from before a clear
upd_start              1      out   Start the update
upd_cells              11     out   n
upd_groups             8      out   g
upd_k                  3      out   K
upd_count              8      out   c
upd_done               1      in    Update ended
own_upd_run            1      out   Update running
own_upd_buf            2      out
own_upd_acc            1      out
upd_bin                10     out
upd_enters             1      out   Enter the new count in this cycle
upd_newcnt             8      out   min(c + 1, 255)
zero_en                1      out   Padding-zero write at the update start
zero_buf               2      out
zero_addr              8      out   Word (n - 1) >> 2
wr_cmd_valid           1      out   Row write command
wr_cmd_ready           1      in
wr_cmd_addr            32     out
wr_cmd_beats           9      out
wr_cmd_bin             10     out
wr_done, wr_done_err   1      in    Row write ended, with an error
wq_have, wq_bin        --     out   Queued write
wf_have, wf_bin        --     out   Write in flight
own_wout_buf           2      out   Its buffer
wr_kill                1      out   Clear the count of ``wf_bin``
st_upd_busy            1      out   STATUS bit 2 source
vis_event              1      out   An update started, one cycle after
vis_bin, vis_groups,   --     out   Its bin, g and read error
vis_read_err
=====================  =====  ====  =========================================

8.5 pk_cmap_cnt
---------------

The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
cnt_clear              1      in    Clear every count
cnt_look_bin           10     in    Valid bit lookup, combinational
cnt_look_valid         1      out
cnt_rd_en              1      in    Count read
cnt_rd_bin             10     in
cnt_rd_ready           1      out   Low while the RAM is written
cnt_rd_count           8      out   Count, 0 when the bit was clear
cnt_set_en             1      in    ``upd_enters``
cnt_set_bin            10     in
cnt_set_count          8      in
cnt_kill_en            1      in    ``wr_kill``
cnt_kill_bin           10     in
=====================  =====  ====  =========================================

8.6 pk_cmap_upd and pk_cmap_div
-------------------------------

The ports of ``pk_cmap_upd`` are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
upd_start              1      in    Start, with the row parameters
upd_cells              11     in    n
upd_groups             8      in    g
upd_k                  3      in    K
upd_count              8      in    c
upd_busy               1      out   Update running
upd_done               1      out   Last word written, one cycle pulse
acc_rd_en              1      out   Accumulator read
acc_rd_addr            10     out
acc_rd_data            24     in
acc_wr_en              1      out   Accumulator clear
acc_wr_addr            10     out
acc_wr_data            24     out   Always 0
row_en, row_we         1      out   Row buffer access
row_addr               8      out
row_wdata              64     out
row_rdata              64     in
=====================  =====  ====  =========================================

``pk_cmap_div`` takes ``div_in_valid``, the 24-bit sum, the 8-bit g and a tag
of TAG_W bits (17 in the update), and returns ``div_out_valid``, the 16-bit
mean and the tag nine cycles later.

8.7 pk_cmap_axi
---------------

The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
axcache, axprot        --     in    Sampled at each command
axi_busy               1      out   A row read or write in progress
rd_cmd_*               --     --    Row read command (8.3)
rd_beat_valid          1      out   Read beat to the buffer
rd_beat_data           64     out
rd_beat_index          8      out   Word of the row
rd_done                1      out   Row read ended
rd_done_bin            10     out
rd_done_err            1      out   Some beat was not OKAY
wr_cmd_*               --     --    Row write command (8.4)
wr_fetch_valid         1      out   Beat fetch from the buffer
wr_fetch_index         8      out
wr_fetch_ready         1      in    Low when the cell path reads the buffer
wr_fetch_data          64     in    Fetched word, one cycle later
wr_done                1      out   Row write ended
wr_done_bin            10     out
wr_done_err            1      out   Some response was not OKAY
m_axi_*                --     --    AXI4 master of the top
=====================  =====  ====  =========================================

8.8 pk_cmap_csr
---------------

The ports are listed in the table below.

=====================  =====  ====  =========================================
Port                   Width  Dir   Description
=====================  =====  ====  =========================================
APB4 signals           --     --    As the top, ``pready`` low in reset
csr_enable             1      out   CTRL.ENABLE
csr_clear              1      out   CLEAR pulse
csr_base               32     out   BASE
csr_rs, csr_ab         --     out   GEOM
csr_k, csr_learn       --     out   UPDATE
csr_offset             16     out   OFFSET
csr_axcache            4      out   AXI_ATTR
csr_axprot             3      out
st_*                   1      in    STATUS bits 0 to 4
ev_* of 8.3            1      in    Group events
ev_visit               1      in    ``upd_start``
ev_row_written         1      in    ``wr_done``
ev_read_err            1      in    ``rd_done`` with an error
ev_write_err           1      in    ``wr_done`` with an error
irq                    1      out   Interrupt
=====================  =====  ====  =========================================

9 Assertions
============

The bound checkers assert the AXI4 rules of the interface specification,
Section 9, on every channel: stable valid and payload, lengths, sizes and
4 KiB boundaries, WLAST and RLAST positions, full strobes, at most 4 bursts
outstanding each way, no W beat ahead of its burst's address, and valids
low while ``rst_n`` is low, in reset and in the two cycles after it. They
also assert that no row
read is issued while a write or the update of its bin is outstanding, that
one row write is in flight at a time, that every row buffer has at most one
user per cycle apart from the refused fetch, that the cell path never reads
a buffer while it is filled or rewritten and never writes an accumulator
that the update owns, and that an update starts only on a complete row with
its buffer free and its accumulator written. An ended visit of count 0 must
not wait for its row once it holds a buffer, and the open visit's buffer
must keep its tag until the visit is dropped. In the update they check that
each row word is read once and written once, that nothing past ceil(n/4) or
past n is touched, that every accumulator entry is cleared after its read,
and that the rate is at least one map cell per 4 cycles. On the cell path
they check that the return answers a tap beat PK_CMAP_LAT cycles earlier,
that its validity never changes within a group and matches the group's
decision, that an invalid return carries 0, and that no group is left
unmapped while its row was complete at its first cell.

10 Open points
==============

* CNT_FLAGGED counts every accepted group with SHORT or lost input, oversize
  ones included. The reference model counts an oversize group only as
  oversize.
