.. ============================================================================
.. constants.rst : detection and censoring constants, statistical acceptance
.. ============================================================================

=======================================
Papakura-CFAR Detection Constants
=======================================

The censoring tables (alpha_k, c_k), the detection tables (gamma_d, g_d) and
the scalar offsets are set by Monte Carlo on the exact integer arithmetic of
the detector arithmetic document, so that the block meets a false-alarm
probability Pfa = 1e-3 and a false-censoring probability Pfc = 1e-2 in
homogeneous clutter. The generator is ``dv/model/mc_constants.py``, and its
register-load files are kept in ``dv/tests/cases/constants/``. All figures
below are for M = 1.

1 Clutter points
================

Every shape parameter describes the amplitude A = \|I + jQ\| of one cell,
which is the output of the linear envelope detector in the thesis (section
4.2). A cell is generated as A from the law below and a uniform phase phi,
with I = round(A cos phi) and Q = round(A sin phi), both saturated to 18
bits. The scale keeps the 1e-10 upper quantile of A below 2^17, so
saturation is negligible and the lowest cells remain far above the
rounding step. The points are listed in the table below.

==========  ===========================  ============  ============================
Point       Amplitude law                Scale         Log2 level of the power
==========  ===========================  ============  ============================
logn0355    lognormal, sigma 0.355       median 8192   normal, deviation 1.02
logn0700    lognormal, sigma 0.7         median 1024   normal, deviation 2.02
weib1500    Weibull, shape beta 1.5      b 12000       Gumbel (minimum), scale 1.92
weib3000    Weibull, shape beta 3        b 32768       Gumbel (minimum), scale 0.96
gauss       Rayleigh (complex Gaussian)  sigma 16384   exponential power
==========  ===========================  ============  ============================

Here ln A is normal with deviation sigma, and P(A > a) = exp(-(a/b)^beta)
for Weibull. The power law of the same cells is lognormal with 2 sigma and
Weibull with beta/2, which are the values to give the case generator's
clutter functions because they take the shape of the power.

2 Probabilities set and measured
================================

2.1 False alarm
---------------

A false alarm is ``dec_hit`` set for a cell under test in homogeneous
clutter with no target. The detection tables are set so that
P(hit | reported depth d) = Pfa for every depth d of each row, the
probability being conditional on the depth that the block reports for that
cell. The overall Pfa of a row is therefore also Pfa.

2.2 False censoring
-------------------

A cell is falsely censored when its reported depth d is below the window
size n of its row (n = N in the full row, n = K at an edge). The measured
quantity is P(d < n) in homogeneous clutter, and the censoring tables set it
to Pfc = 1e-2 in every mode, direction and row. The tables spread it over
the depths in the order the priority visits them, as follows.

* Forward. The tests are visited from k = p_e upwards and the first set
  test gives d = k. The constants are chosen in that order so that
  P(d = k) = Pfc/(n - p_e) for every k from p_e to n-1.
* Backward. Every test takes its reference from the p_e lowest levels.
  The first test visited is k = n-1, and d < n exactly when t_(n-1) is
  set, so the last table entry alone sets P(d < n) = Pfc. Every other test
  is given the same homogeneous error probability, P(t_k set) = Pfc, which
  is the rule of the thesis (sections 4.2.3 and 4.3.4). These entries only
  decide how deep a false censoring goes.

Spreading the backward depths equally would need tests at low depths that
are set in most homogeneous windows, so a single interferer would then
censor far too deep.

3 Monte Carlo method
====================

3.1 Windows
-----------

For each (N, p), clutter point and row, one million independent homogeneous
windows of n cells are drawn, converted to levels by the converter
arithmetic and sorted. The tests and thresholds are evaluated on the sorted
levels and their prefix sums with the integer formulas of the detector
arithmetic document. For every depth k the test is written as
t_k = (constant_k < q_k), with j = k forward and j = p_e backward, and q_k
the gap X(k+1) - X(j) for ACOSD and
ceil(4096 D_k^2 / (j S2(j) - S1(j)^2)) for D_k > 0 for ACCAD, so each entry
is the integer whose count of set tests is nearest its target.

3.2 Detection factors
---------------------

The CUT is independent of its window, so the hit probability of one window
is F(T) = P(level of P0 > T). F is computed for every code T from the
amplitude law at the smallest power whose level exceeds T, found by
bisection over the exact converter. The hit probability at depth d is the
mean of F(T) over the windows whose depth is d, which is far more precise
than counting hits. The gain is the integer, found by bisection, whose
probability is nearest Pfa.

Forward depths below n hold about 1/(n - p_e) percent of the windows (800 to
2,500 each), and their P(hit | d) is known to about 10 percent. A backward
depth below n-1 that fewer than 400 windows reach is too rare to calibrate.
Its gain is set instead so that the threshold on the d lowest of all
windows, without regard to the tests, gives Pfa. Such depths occur in fewer
than 4e-4 of homogeneous cells each.

