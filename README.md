# Papakura-CFAR

Papakura-CFAR holds three blocks for one receiver channel of a coastal and
marine surveillance radar. The detector `pk_cfar` is an automatic-censoring
CFAR detector. It integrates up to 16 sweeps of pulse-compressed I/Q
noncoherently, converts every range cell to a log2 level, and gives one
decision per range cell at a fixed latency, with detection and summary
reports on an AXI4-Stream port. The plot extractor `pk_plx` takes those
reports and forms range-azimuth plots with split and merge, one record per
target. The clutter map `pk_cmap` keeps a scan-to-scan clutter level for
every range-azimuth map cell in external memory and returns a second
threshold to the detector for every cell. All three are Verilog-2005 for one
80 MHz clock on IHP SG13G2, and each has its own top, file list,
specification and tests.

The detector is at release 1.2, which takes the backward censoring tests
against the lowest levels of the window as the thesis defines them, and the
plot extractor at release 1.1. The clutter map is complete in function and
tested, with the closure items it misses given in its known issues. Each
block samples its reset on the clock, so every output changes only at a
clock edge, and one block can be reset alone while its neighbours run.

## Detector (pk_cfar), release 1.2

```
 s_axis (I/Q, header) --> pk_ing --[bank 0 | bank 1]--> pk_win --> pk_rank --> pk_cen --> pk_thr --> pk_rpt --> m_axis (reports)
 trig, timebase ------------^                              |          |  \                   ^         \-> dec_* (decisions)
                                                           |          |   \-----> pk_exc ----/
 APB4 <--> pk_csr (configuration, tables, status, counters) ----- to every unit ---------------------------------> irq
                                          pk_win_tap --> tap_* (to pk_cmap)     map_valid, map_threshold (from pk_cmap) --> pk_thr
```

### Features

- Up to 4,096 range cells per sweep, 1 to 16 sweeps integrated with
  saturation, and a ping-pong sweep buffer in SRAM macros.
- Reference windows of 8 to 48 cells with 0 to 4 guard cells, and an edge
  row of constants near the sweep ends where only one subwindow fits.
- CA, GO, SO and OS detection, forward and backward automatic censoring by
  order statistic (ACOSD) and by cell averaging (ACCAD), and adaptive
  excision greater-of detection. Backward tests take their reference from
  the p lowest levels, so several strong interferers are censored together.
- One decision every 8 cycles in every mode, at one fixed latency.
- Detection and summary records with range, trigger time, azimuth, level,
  threshold and depth. Report backpressure never stalls detection, and
  overflow is counted and flagged per sweep.
- APB4 registers with a shadow set that takes effect at a group boundary,
  counters, a depth histogram with a hold bit, and an interrupt.
- A cell tap and a map-threshold return for the clutter map. DET_CFG.CMAP_MODE
  uses the CFAR threshold alone, the greater of the CFAR and map thresholds,
  or the map threshold alone, and the detection record marks a threshold
  taken from the map. A detector without a map ties the return low.

### Timing

The decision latency D, from a cell's read out of the sweep buffer to its
decision on the `dec_*` port, is 61 cycles in every configuration, mode and
censoring depth. A sweep starts 5 cycles after the input beat that completes
its group when the detector is idle, and its prologue is 32 cycles. The
sweep duration from hand-over to the last decision is therefore
8L + 85 cycles for every N, G and mode. The table below gives the figures
for a few configurations.

| N | G | L | D (cycles) | Sweep duration (cycles) |
|---|---|---|---|---|
| 8 to 48 | 0 to 4 | 64 | 61 | 597 |
| 8 to 48 | 0 to 4 | 1,024 | 61 | 8,277 |
| 8 to 48 | 0 to 4 | 4,096 | 61 | 32,853 |

D is the same in every CMAP_MODE, with or without a clutter map attached.
Cell r reaches the tap 42 + 8r cycles after the sweep's hand-over, which is
51 cycles before its decision, and its map return is sampled exactly 6
cycles after the tap beat.

### Measured results

The figures below were measured on the RTL of release 1.2. Each names the
make target that measured it, and each target is the requirements' figure.
The statistical acceptance was run on that RTL before its reset
synchronizer changed, which leaves every decision unchanged.

