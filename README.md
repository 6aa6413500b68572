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

Each figure below names the make target that measured it.

| Item | Target | Result | Make target |
|---|---|---|---|
| Sweep of 4,096 cells at N = 48, G = 4, completing beat to last decision | 33,000 cycles | 32,850 cycles | `make timing` |
| Completing beat to first decision, every case | constant | 90 cycles | `make timing` |
| Decision spacing | 8 cycles | 8 cycles | `make timing` |
| Log2 converter error against double precision | 0.002 log2 | 0.00055 log2 | `make test-log2` |
| Pfa, 32 censoring points, full row | 0.7e-3 to 1.4e-3 | 0.857e-3 to 1.126e-3 | `make stats` |
| False censoring, 32 censoring points | 0.6e-2 to 1.6e-2 | 0.791e-2 to 1.153e-2 | `make stats` |
| OS in Gaussian noise against the closed form | within 3 standard errors | +0.49 and -1.21 | `make stats` |
| Line and branch coverage of the RTL | 90% | 99.4% and 98.5% | `make coverage` |
| Synthesis at the slow corner, 12.5 ns | no negative slack | +0.31 ns, 159,771 cells | `make synth` |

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
the mutant table. `.ci/run` installs what these need and calls it. The
statistical acceptance (`make stats`), synthesis (`make synth`) and layout
(`make pnr`) run outside `make check` because of their run time. Commands
of the team tools are kept in tools/.

The reference model is Python with NumPy and SciPy in dv/model/, and the
testbench is SystemVerilog in dv/tb/ with bound checkers in dv/checkers/.

## Known issues

| Issue | Reason |
|---|---|
| Excision false alarms at a 5 dB clutter edge peak at 2.8e-2 (K = 4, M = 8) against 5.4e-3 for GO | Measured on the model by `dv/model/edge_far.py`. Partial excision of the clutter cells before a whole subwindow is excised is the likely cause, which has not been shown. |
