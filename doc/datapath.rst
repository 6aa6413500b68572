.. ============================================================================
.. datapath.rst : detector arithmetic, bit for bit
.. ============================================================================

==================================
Papakura-CFAR Detector Arithmetic
==================================

This section defines every value on the decision and report ports as integer
arithmetic. The reference model implements exactly these formulas, so the
design and the model agree bit for bit. Division ``a / b`` below is the real
quotient, and ``floor`` makes it an integer. ``sat(v)`` is ``min(v, 65535)``
for the non-negative values that occur here.

1 Power and integration
=======================

I and Q are 18-bit two's-complement values. The cell power is
P = I*I + Q*Q, at most 2^35, held in 36 bits. The first sweep of a group
writes P, and each later sweep adds P to the stored value, saturating at
2^36 - 1. A cell that no sweep of the group wrote has power 0.

2 Level
=======

The level of an integrated power P is an unsigned Q6.10 value (1024 codes per
octave), computed as follows.

1. If P = 0 the level is 0 (the floor code).
2. e = floor(log2 P), from 0 to 35.
3. x = (P * 2^(35 - e)) mod 2^35, the 35-bit fraction of the normalised
   value.
4. s = floor(x / 2^29), the segment (0 .. 63), and
   u = floor(x / 2^19) mod 1024, the interpolation fraction.
5. B[i] = floor(16384 * log2(1 + i/64) + 1/2) for i = 0 .. 64. B[0] = 0 and
   B[64] = 16384. The RTL holds these 65 values as constants.
6. f = B[s] + floor(((B[s+1] - B[s]) * u + 512) / 1024).
7. level = 1024 * e + floor((f + 8) / 16).

The largest level is 36864. The converter's error against double-precision
1024 * log2 P is below 0.7 codes (0.0007 log2 units) over the whole 36-bit
range.

3 Window
========

N is even, K = N/2 and G is the guard count. For the cell under test (CUT) r
of a sweep of length L, the leading subwindow is cells r-G-K .. r-G-1 and the
lagging subwindow is cells r+G+1 .. r+G+K. A subwindow is in use when all its
cells lie in 0 .. L-1. When both are in use the window has n = N cells and
the full constant row applies. Otherwise the one complete subwindow is used
alone, n = K, and the edge row applies. X(1) <= X(2) <= .. <= X(n) are the
levels of the window in use in ascending order. S1(j) and S2(j) are the sums
of X(1) .. X(j) and of their squares, T1 = S1(n) and T2 = S2(n). SL and SG
are the sums of the leading and the lagging subwindow.

The edge row uses its own scalar constants and tables, the censoring start
p_e = ceil(p/2) and the OS rank k_e = ceil(kos/2). In the full row p_e = p
and k_e = kos.

4 Constants
===========

The constant formats are given in the table below.

===================  ========  ================  ===========================
Constant             Width     Format            Use
===================  ========  ================  ===========================
CA, GO, SO, OS       16        unsigned Q6.10    added to the mean or X(k_e)
offsets
C0                   16        unsigned Q6.10    excision threshold offset
gamma_D              16        unsigned Q6.10    excision detection offset
alpha_k              16        unsigned Q6.10    ACOSD censoring offset,
                                                 table entry bits 15..0
c_k                  20        unsigned Q8.12    ACCAD censoring constant
gamma_d              20        unsigned Q8.12    ACOSD threshold factor
g_d                  20        unsigned Q8.12    ACCAD threshold factor
R[j]                 21        unsigned Q1.20    reciprocal, fixed in RTL
===================  ========  ================  ===========================

The reciprocal table is R[j] = floor(2^20 / j + 1/2) for j = 1 .. 48, and
mean(S, j) = floor((S * R[j] + 2^19) / 2^20).

5 Censoring
===========

In ACOSD and ACCAD the test t_k is evaluated for every depth k from p_e to
n-1, with the table entry of depth k from the row in use. Each test compares
X(k+1) with a reference formed from the j lowest levels. In forward
censoring j = k, and in backward censoring j = p_e for every depth, so that
interferers above X(p_e) cannot hide one another.

=======  ===================================================================
Mode     t_k
=======  ===================================================================
ACOSD    X(k+1) > X(j) + alpha_k
ACCAD    D_k > 0 and D_k * D_k * 4096 > c_k * (j * S2(j) - S1(j) * S1(j)),
         with D_k = j * X(k+1) - S1(j) as a signed integer
=======  ===================================================================

The censoring depth d is chosen by the direction.

* Forward: d is the smallest k with t_k set, or n when no test is set.
* Backward: d is one more than the largest k with t_k clear, or p_e when
  every test is set.

6 Thresholds
============

The threshold T of each mode is given in the table below. Every result is
saturated with ``sat``.

========  ==================================================================
Mode      T
========  ==================================================================
CA        mean(T1, n) + off_ca
GO        max(mean(SL, K), mean(SG, K)) + off_go, or the in-use mean alone
SO        min(mean(SL, K), mean(SG, K)) + off_so, or the in-use mean alone
OS        X(k_e) + off_os
ACOSD     X(1) + floor((gamma_d * (X(d) - X(1)) + 2048) / 4096)
ACCAD     mean(S1(d) + floor((g_d * isqrt(d * S2(d) - S1(d)^2) + 2048) / 4096),
          d), with isqrt(v) = floor(sqrt(v))
EXC       Section 7
========  ==================================================================

The reported depth is d in ACOSD and ACCAD, n in CA, GO, SO and OS, and the
kept count in excision.

With the clutter map return (valid bit v and threshold M_T of the cell) and
DET_CFG.CMAP_MODE c, the threshold used is