| Item | Target | Result | Make target |
|---|---|---|---|
| Sweep of 4,096 cells at N = 48, G = 4, completing beat to last decision | 33,000 cycles | 32,858 cycles | `make timing` |
| Completing beat to first decision, every timed case | constant | 98 cycles | `make timing` |
| Decision spacing | 8 cycles | 8 cycles | `make timing` |
| Log2 converter error against double precision | 0.002 log2 units | 0.00055 | `make test-log2` |
| Pfa, 32 censoring points, full row | 0.7e-3 to 1.4e-3 | 0.857e-3 to 1.146e-3 | `make stats` |
| False censoring, 32 censoring points, full row | 0.6e-2 to 1.6e-2 | 0.841e-2 to 1.153e-2 | `make stats` |
| Pfa and false censoring of the edge rows, 32 censoring points, 5,712 or 8,160 cells each | reported | Pfa 0 to 1.96e-3, false censoring 0.560e-2 to 1.397e-2 | `make stats` |
| OS in Gaussian noise against the closed form | within 3 standard errors | +0.49 and -1.21 | `make stats` |
| Backward censoring with six interferers at 35 dB in every window, N = 36, p = 24 | bit for bit against the model | passes, N - d >= 6 in every full window for ACOSD and ACCAD | `make test-top` (`backward_interferers`) |
| Top-level runs with the map return from a testbench responder, every CMAP_MODE, and a fall of `rst_n` between edges with no output changing before the next edge | all pass | 72 of 72 runs, 36 on each simulator | `make test-top` |
| Line and branch coverage of the RTL | 90% | 2,025 of 2,026 lines and 558 of 559 branches (99.8%) over 36 runs, with two exclusions | `make coverage` |
| Test-plan cover points | all hit | 96 of 96 | `make coverage` |
| Detector rows of the mutant table, 40 deliberate test bugs | all killed, at most 2 waived in the whole table | 35 killed, 5 proved equivalent, 0 waived | `make mutants`, `make mutants-equiv` |
| Formal proofs and covers at N = 8 | all decided | all pass, every proof unbounded, the map mode and return free in the pipeline proof | `make formal` |
| Synthesis, slow corner, 12.5 ns | no negative slack | +0.512 ns, 168,513 cells | `make synth` |
| Layout of each unit with the kit's Liberty files, slow and fast corners, the synchronized reset timed with recovery and removal checks | routed, no DRC, no negative slack | all nine units met, least setup slack +0.294 ns (pk_exc, slow), least hold slack +0.161 ns (pk_ing, fast), least recovery +4.379 ns (pk_exc, slow), least removal +0.210 ns (pk_win, fast) | `make pnr` |
| Paths from the synchronized reset through the flops' clear arcs to outputs and unreset registers, each unit, slow and fast corners | no negative slack | all nine met, least setup +0.454 ns (pk_ing, slow), least hold +0.820 ns (pk_win_tap, fast) | `make pnr` |
| Each routed unit against its RTL, no unknown value in its reference | all nine equal | all nine proved | `make pnr` |
| Synthesized netlist on `smoke_ca` from X, tap outputs known after reset | passes | passes | `make gate` |

The formal proofs run at N = 8. The sorter, the sequencer schedule and the
slot-to-decision pipeline are proved for every sweep by induction on a
32-cell buffer. `make formal-no-loss` combines the schedule and pipeline
proofs, which meet at the slot beat, to prove that every cell of a sweep
yields exactly one decision, in range order, with no other decision. Ingest
ownership (by PDR) and integration data (by induction) are proved for every
sweep on an 8-cell buffer, and the report framing, detection FIFO and summary
queue by induction with a 4-record FIFO and a 2-entry summary queue. The CUT
level check, that each slot beat carries the level of the cell read for it,
is proved for every sweep by induction on the same 32-cell buffer, and its
cover reaches a checked CUT in a second sweep and at both end rows.
doc/test_plan.rst gives every proof with its size.

### Known issues

The list below holds every missed target, unmet check, weakness and test
that does not pass, each with its reason.