Conditional calibration gives higher gains at the forward depths below n
than a window of d clean cells would need. In homogeneous clutter these
depths are reached only when the kept cells are unusually tight.

3.3 Seeds and run time
----------------------

The seeds are NumPy ``SeedSequence`` values. The calibration uses entropy 1
with spawn key (N, p, clutter index, row), the clutter index being the
order of the table in section 1 and the row 0 for full and 1 for edge. The
acceptance uses entropy 2 with the point index of section 6 as spawn key.
``make constants STATS_JOBS=3`` takes about two minutes for the whole set,
and each (N, p), point and row is cached in the build tree under a digest of
the generator and model source. The generator then compares its vectorised
depth and threshold with the reference model on 3,000 fresh windows per
table (192,000 in all) and stops on any difference.

4 Gaussian noise and the OS closed form
=======================================

With complex Gaussian I and Q the power is exponential with mean mu. Let
X(k) be the k-th smallest of n powers and the threshold a X(k). Then
P(P0 > a X(k) | X(k)) = exp(-a X(k)/mu), and X(k)/mu is a sum of
independent exponentials of means 1/(n-i), i = 0 .. k-1, so

   Pfa = prod over i = 0 .. k-1 of (n - i) / (n - i + a), with a = 2^(o/1024)

for an OS offset o in Q6.10 on the level of X(k). The OS offset is the
integer nearest the root of Pfa = 1e-3. Because levels are integer codes, a
hit needs the true log difference to exceed o by about half a code, which
lowers Pfa by about 0.2 percent, far below the 7 percent standard error of
the acceptance. The Monte Carlo check agrees with the closed form within
0.5 percent. CA, GO
and SO offsets are found as in section 3.2 with T the mean (or the greater or
smaller subwindow mean) plus the offset. The offsets are given in the table
below, with the OS closed form and its Monte Carlo check (one million
windows, standard error 2e-6 to 5e-6).

=======  ====  ==  =====  =====  =====  =====  ==========  ==========
(N, p)   Row   k   CA     GO     SO     OS     OS closed   OS by MC
=======  ====  ==  =====  =====  =====  =====  ==========  ==========
(24,16)  full  18  4004   3737   4503   2766   0.999e-3    0.997e-3
(24,16)  edge  9   4301   4301   4301   3157   1.000e-3    1.002e-3
(36,24)  full  27  3906   3689   4276   2635   1.002e-3    0.997e-3
(36,24)  edge  14  4104   4104   4104   2773   1.000e-3    0.996e-3
=======  ====  ==  =====  =====  =====  =====  ==========  ==========

5 Register-load files
=====================

Every file in ``dv/tests/cases/constants/`` is a list of APB writes in the
apb.txt format of the testbench (``W <addr> <data> 0``). Its first line
names the command that generated it. A file writes DET_CFG (mode,
direction, G = 2, N, p and kos = 3N/4), INTEG = 1 and the table entries the
configuration uses: CEN_FULL[k] for k = p .. N-1, THR_FULL[d] for
d = p .. N, CEN_EDGE[k] for k = p_e .. K-1 and THR_EDGE[d] for
d = p_e .. K. A COMMIT write must follow. The files are named
``<mode>_<dir>_n<N>p<p>_<point>.txt``, and ``os_n<N>p<p>_gauss.txt``
holds the four offsets of both rows in OS mode.

The main entries of the full row are given in the table below, in real
units (log2 units for alpha, plain factors for the others). Both thresholds
are location-scale equivariant on the levels, so gamma_d, g_d and c_k depend
on the family (normal or Gumbel levels) but not on the shape or scale
within it. The ACOSD offsets alpha_k grow with the spread of the levels.

=======  ========  =======  =======  ===============  ===============
(N, p)   Point     gamma_N  g_N      alpha_(N-1) F/B  c_(N-1) F/B
=======  ========  =======  =======  ===============  ===============
(24,16)  logn0355  1.465    3.633    2.398 / 3.077    24.32 / 55.54
(24,16)  logn0700  1.465    3.633    4.739 / 6.082    24.18 / 55.52
(24,16)  weib1500  1.226    2.443    2.693 / 4.208     9.75 / 21.09
(24,16)  weib3000  1.227    2.444    1.349 / 2.106     9.71 / 21.06
(36,24)  logn0355  1.350    3.433    2.376 / 3.169    22.93 / 50.02
(36,24)  logn0700  1.350    3.432    4.685 / 6.248    23.07 / 50.13
(36,24)  weib1500  1.160    2.280    2.532 / 4.176     8.63 / 17.50
(36,24)  weib3000  1.160    2.280    1.264 / 2.089     8.61 / 17.47
=======  ========  =======  =======  ===============  ===============

``make constants-check`` regenerates every file into the build tree and
compares it with the committed one, and ``make constants`` rewrites them.

6 Statistical acceptance
========================

6.1 Runs
--------

