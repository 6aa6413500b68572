# Papakura-CFAR

Papakura-CFAR is an automatic-censoring CFAR detector for coastal and marine
surveillance radar. One instance serves one receiver channel. It integrates
up to 16 sweeps of pulse-compressed I/Q noncoherently, converts every range
cell to a log2 level, and gives one decision per range cell at a fixed
latency, with detection and summary reports on an AXI4-Stream port. The RTL
is Verilog-2005 for one 80 MHz clock on IHP SG13G2.

This is release 1.0 of the detector, top module `pk_cfar`.

```
 s_axis (I/Q, header) --> pk_ing --[bank 0 | bank 1]--> pk_win --> pk_rank --> pk_cen --> pk_thr --> pk_rpt --> m_axis (reports)
 trig, timebase ------------^                              |          |  \                   ^         \-> dec_* (decisions)
                                                           |          |   \-----> pk_exc ----/
 APB4 <--> pk_csr (configuration, tables, status, counters) ----- to every unit ---------------------------------> irq
```

## Features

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

## Timing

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

## Measured results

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
| Mutant table, 40 deliberate test bugs | all killed, at most 2 waived | 35 killed, 5 proved equivalent, 0 waived | `make mutants`, `make mutants-equiv` |
| Formal proofs and covers at N = 8 | all decided | all pass, every proof but one unbounded | `make formal` |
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
queue by induction with a 4-record FIFO and a 2-entry summary queue. Only the
CUT level check is bounded, at 120 cycles. doc/test_plan.rst gives every
proof with its size.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, protocols, registers, error handling, reset |
| doc/datapath.rst | Detector arithmetic, bit for bit |
| doc/design.rst | Microarchitecture and unit interfaces |
| doc/constants.rst | Detection and censoring constants, statistical acceptance |
| doc/test_plan.rst | Features, cover points and the cases that reach them |
| doc/design_review.rst | Review findings and the tests that cover them |
| sw/pk_cfar_regs.h | C register header |
| tools/README.rst | The team tools and the steps they run |

## Building and testing

The test command is `make check`. It runs lint (Verilator and slang on the
full-size and the reduced build), the elaboration check, the model, unit and
top-level tests with the timing measurement, coverage, the formal proofs and
the mutant table. The stages run side by side on `nproc` cores and share
their job slots, and every run keeps its log under build/. `make elab` also
fails on any read that can pass the end of an array. `.ci/run` installs what
these need and calls `make check`. A full run of `.ci/run` on a clean clone
took 12 minutes on 8 cores, with other jobs loading the machine.

`scripts/mutants.py run -j N` runs N mutant rows at a time. A row that does
not build, whose line is gone, or whose test passes the wall-clock limit
(`--timeout`) fails the run and is not counted as killed.

The statistical acceptance (`make stats`, 12 minutes on 8 shared cores),
synthesis (`make synth`), layout (`make pnr`, 13 minutes), the gate-level run
(`make gate`), the edge false-alarm measurement (`make edge-far`) and the
mutant equivalence proofs (`make mutants-equiv`) run outside `make check`
because of their run time. Each was run on the released RTL from a clean
clone, with the results above. The commands of the synthesis tool, the
router, the simulator and the equivalence checker are kept in tools/, whose
README gives their versions and which tool runs each step.

The reference model is Python with NumPy and SciPy in dv/model/, and the
testbench is SystemVerilog in dv/tb/ with bound checkers in dv/checkers/.

## Known issues

The list below holds every missed target, unmet check, weakness and test
that does not pass, each with its reason.

| Issue | Reason |
|---|---|
| Excision false alarms at the paper's 5 dB clutter edge peak at the first clutter cell, 2.0e-2 against 7.5e-3 for GO at K = 4, M = 8, with about 8e-4 in the clear on both sides (`make edge-far`, 400 sweeps). The model gives 2.8e-2 against 5.4e-3 over 40,000 sweeps, and 1.7e-2 against 2.4e-3 at K = 10, M = 16 over 20,000 sweeps (`dv/model/edge_far.py trace`) | This is what the specified algorithm does. When any clutter cell of the all-clutter lagging subwindow lies at or below B = V + C0 for the CUT before the edge (45% of sweeps at K = 4), that subwindow is not wholly excised, excision stays enabled, and T is set from clear-side levels while the CUT is clutter. doc/datapath.rst, section 7.1, gives the trace. |
| The layout is done unit by unit, never for the whole block | The block has about 159,000 cells, and the requirements allow unit-by-unit layout past 40,000 cells. The kit's own DRC and LVS decks were not run on the unit layouts. |
| The CUT level proof (`detector-level`) is bounded at 120 cycles | It covers the first sweep only. On a loaded machine it comes close to the 300 s proof timeout, and a proof that times out fails the check. |
| Mutant row M29 is proved equivalent at WIN_MAX = 8 only | At WIN_MAX = 48 the miter did not finish within 600 s. The mutant reads a spare table entry that is tied to 0 at every size. |
| Two coverage items are not reached | The default arm of the commit state case is reached only from a random initial state, and the lost-summary count saturating at 255 needs 255 merged summaries. |
| The statistical acceptance accepts on the full row only | The edge rows get too few cells per point (5,712 and 8,160) to accept on, and their figures are reported by `make stats` without a pass band. |
| The sorter, censoring and log2 unit testbenches have no cycle watchdog | A mutant that hangs one of them ends on the wall-clock limit, which fails the mutant run rather than counting as a kill. No row of the table does so today. |
| Statistics, synthesis, layout, the gate-level run and the edge measurement are outside `make check` | Their run time. They were run on the released RTL as listed above. |