| Issue | Reason |
|---|---|
| Excision false alarms at the paper's 5 dB clutter edge peak at the first clutter cell, 2.0e-2 against 7.5e-3 for GO at K = 4, M = 8, with about 8e-4 in the clear on both sides (`make edge-far`, 400 sweeps). The model gives 2.8e-2 against 5.4e-3 over 40,000 sweeps, and 1.7e-2 against 2.4e-3 at K = 10, M = 16 over 20,000 sweeps (`dv/model/edge_far.py trace`) | This is what the specified algorithm does. When any clutter cell of the all-clutter lagging subwindow lies at or below B = V + C0 for the CUT before the edge (45% of sweeps at K = 4), that subwindow is not wholly excised, excision stays enabled, and T is set from clear-side levels while the CUT is clutter. doc/datapath.rst, section 7.1, gives the trace. |
| The layout is done unit by unit, never for the whole block | The block has about 168,500 cells, and the requirements allow unit-by-unit layout past 40,000 cells. The kit's own DRC and LVS decks were not run on the unit layouts. |
| The CUT level cover is checked at cycle 328 alone, with the bank data tied to zero | Checking every cycle up to a second sweep takes longer than the 300 s proof timeout. A second sweep of L = 24 reaches its first slot beat at cycle 321 at the earliest, so a schedule longer by 8 cycles would fail the cover. |
| Mutant row M29 is proved equivalent at WIN_MAX = 8 only | At WIN_MAX = 48 the miter did not finish within 600 s. The mutant reads a spare table entry that is tied to 0 at every size. |
| Two coverage items are not reached | The default arm of the commit state case is reached only from a random initial state, and the lost-summary count saturating at 255 needs 255 merged summaries. |
| The statistical acceptance accepts on the full row only | The edge rows get too few cells per point (5,712 and 8,160) to accept on, and their figures are reported by `make stats` without a pass band. |
| A fault that stops simulated time ends only at the mutant run's wall-clock limit | Every unit testbench fails at a cycle limit taken from its stimulus, or at a limit on each wait, and a loop within one time step never reaches that check. No row of the table does so today. |
| Mutant rows M30, M32 and M40 are proved equivalent at reduced sizes | The sorter miters run at DEPTH = 4 and the report miter with queues of 2 entries. That pk_rank never uses the level of an invalid sorter slot (M30) and that the register decode never reads the histogram bins above N_max (M40) is argued from the RTL, outside the miters. |
| Statistics, synthesis, layout, the gate-level run and the edge measurement are outside `make check` | Their run time. Synthesis, layout and the gate-level run were run on release 1.2, the statistics on release 1.2 before its reset change, and the edge measurement on release 1.0, whose excision path release 1.2 leaves unchanged. |
| Backward censoring often goes deeper than the interferers | With the calibrated tables and six interferers at 35 dB, d = N - 6 exactly in about 30% of windows for ACOSD and 70% for ACCAD, and deeper in the rest. The thesis reports about 60% at 25 dB. This is what the specified tests give with constants set for the design Pfc at every step. |
| The censoring unit carries one slot of the walk to test every backward depth against the p_e row | It adds about 2,600 flops, 28% of the unit's area. Delaying only the lanes that the tests need would be smaller. |

## Plot extractor (pk_plx), release 1.1

```
 pk_cfar m_axis --> s_axis --> pk_plx_in --> pk_plx_run --> pk_plx_asc --> pk_plx_fin --> m_axis (plot records)
                                  |                          |   ^  \           ^
                                  |                  [list A | list B] [plot store]
 APB4 <--> pk_plx_csr (configuration, status, counters) --- to every unit ----------------> irq
```

### Features

- Takes the detector's record stream unchanged, with sweep boundaries from
  summaries and from sequence changes, elapsed sweeps across the 16-bit wrap,
  and INCOMPLETE marking of sweeps that lost records.
- Runs of detections in range with a gap of up to GAP_R cells, cut at
  valleys of SPLIT_DROP with hysteresis, at EXT_R cells and at live cut
  boundaries, which keep targets apart for as long as plots lie on both
  sides.
- One streaming association pass per sweep over the ordered list of open
  plots, with merge, ageing over GAP_AZ missed sweeps, azimuth split and an
  EXT_AZ extent limit, for up to PLOT_MAX (256) open plots.
