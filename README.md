# Papakura-CFAR

Papakura-CFAR holds two blocks for one receiver channel of a coastal and
marine surveillance radar. The detector `pk_cfar` is an automatic-censoring
CFAR detector. It integrates up to 16 sweeps of pulse-compressed I/Q
noncoherently, converts every range cell to a log2 level, and gives one
decision per range cell at a fixed latency, with detection and summary
reports on an AXI4-Stream port. The plot extractor `pk_plx` takes those
reports and forms range-azimuth plots with split and merge, one record per
target. Both are Verilog-2005 for one 80 MHz clock on IHP SG13G2, and each
has its own top, file list, specification and tests.

The detector is at release 1.0. The plot extractor is complete in function
and tested, with the closure items it misses given in its known issues.

## Detector (pk_cfar), release 1.0

```
 s_axis (I/Q, header) --> pk_ing --[bank 0 | bank 1]--> pk_win --> pk_rank --> pk_cen --> pk_thr --> pk_rpt --> m_axis (reports)
 trig, timebase ------------^                              |          |  \                   ^         \-> dec_* (decisions)
                                                           |          |   \-----> pk_exc ----/
 APB4 <--> pk_csr (configuration, tables, status, counters) ----- to every unit ---------------------------------> irq
```

### Features

- Up to 4,096 range cells per sweep, 1 to 16 sweeps integrated with
  saturation, and a ping-pong sweep buffer in SRAM macros.
- Reference windows of 8 to 48 cells with 0 to 4 guard cells, and an edge
  row of constants near the sweep ends where only one subwindow fits.
- CA, GO, SO and OS detection, forward and backward automatic censoring by
  order statistic (ACOSD) and by cell averaging (ACCAD), and adaptive
  excision greater-of detection.
- One decision every 8 cycles in every mode, at one fixed latency.
- Detection and summary records with range, trigger time, azimuth, level,
  threshold and depth. Report backpressure never stalls detection, and
  overflow is counted and flagged per sweep.
- APB4 registers with a shadow set that takes effect at a group boundary,
  counters, a depth histogram with a hold bit, and an interrupt.

### Timing

The decision latency D, from a cell's read out of the sweep buffer to its
decision on the `dec_*` port, is 53 cycles in every configuration, mode and
censoring depth. A sweep starts 5 cycles after the input beat that completes
its group when the detector is idle, and its prologue is 32 cycles. The
sweep duration from hand-over to the last decision is therefore
8L + 77 cycles for every N, G and mode. The table below gives the figures
for a few configurations.

| N | G | L | D (cycles) | Sweep duration (cycles) |
|---|---|---|---|---|
| 8 to 48 | 0 to 4 | 64 | 53 | 589 |
| 8 to 48 | 0 to 4 | 1,024 | 53 | 8,269 |
| 8 to 48 | 0 to 4 | 4,096 | 53 | 32,845 |

### Measured results

Release 1.0 of `pk_cfar` was measured on the released RTL with the figures
below. Each names the make target that measured it, and each target is the
requirements' figure.

