# Papakura-CFAR

Papakura-CFAR is an automatic-censoring CFAR detector for coastal and marine
surveillance radar. One instance serves one receiver channel. It integrates
up to 16 sweeps of pulse-compressed I/Q noncoherently, converts every range
cell to a log2 level, and gives one decision per range cell at a fixed
latency, with detection and summary reports on an AXI4-Stream port. The RTL
is Verilog-2005 for one 80 MHz clock on IHP SG13G2.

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

Each figure below names the make target that measured it. The targets are
the requirements' figures.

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
| Mutant table, 30 deliberate test bugs | all killed, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| Synthesis, slow corner, 12.5 ns | no negative slack | +0.078 ns, 159,028 cells | `make synth` |
| Layout of each unit, slow and fast corners | routed, no DRC, no negative slack | all eight units met, least setup slack +0.916 ns, least hold slack +0.142 ns | `make pnr` |
| Synthesized netlist on `smoke_ca` from X | passes | passes | `make gate` |

The formal proofs of `make formal` run at N = 8 on a 32-cell buffer. The
sorter order and contents, the sequencer schedule and the slot-to-decision
pipeline are proved for every sweep by induction. The ingest, report FIFO
and summary queue proofs are bounded at depths of 17 to 40 cycles.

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
the mutant table. `.ci/run` installs what these need and calls it, and a
full run on a clean clone took 55 minutes on 8 cores. The statistical
acceptance (`make stats`, 5 minutes on 8 cores), synthesis (`make synth`),
layout (`make pnr`), the gate-level run (`make gate`), the edge false-alarm
measurement (`make edge-far`) and the mutant equivalence proofs
(`make mutants-equiv`) run outside `make check` because of their run time.
Commands of the team tools are kept in tools/.

The reference model is Python with NumPy and SciPy in dv/model/, and the
testbench is SystemVerilog in dv/tb/ with bound checkers in dv/checkers/.

## Known issues

The list below holds every missed target, unmet check, weakness and test
that does not pass, each with its reason.

| Issue | Reason |
|---|---|
| Excision false alarms at the paper's 5 dB clutter edge peak at 2.0e-2 at the edge cell for K = 4, M = 8, against 7.5e-3 for GO, with about 8e-4 in the clear on both sides | Measured on the RTL over 400 sweeps per point by `make edge-far` (at K = 10, M = 16 both peak at 7.5e-3, within the noise of 400 sweeps). The model over 40,000 sweeps gives 2.8e-2 against 5.4e-3 for K = 4. The paper's processor takes the log of each pulse before integration and this block integrates power first, so the paper's edge behaviour does not carry over. The cause in the block has not been shown. |
| The layout is done unit by unit, never for the whole block | The block has about 159,000 cells, and the requirements allow unit-by-unit layout past 40,000 cells. The kit's own DRC and LVS decks were not run on the unit layouts. |
| The equivalence check of five routed units (pk_ing, pk_win, pk_cen, pk_rpt, pk_csr) treats unknown values in the reference as free | Their reference netlists hold an unknown value, which makes the check weaker than a strict proof there. |
| The layout times with the flow platform's copy of the cell library, one revision older than the kit's copy used by synthesis | Every unit was re-timed by hand with the kit's files, with all slacks positive (least +0.348 ns setup, +0.119 ns hold), outside any make target. |
| The ingest, report FIFO and summary queue proofs are bounded | At depths of 24, 18 and 17 cycles they do not reach a full FIFO, the release of a merged summary or a long sweep. Simulation covers those cases. |
| Mutant rows M25 and M29 are waived | Both change read data only for unmapped addresses, which the address decode forces to 0, so no test can see them. An equivalence run on the register unit could not decide the masked read path. |
| Two coverage items are not reached | The default arm of the commit state case is reached only from a random initial state, and the lost-summary count saturating at 255 needs 255 merged summaries. |
| The statistical acceptance accepts on the full row only | The edge rows get too few cells per point (5,712 and 8,160) to accept on, and their figures are reported by `make stats` without a pass band. |
| Statistics, synthesis, layout and the gate-level run are outside `make check` | Their run time. They were run on the current design as listed above. |