- Range and azimuth centroids rounded exactly to nearest by pipelined
  dividers, five-beat plot records at one plot per 8 cycles, and a close
  queue of PLOT_MAX entries so that the association never waits for the
  plot sink. Drops are counted into the next record.
- APB4 registers with range checks, FLUSH and ENABLE, counters and an
  interrupt.

### Measured results

The figures below were measured on the RTL of release 1.1 at PLOT_MAX = 256
unless stated. Release 1.1 changes only the reset synchronizer in the top,
so the soak figure measured on release 1.0 stands for it, as its row
says. Each names the make target that
measured it.

| Item | Target | Result | Make target |
|---|---|---|---|
| Plot records of every case, bit for bit against the model, both simulators, with a fall of `rst_n` between edges in every reset run | all pass | 220 of 220 runs | `make test-plx` |
| Unit tests of the input, run, association, report and register units | all pass | all pass | `make test-plx-units` |
| Random scenes, 40 further seeds of each of the six themes, Verilator, release 1.0 | all pass | 240 of 240 runs | `make plx-soak PLX_SOAK_SEEDS=40 PLX_SIMS=verilator` |
| Chained scenes behind `pk_cfar` with random sink backpressure, ten scenes and one run with the link held | all pass | all pass | `make test-plx` |
| Flush of PLOT_MAX open plots | at most PLOT_MAX cycles | 128 cycles at PLOT_MAX = 128, 256 at 256 | `make perf-plx` |
| Walk of PLOT_MAX open plots, each with a live boundary above it | one cycle per plot | 142 cycles for 128 plots, 270 for 256, with the pass pipeline | `make perf-plx` |
| Input hold behind the detector against the hold the input FIFO is sized for, 2 PLOT_MAX + 32 | at most 288 cycles (PLOT_MAX = 128), 544 (256) | 272 and 528 cycles | `make perf-plx` |
| Input FIFO peak and `s_axis_tready` low cycles | tready never falls | 2 of 64 entries (128), 14 of 128 (256), 0 cycles | `make perf-plx` |
| Worst pass at L = 64 against the detector's sweep time | within 597 cycles | 516 cycles, 529 with the flush after it | `make perf-plx` |
| Line and branch coverage of rtl/plx/ | 90% | 99.9% and 97.7% | `make coverage-plx` |
| Test-plan cover points of the plot extractor | all hit | 56 of 56 | `make coverage-plx` |
| Association sequencing, close port and id pool | proved | unbounded by PDR at PLOT_MAX = 4 and 8, with the data comparisons of the pass left free | `make formal-plx` |
| Ids never lost or duplicated, lists sorted and disjoint | proved | id pool unbounded at PLOT_MAX = 4, list reader unbounded at PLOT_MAX = 8; the whole association bounded at depth 32 and 31 (PLOT_MAX = 4), 23 and 22 (PLOT_MAX = 8), and at depth 48 (PLOT_MAX = 2) on a three-pass plan that reaches the first drop at a full close queue (step 42) and a merge that frees room (steps 44 and 47) | `make formal-plx` |
| Every accepted detection in exactly one plot or one counted drop | proved | input records and FIFO, run unit and report unit unbounded, sweep membership and the association's share bounded at depth 20 | `make formal-plx` |
| Mutant rows of the plot extractor, 30 deliberate test bugs (M46 to M79 and M113, five retired) | all killed, at most 2 waived in the whole table | 29 killed, 1 proved equivalent, 0 waived | `make mutants`, `make mutants-equiv` |
| Synthesis, slow corner, 12.5 ns | no negative slack | +0.290 ns, 71,111 cells with 15 SRAM macros | `make synth-plx` |
| Layout of each unit with the kit's Liberty files, slow and fast corners, every port with a minimum and a maximum delay, the synchronized reset timed with recovery and removal checks and through the clear arcs | routed, no DRC, no negative slack | all five units met, table below | `make pnr-plx` |
| Each routed unit against its RTL, no unknown value in its reference | all five equal | all five proved | `make pnr-plx` |
| Synthesized netlist on `plx_record` from X, control outputs known after reset | passes | passes, 285 beats and 8 plots | `make gate-plx` |
| Synthesized netlist equal to its RTL, no unknown value in the reference | equal, none | equal, none | `make eq-plx` |