| Item | Target | Result | Make target |
|---|---|---|---|
| Sweep of 4,096 cells at N = 48, G = 4, completing beat to last decision | 33,000 cycles | 32,850 cycles | `make timing` |
| Completing beat to first decision, every timed case | constant | 90 cycles | `make timing` |
| Decision spacing | 8 cycles | 8 cycles | `make timing` |
| Log2 converter error against double precision | 0.002 log2 units | 0.00055 | `make test-log2` |
| Pfa, 32 censoring points, full row | 0.7e-3 to 1.4e-3 | 0.857e-3 to 1.126e-3 | `make stats` |
| False censoring, 32 censoring points, full row | 0.6e-2 to 1.6e-2 | 0.791e-2 to 1.153e-2 | `make stats` |
| OS in Gaussian noise against the closed form | within 3 standard errors | +0.49 and -1.21 | `make stats` |
| Line and branch coverage of the RTL, 32 runs | 90% | 99.9% and 99.8% | `make coverage` |
| Test-plan cover points | all hit | 90 of 90 | `make coverage` |
| Detector rows of the mutant table, 40 deliberate test bugs | all killed, at most 2 waived in the whole table | 35 killed, 5 proved equivalent, 0 waived | `make mutants`, `make mutants-equiv` |
| Formal proofs and covers at N = 8 | all decided | all pass, every proof unbounded | `make formal` |
| Synthesis, slow corner, 12.5 ns | no negative slack | +0.096 ns, 159,288 cells | `make synth` |
| Layout of each unit with the kit's Liberty files, slow and fast corners | routed, no DRC, no negative slack | all eight units met, least setup slack +0.600 ns (pk_exc, slow), least hold slack +0.139 ns (pk_ing, fast) | `make pnr` |
| Each routed unit against its RTL, no unknown value in its reference | all eight equal | all eight proved | `make pnr` |
| Synthesized netlist on `smoke_ca` from X | passes | passes | `make gate` |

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
| The layout is done unit by unit, never for the whole block | The block has about 159,000 cells, and the requirements allow unit-by-unit layout past 40,000 cells. The kit's own DRC and LVS decks were not run on the unit layouts. |
| The CUT level cover is checked at cycle 320 alone, with the bank data tied to zero | Checking every cycle up to a second sweep takes longer than the 300 s proof timeout. A second sweep of L = 24 reaches its first slot beat at cycle 313 at the earliest, so a schedule longer by 8 cycles would fail the cover. |
| Mutant row M29 is proved equivalent at WIN_MAX = 8 only | At WIN_MAX = 48 the miter did not finish within 600 s. The mutant reads a spare table entry that is tied to 0 at every size. |
| Two coverage items are not reached | The default arm of the commit state case is reached only from a random initial state, and the lost-summary count saturating at 255 needs 255 merged summaries. |
| The statistical acceptance accepts on the full row only | The edge rows get too few cells per point (5,712 and 8,160) to accept on, and their figures are reported by `make stats` without a pass band. |
| A fault that stops simulated time ends only at the mutant run's wall-clock limit | Every unit testbench fails at a cycle limit taken from its stimulus, or at a limit on each wait, and a loop within one time step never reaches that check. No row of the table does so today. |
| Mutant rows M30, M32 and M40 are proved equivalent at reduced sizes | The sorter miters run at DEPTH = 4 and the report miter with queues of 2 entries. That pk_rank never uses the level of an invalid sorter slot (M30) and that the register decode never reads the histogram bins above N_max (M40) is argued from the RTL, outside the miters. |
| Statistics, synthesis, layout, the gate-level run and the edge measurement are outside `make check` | Their run time. They were run on the released RTL as listed above. |

## Plot extractor (pk_plx)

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

The figures below were measured on the plot extractor's RTL at
PLOT_MAX = 256 unless stated. Each names the make target that measured it.