``make stats`` measures every point with the committed files. A point is one
register-load file: (24, 16) and (36, 24), the four clutter points, ACOSD and
ACCAD, forward and backward (32 points, in that nesting order, then the two
OS points in Gaussian noise). Each runs 204 sweeps of L = 1,024 cells of
homogeneous clutter with no target at G = 2, which gives 203,184 full-row
cells at N = 24 and 200,736 at N = 36, and 5,712 and 8,160 edge cells. A
cell is in the full row when r >= G + K and r <= L - 1 - G - K. Full-row
and edge cells are counted apart, and the acceptance is on the full row.

The pass criteria are given in the table below. A point with fewer than
200,000 full-row cells fails.

==============  ===============================================================
Points          Pass criterion (full row)
==============  ===============================================================
ACOSD, ACCAD    0.7e-3 <= Pfa <= 1.4e-3 and 0.6e-2 <= P(d < N) <= 1.6e-2
OS, Gaussian    \|Pfa - Pfa_closed\| <= 3 sqrt(Pfa_closed (1 - Pfa_closed) / cells)
==============  ===============================================================

``make stats-model`` runs the reference model on the same I/Q and writes
its decisions in the expected-decision format. ``make stats-rtl`` writes a
test-case folder per point, runs the top-level testbench on the RTL with
``+declog=FILE`` and analyses the decisions the testbench logs. The
testbench compares every decision field by field with the expected ones,
so when it writes no log, a run that passes with every decision seen is
analysed on its expected decisions, which are then the RTL's own. The two
reports are ``build/stats/model/report.txt`` and
``build/stats/rtl/report.txt``, and a point that is not run counts as a
failure.

6.2 Results
-----------

The results are given in the table below, for the full row. Every point
passes. ``make stats-model`` and ``make stats-rtl`` gave the same figures,
the latter from the decision logs of the simulator runs, in which the
testbench also matched all 208,896 decisions of every point with the
model's.

==========================  ====  ==========  ==========
Point                       Hits  Pfa         P(d < N)
==========================  ====  ==========  ==========
acosd_fwd_n24p16_logn0355   185   0.911e-3    0.945e-2
acosd_bwd_n24p16_logn0355   188   0.925e-3    1.096e-2
accad_fwd_n24p16_logn0355   213   1.048e-3    1.037e-2
accad_bwd_n24p16_logn0355   202   0.994e-3    0.917e-2
acosd_fwd_n24p16_logn0700   200   0.984e-3    0.993e-2
acosd_bwd_n24p16_logn0700   203   0.999e-3    0.903e-2
accad_fwd_n24p16_logn0700   218   1.073e-3    1.047e-2
accad_bwd_n24p16_logn0700   232   1.142e-3    1.090e-2
acosd_fwd_n24p16_weib1500   198   0.975e-3    0.978e-2
acosd_bwd_n24p16_weib1500   208   1.024e-3    0.938e-2
accad_fwd_n24p16_weib1500   184   0.906e-3    0.998e-2
accad_bwd_n24p16_weib1500   207   1.019e-3    0.987e-2
acosd_fwd_n24p16_weib3000   213   1.048e-3    0.922e-2
acosd_bwd_n24p16_weib3000   206   1.014e-3    0.905e-2
accad_fwd_n24p16_weib3000   220   1.083e-3    1.061e-2
accad_bwd_n24p16_weib3000   179   0.881e-3    0.980e-2
acosd_fwd_n36p24_logn0355   195   0.971e-3    1.127e-2
acosd_bwd_n36p24_logn0355   214   1.066e-3    1.013e-2
accad_fwd_n36p24_logn0355   189   0.942e-3    0.994e-2
accad_bwd_n36p24_logn0355   193   0.962e-3    0.841e-2
acosd_fwd_n36p24_logn0700   224   1.116e-3    1.054e-2
acosd_bwd_n36p24_logn0700   209   1.041e-3    0.949e-2
accad_fwd_n36p24_logn0700   194   0.966e-3    1.153e-2
accad_bwd_n36p24_logn0700   230   1.146e-3    1.022e-2
acosd_fwd_n36p24_weib1500   196   0.976e-3    1.085e-2
acosd_bwd_n36p24_weib1500   209   1.041e-3    1.086e-2
accad_fwd_n36p24_weib1500   172   0.857e-3    1.014e-2
accad_bwd_n36p24_weib1500   214   1.066e-3    1.003e-2
acosd_fwd_n36p24_weib3000   185   0.922e-3    1.098e-2
acosd_bwd_n36p24_weib3000   223   1.111e-3    0.951e-2
accad_fwd_n36p24_weib3000   207   1.031e-3    1.019e-2
accad_bwd_n36p24_weib3000   201   1.001e-3    1.068e-2
os_n24p16_gauss             210   1.034e-3    closed 0.999e-3, +0.49 SE
os_n36p24_gauss             184   0.917e-3    closed 1.002e-3, -1.21 SE
==========================  ====  ==========  ==========

Edge cells, at about 6,000 to 8,000 per point, give 0 to 16 hits and edge
false censoring between 0.5e-2 and 1.4e-2. They are reported but too few to
accept on.