The plot extractor synthesizes to about 71,000 cells, so it is laid out unit
by unit from syn/config.mk and syn/pk_plx.sdc, each unit at PLOT_MAX = 256.
`pk_plx_asc` routes whole, so it is not split further, although its
52,000 cells pass the 40,000 of one layout. Its layout alone is repaired to
a hold margin of 0.3 ns, because at 0.2 ns the hold repair stops at the
router's buffer limit with one input path 0.010 ns short. Most of its logic is the two
block queues of 256 x 13 bits, which fall under the RAM wrapper's macro
limit and are built from flops. The table below gives each unit's figures
from `make pnr-plx`, with slack in ns. Each unit's `rst_n` is the
synchronized reset of the top and is timed with the input delays of every
other port.

| Unit | Cells (synthesis, routed) | Macros | Die (um) | Setup slow, fast | Hold slow, fast | Recovery slow, fast | Removal slow, fast | Clear arcs, setup slow, hold fast | DRC |
|---|---|---|---|---|---|---|---|---|---|
| pk_plx_in | 4,833, 8,183 | 3 | 1400 x 700 | +4.669, +5.577 | +0.305, +0.155 | +6.362, +8.040 | +0.541, +0.243 | +0.665, +0.842 | 0 |
| pk_plx_run | 3,909, 5,222 | 0 | 401 x 401 | +0.375, +4.992 | +0.544, +0.201 | +6.781, +8.214 | +0.544, +0.225 | +0.292, +0.846 | 0 |
| pk_plx_asc | 51,970, 84,228 | 11 | 2700 x 1900 | +0.241, +4.398 | +0.184, +0.133 | +5.342, +7.612 | +0.798, +0.318 | +0.206, +0.976 | 0 |
| pk_plx_fin | 8,279, 11,513 | 1 | 800 x 800 | +0.323, +5.719 | +0.212, +0.155 | +5.138, +7.519 | +0.705, +0.300 | +0.391, +1.066 | 0 |
| pk_plx_csr | 1,451, 2,234 | 0 | 280 x 280 | +2.052, +4.817 | +0.446, +0.202 | +5.402, +7.611 | +0.678, +0.306 | +0.693, +0.947 | 0 |

The formal checks run at PLOT_MAX = 2 to 8. The id pool, the list reader and
the input, run and report units are proved for every depth by induction,
each under assumptions on its ports that the proof of its neighbour asserts.
The association's sequencing and pool properties are proved for every depth
on a reduced unit whose data comparisons are free values, which has every
behaviour of the unit and more. Its ownership and order properties are
checked from reset only. doc/test_plan.rst gives every proof with its size,
reductions and time.

### Known issues

| Issue | Reason |
|---|---|
| The association's ids and lists checks are bounded (depth 32 and 31 at PLOT_MAX = 4, 23 and 22 at PLOT_MAX = 8, 48 at PLOT_MAX = 2 on a three-pass plan) | Three attempts did not close them. Induction fails because the place of every open id within a pass is not written as an invariant, and PDR on the reduced unit proved no ownership, count or budget property in 5 minutes. The depth-48 check follows one fixed order of item kinds over three passes, so it covers a narrow slice of the inputs. |
| The cell conservation chain is open at the association | Its share is bounded at depth 20 and assumes runs of at most 3 cells that rise and stay inside live boundaries, which the run unit's proof does not establish. The lost count that the report proof assumes and the order of pass and flush ends that the input proof assumes are not proved of `pk_plx_asc`. |
| `pk_plx_asc` is laid out whole at 52,000 cells | It routes with positive slack at both corners, so it was not split into pieces that would leave most of it out of any layout. Mapping its block queues to macros would bring it under 40,000 cells. The kit's own DRC and LVS decks were not run on the unit layouts. |
| A pass and the flush after it can last longer than the detector's sweep at L = 4,096 | A pass lasts as long as the detector takes to send the sweep's records, so a flush after it delays the next sweep by up to 169 cycles. The backlog drains within the next pass (`make perf-plx`). |
| The input hold margin is 16 cycles at both sizes (528 of 544, 272 of 288) | The walk case with a live boundary above every plot is the worst measured. The FIFO depth is the specification's. |
| CNT_REPORTED is raced only in its increment cycle and 3 cycles later, and CNT_DROPPED, CNT_REJECTED and CNT_PLOT_FULL reads are not raced | The cases place reads against CNT_RECORDS, CNT_INPUT_ERR and CNT_SWEEPS on both sides of the increment. The CNT_PLOT_FULL cycle in the interface specification was read from a probe run, not a committed case. |
| `plx_reset_midsweep` runs as a plain case without its reset | It is not among the reset runs of `make test-plx`, so review rows X6 and X18 are covered by the other reset runs alone. |
| Chained runs with the link held are not part of `make coverage-plx` | The coverage run takes the chained cases with the link free. A summary merged at the very end of a scan, which leaves the last sweep to the 65,536-cycle stall rule, is not reached by the chain. |
| Two plots within GAP_R of each other merge one sweep late when only a run that starts after the upper plot bridges them | The association forms components in stream order, as the interface specification states. It happens only after GAP_R is raised or a boundary is discarded. |