| Item | Target | Result | Make target |
|---|---|---|---|
| Plot records of every case, bit for bit against the model, both simulators | all pass | 194 of 194 runs | `make test-plx` |
| Unit tests of the input, run, association, report and register units | all pass | all pass | `make test-plx-units` |
| Random scenes, 40 further seeds of each of the six themes, Verilator | all pass | 240 of 240 runs | `make plx-soak PLX_SOAK_SEEDS=40 PLX_SIMS=verilator` |
| Chained scenes behind `pk_cfar` with random sink backpressure, ten scenes and one run with the link held | all pass | all pass, the held run with 17 OVERFLOW and 4 MERGED summaries, 285 records dropped and 13 INCOMPLETE plots | `make test-plx` |
| Input hold behind the detector, 256 plots flushed between sweeps of 4,096 cells, against the hold the input FIFO is sized for | at most 3 PLOT_MAX + 32 = 800 cycles | 277 cycles | `make perf-plx` |
| Input FIFO peak and `s_axis_tready` low cycles with the detector as the source | tready never falls | 15 of 128 entries, 0 cycles | `make perf-plx` |
| Worst pass at L = 64 against the sweep time | within 589 cycles | 516 cycles | `make perf-plx` |
| Flush of 256 open plots | at most PLOT_MAX = 256 cycles | 261 cycles (missed, see known issues) | `make perf-plx` |
| Line and branch coverage of rtl/plx/ | 90% | 99.9% and 97.6% | `make coverage-plx` |
| Test-plan cover points of the plot extractor | all hit | 53 of 53 | `make coverage-plx` |
| Ids never lost or duplicated | proved | id pool unbounded at PLOT_MAX = 4, whole association bounded at depth 32 (PLOT_MAX = 4) and 23 (PLOT_MAX = 8), id budget with the report side bounded at depth 36 (PLOT_MAX = 2) | `make formal-plx` |
| Lists sorted and disjoint | proved | list reader unbounded at PLOT_MAX = 8, whole association bounded at depth 31 (PLOT_MAX = 4) and 22 (PLOT_MAX = 8) | `make formal-plx` |
| Every accepted detection in exactly one plot or one counted drop | proved | input records and FIFO, run unit and report unit unbounded, sweep membership and the association's share bounded at depth 20 | `make formal-plx` |
| Mutant rows of the plot extractor, 30 deliberate test bugs (M46 to M79, four retired for not building) | all killed, at most 2 waived in the whole table | 29 killed, 1 proved equivalent, 0 waived | `make mutants`, `make mutants-equiv` |
| Synthesis, slow corner, 12.5 ns | no negative slack | +0.352 ns, 71,246 cells with 15 SRAM macros | `make synth-plx` |
| Synthesized netlist on `plx_record` from X, control outputs known after reset | passes | passes, 285 beats and 8 plots | `make gate-plx` |
| Synthesized netlist equal to its RTL, no unknown value in the reference | equal, none | equal, none | `make eq-plx` |

The formal checks run at PLOT_MAX = 2 to 8. The id pool, the list reader and
the input, run and report units are proved for every depth by induction,
each under assumptions on its ports that the proof of its neighbour asserts.
The association as a whole is checked from reset only, because induction
over its pass pipeline needs invariants on the legal contents of every stage
that have not been found. doc/test_plan.rst gives every proof with its size,
reductions and time. `make mutants-equiv` proves the six equivalent rows of
the whole table in about 4.5 minutes, the longest being the association
miter of M61 at 170 s.

### Known issues

| Issue | Reason |
|---|---|
| The association's ids and lists checks are bounded (depth 32 and 31 at PLOT_MAX = 4, 23 and 22 at PLOT_MAX = 8) and reach neither depth 40 nor the first drop at a full close queue (cycle 39) | Induction of the whole unit fails on `a_bank_counts` and `a_pipe_empty`, because the legal contents of the pass pipeline stages and the place of every open id within a pass are not constrained. Two attempts did not close it. The deeper runs at PLOT_MAX = 4 cut the store entry carried between two stages to a free value and draw runs from the first and last 8 cells only. |
| The cell conservation chain is open at the association | Its share is bounded at depth 20 and assumes runs of at most 3 cells that rise and stay inside live boundaries, which the run unit's proof does not establish. The lost count that the report proof assumes and the order of pass and flush ends that the input proof assumes are not proved of `pk_plx_asc`. The input FIFO's fixed depth of 32 records at PLOT_MAX = 8 keeps the sweep membership check at depth 20. |
| A flush of 256 open plots takes 261 cycles against the PLOT_MAX of the interface specification (Section 6.3) | The walk takes one cycle per plot, and 5 cycles more go to reading the first list entry through the single-port RAM and to reporting the end once the boundary queue is reloaded. Removing them needs the list head prefetched and the flush sequencer reworked. The input FIFO is sized with this margin (`make perf-plx`). |
| The plot extractor is not laid out | It synthesizes to 71,246 cells, and `pk_plx_asc` alone to about 52,000, over the 40,000 cells of one layout, so it needs to be laid out in pieces smaller than its units. Its equivalence check and gate-level run therefore take the synthesized netlist. |
| A pass and the flush after it can last longer than the detector's sweep at L = 4,096 | A pass lasts as long as the detector takes to send the sweep's records, so a flush after it delays the next sweep by up to 182 cycles. The backlog is 15 FIFO entries and drains within the next pass (`make perf-plx`). |
| The walk of an open plot with a live boundary above it takes two cycles | The boundary ends the plot's component, and the finish stages close one component per cycle. The input FIFO is sized for a hold of 3 PLOT_MAX + 32 cycles instead of 2 PLOT_MAX + 32, which doubles it at PLOT_MAX = 128 only. |
| No case drives a counter read against its increment, a close against the report path freeing a close queue entry, or a FLUSH write at a sweep start from idle | The specification does not give the cycle of the increment or of the free relative to the ports, so the model cannot place those accesses. The cover point for the close is bound and not reached. The FLUSH write at a start could be placed from the start lag, and no case does so yet. |
| Chained runs with the link held are not part of `make coverage-plx` | The coverage run takes the chained cases with the link free. A summary merged at the very end of a scan, which leaves the last sweep to the 65,536-cycle stall rule, is not reached by the chain. |
| Two plots within GAP_R of each other merge one sweep late when only a run that starts after the upper plot bridges them | The association forms components in stream order, as the interface specification states. It happens only after GAP_R is raised or a boundary is discarded. |

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Detector ports, protocols, registers, error handling, reset |
| doc/datapath.rst | Detector arithmetic, bit for bit |
| doc/design.rst | Detector microarchitecture and unit interfaces |
| doc/constants.rst | Detection and censoring constants, statistical acceptance |
| doc/plx_interface.rst | Plot extractor ports, records, plot formation, registers, reset |
| doc/plx_design.rst | Plot extractor microarchitecture and unit interfaces |
| doc/test_plan.rst | Features, cover points and the cases that reach them, formal proofs, for both blocks |
| doc/design_review.rst | Review findings of both blocks and the tests that cover them |
| sw/pk_cfar_regs.h, sw/pk_plx_regs.h | C register headers |
| tools/README.rst | The team tools and the steps they run |