* T_u = M_T and MAP = 1 when v = 1 and either c = 2, or c = 1 and M_T > T,
* T_u = T and MAP = 0 otherwise, which includes every cell with c = 0.

The decision is hit = X0 > T_u, where X0 is the CUT's level, and T_u is the
threshold reported. M_T is used as given, without saturation or rounding.

7 Excision
==========

Excision keeps a state V (the last greater mean), the last threshold T and a
disable flag. Excision is disabled for the first CUT of a sweep and for the
CUT after a wholly excised one. For every other CUT the excision threshold is
B = V + C0, computed without saturation, and a reference cell is kept when its
level is at most B. When excision is disabled every cell is kept.

For each in-use subwindow w, c_w is its kept count and s_w the sum of its
kept levels. When some in-use subwindow has c_w = 0 it is wholly excised. T
and V keep their previous values and excision is disabled for the next CUT.
Otherwise V = max of mean(s_w, c_w) over the in-use subwindows and
T = sat(V + gamma_D). The reported depth is the sum of c_w over the in-use
subwindows in both cases.

The adaptive excision processor of the paper (Adaptive CFAR Processor For
Nonhomogeneous Environments, sections II and V) takes a log amplifier of each
pulse's square-law power, z = a log10(x) + b with a = 0.8, and sums M pulses.
A power ratio s therefore moves its integrated sample by a M log10(s), and
moves the level of this block by 1024 log2(s). The paper's C0 maps to the
block's code as round(1024 C0 / (a M log10 2)), which gives 1196 for
C0 = 2.25 at M = 8 and 797 for C0 = 3.00 at M = 16. Because the paper sums
logs and the block takes the log of summed power, the two excise at the same
ratio only on average, and the paper's detection figures are not expected
to carry over exactly.

7.1 Clutter edge
----------------

As the CUT approaches a rising clutter edge, clutter cells enter the lagging
subwindow first. B follows V, which is still the mean of clear cells, so the
clutter cells above B are excised and T stays set by clear cells. For the CUT
just before the edge the lagging subwindow holds only clutter. When all of its
cells lie above B, it is wholly excised, T is held and excision is disabled
for the first clutter CUT. That CUT then takes the plain greater mean, which
is the clutter mean.

The rules disable excision only after a wholly excised subwindow. When one or
more clutter cells of that lagging subwindow lie at or below B, the subwindow
is only partly excised and excision stays enabled at the first clutter CUT.
Its lagging subwindow then keeps only the clutter cells below B, whose mean
lies near the clear level. T is therefore set from clear-side levels while
the CUT itself is a clutter cell, and the false-alarm rate rises at the edge
cell and the few cells after it. This lasts until a wholly excised subwindow
disables excision or the kept cells lift V to the clutter level.

The table below gives the model's figures at the first clutter cell for the
paper's 5 dB edge at both design points (C0 codes 1196 and 797, gamma_D codes
1446 and 1027). They come from ``dv/model/edge_far.py trace`` with
``--point k4m8 --sweeps 40000`` and ``--point k10m16 --sweeps 20000``, which
use the same sweeps as the ``model`` action of the script. The GO rates come
from that ``model`` action.

==========================================  ==============  ===============
Item                                        K = 4, M = 8    K = 10, M = 16
==========================================  ==============  ===============
Sweeps                                      40,000          20,000
Sweeps with excision disabled at the CUT    21,917          18,581
False-alarm rate, excision disabled         2.1e-3          1.8e-3
Sweeps with excision enabled at the CUT     18,083          1,419
False-alarm rate, excision enabled          6.0e-2          2.2e-1
False-alarm rate, one lagging cell kept     4.2e-1          7.5e-1
False-alarm rate, all sweeps                2.8e-2          1.7e-2
False-alarm rate of GO, all sweeps          5.4e-3          2.4e-3
==========================================  ==============  ===============

The sweeps with excision enabled at the edge cell give 1,077 of its 1,124
false alarms at K = 4 and 310 of 343 at K = 10. The table below follows
sweep 0 of the K = 4 run, whose edge cell (48) falsely alarms. Clutter cell
50 has level 24296, close to the clear mean. It stays below B and is the only
lagging cell kept for CUTs 47 to 49, so V and T keep clear-side values while
the clutter CUTs 48 and 49 exceed T. CUT 50 finds its lagging subwindow
wholly excised and holds T, and CUT 51 takes the plain greater mean.

======  =========  ======  ======  ======  ======  ======  ======  ======  ===
Offset  Excision   Kept    Mean    Mean    V       B       T       X0      Hit
                   lead,   lead    lag
                   lag
======  =========  ======  ======  ======  ======  ======  ======  ======  ===
-2      enabled    4, 2    24363   24405   24405   25735   25851   23626   0
-1      enabled    4, 1    24289   24296   24296   25601   25742   24514   0
0       enabled    4, 1    24268   24296   24296   25492   25742   26736   1
1       enabled    3, 1    23935   24296   24296   25492   25742   26812   1
2       enabled    2, 0    24070   none    24296   25492   25742   24296   0
3       disabled   4, 4    25590   26653   26653   none    28099   27198   0
======  =========  ======  ======  ======  ======  ======  ======  ======  ===

The model follows the rules of section 7, and ``make edge-far`` checks
every RTL decision against the model. The raised rate at the edge is
therefore what the specified algorithm does, not a departure from it. The
paper (Adaptive CFAR Processor For Nonhomogeneous Environments, section VII)
expects the clutter subwindow to be wholly excised at the edge with a high
probability, which at K = 4, M = 8 holds for 55% of the sweeps.