## Clutter map (pk_cmap)

```
 pk_cfar tap_* --> pk_cmap_cell --> map_valid, map_threshold (to pk_cfar, 6 cycles after each tap beat)
                     |     ^   \--> [accumulator 0 | accumulator 1] --> pk_cmap_upd (with pk_cmap_div)
                     v     |                                                  |
        pk_cmap_vis, pk_cmap_buf, pk_cmap_slot, pk_cmap_cnt  [row buffer 0 | 1 | 2] <--> pk_cmap_axi --> m_axi_* (map memory)
 APB4 <--> pk_cmap_csr (configuration, status, counters) --- to every unit ----------------------------------> irq
```

### Features

- A map of up to 1,024 azimuth bins by up to 1,024 map cells of 2^RS range
  cells each, as 16-bit Q6.10 levels in external memory behind an AXI4
  master, with only the rows in use on chip.
- Each group adds, per map cell, the largest level among its range cells,
  so that a buoy in one range cell raises its whole map cell. A visit's
  mean updates the map with a growing memory, gain 2^-k with
  k = min(K, floor(log2(c + 1))) after c visits.
- A map threshold min(m + OFFSET, 0xFFFF) from the row as it stood when the
  visit began, returned for every cell at a fixed latency of 6 cycles, valid
  for a whole group or for none, and used only once the bin has learned.
- Three rotating row buffers with a prefetch along the last signed bin step,
  pending rows that are never read while their update or write is open, and
  row reads only after every write of the row has its response.
- An AXI4 master with one ID, INCR bursts of up to 16 beats that never cross
  4 KiB, up to 4 bursts outstanding each way, and read and write errors that
  leave the visit unmapped or the row invalid, counted and raising the
  interrupt. The block never stalls the detector.
- APB4 registers with range checks, CLEAR and ENABLE, counters and an
  interrupt.

### Measured results

The figures below were measured on the clutter map's final RTL unless the
row says otherwise. Each figure names the make target that measured it.