## Building and testing

The test command is `make check`. It runs lint (Verilator and slang on the
detector's full-size and reduced builds and on the plot extractor at
PLOT_MAX 256 and 8), the elaboration check of both blocks, the model, unit
and top-level tests of both blocks with the detector's timing measurement,
the coverage of each block, the formal proofs and the mutant table. The
stages run side by side on `nproc` cores and share their job slots, and every
run keeps its log under build/. `make elab` also fails on any read that can
pass the end of an array. `.ci/run` installs what these need and calls
`make check`. A full run of `.ci/run` on a clean clone took 28 minutes on
8 cores, with other jobs loading the machine, and passed all 7 stages.

A plot extractor case that fails would be listed in
dv/plx/known_failures.txt with its reason, and `make test-plx` reports it
without failing. The list is empty, and the target fails on a listed case
that passes as on an unlisted case that fails.

`scripts/mutants.py run -j N` runs N mutant rows at a time. A row that does
not build, whose line is gone, or whose test passes the wall-clock limit
(`--timeout`) fails the run and is not counted as killed.

The statistical acceptance (`make stats`, 12 minutes on 8 shared cores),
synthesis (`make synth`), layout (`make pnr`, 13 minutes), the gate-level run
(`make gate`), the edge false-alarm measurement (`make edge-far`) and the
mutant equivalence proofs (`make mutants-equiv`) run outside `make check`
because of their run time. Each was run on the detector's released RTL from
a clean clone, with the results above. The plot extractor's synthesis
(`make synth-plx`), the gate-level run and equivalence check of its netlist
(`make gate-plx`, `make eq-plx`), its rate measurement behind the detector
(`make perf-plx`) and the random scenes on further seeds (`make plx-soak`)
also run outside `make check`. Each was run on the plot extractor's final
RTL, with the results above. The commands of the synthesis tool, the router,
the simulator and the equivalence checker are kept in tools/, whose README
gives their versions and which tool runs each step.

The reference models are Python with NumPy and SciPy in dv/model/ (pkmodel
for the detector, plxmodel for the plot extractor). The detector's testbench
is SystemVerilog in dv/tb/ with bound checkers in dv/checkers/, and the plot
extractor's is in dv/plx/, with a testbench that chains the detector into the
plot extractor.