| Item | Target | Result | Make target |
|---|---|---|---|
| Chained cases `pk_cfar` to `pk_cmap` to the memory model, every map return, decision, record, counter and memory word against the model, with a fall of `rst_n` between edges in every reset case | all pass | 104 of 104 runs with every bound checker: on each simulator 48 cases, one of them from a random initial state and two of them again with `pk_plx` behind, and the memory model's two self-tests | `make test-cmap` |
| Unit tests of the AXI engine, the row update and the register unit | all pass | all pass, both simulators | `make test-cmap-units` |
| Every group of a steady rotation mapped once learned, memory latency 1,000 cycles with random ready, bin steps of one and two, Verilator | all mapped | 32 of 32 at L = 64 every 2,000 cycles, 16 of 16 at L = 4,096 every 40,000 cycles, at both steps | `make perf-cmap` |
| Back-to-back groups at L = 64 against the same memory | reported | 26 of 32 unmapped at a step of one, 28 of 32 at two | `make perf-cmap` |
| Map-only false alarms in the model after convergence, RS = 0, against the closed form | within 3 standard errors | 0.02563 against 0.02569 (K = 3), 0.01930 against 0.01918 (K = 0), 0.02362 against 0.02394 (K = 7), each within one standard error | `make stats-cmap` |
| AXI rules of the master, valid held, burst form, WLAST, outstanding bounds | proved | unbounded by induction at full size | `make formal-cmap` |
| Every AXI valid low while `rst_n` is low | proved | on the whole block at depth 24 | `make formal-cmap` |
| Return exactly 6 cycles after every tap beat, valid for a whole group | proved | unbounded by induction | `make formal-cmap` |
| No row read while a write of it is unanswered, buffer and accumulator ownership | proved | bounded at depth 24 on the whole block | `make formal-cmap` |
| Line and branch coverage of rtl/cmap/ | 90% | 99.5% and 99.2%, with no exclusion | `make coverage-cmap` |
| Test-plan cover points of the clutter map | all hit | 19 of 19 | `make coverage-cmap` |
| Mutant rows of the clutter map, 30 deliberate test bugs (M80 to M112, three retired) | all killed, at most 2 waived in the whole table | 28 killed, 2 waived with their reasons (M81, M91), 0 survived | `make mutants` |
| Synthesis, slow corner, 12.5 ns | no negative slack | +0.485 ns, 21,853 cells with 9 SRAM macros | `make synth-cmap` |
| Layout of the whole block with the kit's Liberty files, slow and fast corners, every port with a minimum and a maximum delay, recovery and removal checked | routed, no DRC, no negative slack | 31,719 cells on 2000 x 1800 um, setup +1.226 and +4.305 ns, hold +0.614 and +0.104 ns, recovery +7.779 and +10.382 ns, removal +0.956 and +0.235 ns, through the clear arcs setup +2.439 and +6.359 ns and hold +2.251 and +0.746 ns, no DRC, every net routed | `make pnr-cmap` |
| Routed netlist against its RTL, no unknown value in its reference | equal, none | equal, none | `make pnr-cmap` |
| Synthesized netlist on `cmap_land_point` from X beside the RTL, control outputs known after reset | passes | passes, 96 groups mapped | `make gate-cmap` |

### Known issues

| Issue | Reason |
|---|---|
| The whole-block proof is bounded at depth 24 and reaches neither a row read after a row write nor a valid return | Beyond that depth, read-after-write order and ownership rest on the bound checkers in simulation, which run in every chained case. |
| Row reads and row writes go one row at a time | With a slow memory, updates queue, accumulators stay held and groups go unaccumulated. Each is counted (CNT_ACC_HELD), and the rate target is met at the radar's repetition intervals. |
| The count table and each accumulator sit in 1024 x 64 macros | The RAM wrapper tiles in 64-bit columns, so most of those bits are unused. |
| Which count a visit takes can differ by a cycle from the model when a write error response and the visit's start land within a couple of cycles of each other | No case places the two that close. |
| Mutant rows M81 and M91 are waived | M81 changes only which free buffer a new visit takes first, which the interface specification leaves free, so no port shows it. M91 sets an entry of the buffer index space that no visit, row engine or slot ever holds. That is argued from the RTL and not proved with a miter. |
| After its stimulus the chained testbench waits for the memory to go quiet under the run's overall cycle limit, not the lane watchdog | A fault that keeps the memory busy runs to that limit (40 million cycles by default, lowered per mutant row with `CMAP_MAX_CYCLES`). |
| Resets in mid-burst are placed on a few memory seeds | The case items reset after a chosen W beat or AW handshake. A seeded sweep of slow-memory resets has not been run. |
| A count-0 visit that ends without a row buffer waits for one | Its row is complete at once, but its update needs a buffer for the new row, so with every buffer held by row writes and reads it waits for one of them to finish. The model does not time this wait. |
| A successor 40 to 60 cycles after a cut group is made only in the clutter map's own testbench | The detector sends at least 94 cycles from the last beat of a group to the next `tap_first` at L = 64, so the chained cases cannot place it. |
| The chained testbench stops after 2,000 quiet memory cycles | That is shorter than one update at 1,024 map cells (up to 4,096 cycles), so a run could end while an update is still going. The cases at that size end with a gap long enough for their last update. |
| The AXI valids fall between edges when `rst_n` falls | They are gated by `rst_n` itself because the memory port shares that reset as ARESETn and the protocol requires them low in reset. No running neighbour sees the change. |

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Detector ports, protocols, registers, error handling, reset |
| doc/datapath.rst | Detector arithmetic, bit for bit |
| doc/design.rst | Detector microarchitecture and unit interfaces |
| doc/constants.rst | Detection and censoring constants, statistical acceptance |
| doc/plx_interface.rst | Plot extractor ports, records, plot formation, registers, reset |
| doc/plx_design.rst | Plot extractor microarchitecture and unit interfaces |
| doc/cmap_interface.rst | Clutter map ports, map geometry, visits, update, memory order, registers, reset |
| doc/cmap_design.rst | Clutter map microarchitecture and unit interfaces |
| doc/test_plan.rst | Features, cover points and the cases that reach them, formal proofs, for every block |
| doc/design_review.rst | Review findings of every block and the tests that cover them |
| sw/pk_cfar_regs.h, sw/pk_plx_regs.h, sw/pk_cmap_regs.h | C register headers |
| tools/README.rst | The team tools and the steps they run |

## Building and testing

The test command is `make check`. It runs lint (Verilator and slang on the
detector's full-size and reduced builds, on the plot extractor at
PLOT_MAX 256 and 8 and on the clutter map), the elaboration check of every
block, the model, unit and top-level tests of every block with the
detector's timing measurement, the coverage of each block, the formal proofs
and the mutant table. The stages run side by side on `nproc` cores and share
their job slots, and every run keeps its log under build/. `make elab` also
fails on any read that can pass the end of an array. `.ci/run` installs what
these need and calls `make check`. The last full run of `.ci/run` on a
clean clone with an empty HOME took 33 minutes on 8 cores and passed all 8
of its stages.

A plot extractor or clutter map case that fails would be listed in
dv/plx/known_failures.txt or dv/cmap/known_failures.txt with its reason,
and `make test-plx` or `make test-cmap` reports it without failing. Both
lists are empty. Each target fails on a listed case that passes as on an unlisted
case that fails.

`scripts/mutants.py run -j N` runs N mutant rows at a time. A row that does
not build, whose line is gone, or whose test passes the wall-clock limit
(`--timeout`) fails the run and is not counted as killed.

Some targets run outside `make check` because of their run time. For the
detector these are the statistical acceptance (`make stats`, 12 minutes on
8 shared cores), synthesis (`make synth`), layout (`make pnr`), the
gate-level run (`make gate`), the edge false-alarm measurement
(`make edge-far`) and the mutant equivalence proofs (`make mutants-equiv`).
For the plot extractor they are its synthesis (`make synth-plx`), unit
layouts (`make pnr-plx`, 16 minutes on 3 cores), the gate-level run and
equivalence check of its netlist (`make gate-plx`, `make eq-plx`), its rate
measurement (`make perf-plx`) and the random scenes on further seeds
(`make plx-soak`). For the clutter map they are its synthesis
(`make synth-cmap`), layout (`make pnr-cmap`, 4 minutes), the gate-level run
(`make gate-cmap`), the rate measurement (`make perf-cmap`) and the
statistics (`make stats-cmap`). Each was run with the results above, on the
RTL that their rows name. The
commands of the synthesis tool, the router, the simulator and the
equivalence checker are kept in tools/, whose README gives their versions
and which tool runs each step.

The reference models are Python with NumPy and SciPy in dv/model/ (pkmodel
for the detector, plxmodel for the plot extractor, cmapmodel for the
clutter map). The detector's testbench is SystemVerilog in dv/tb/ with bound
checkers in dv/checkers/, the plot extractor's is in dv/plx/, with a
testbench that chains the detector into the plot extractor, and the clutter
map's is in dv/cmap/, with a testbench that chains the detector into the
clutter map and its AXI4 memory model, and the plot extractor behind them in
some cases.
