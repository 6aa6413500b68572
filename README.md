# Papakura-CFAR

Papakura-CFAR is an automatic-censoring CFAR detector for coastal and marine
surveillance radar. One instance serves one receiver channel. It integrates
up to 16 sweeps of pulse-compressed I/Q noncoherently, converts every range
cell to a log2 level, and gives one decision per range cell at a fixed
latency, with detection and summary reports on an AXI4-Stream port.

```
 s_axis (I/Q, header) --> pk_ing --[bank 0 | bank 1]--> pk_win --> pk_rank --> pk_cen --> pk_thr --> pk_rpt --> m_axis (reports)
 trig, timebase ------------^                              |          |  \                   ^         \-> dec_* (decisions)
                                                           |          |   \-----> pk_exc ----/
 APB4 <--> pk_csr (configuration, tables, status, counters) ----- to every unit ---------------------------------> irq
```

## Features

- Up to 4,096 range cells per sweep, 1 to 16 sweeps integrated with
  saturation, ping-pong sweep buffer in IHP SG13G2 SRAM macros.
- Reference windows of 8 to 48 cells with 0 to 4 guard cells, and an edge
  row of constants where only one subwindow fits.
- CA, GO, SO and OS detection, forward and backward automatic censoring
  (ACOSD and ACCAD) and adaptive excision greater-of detection.
- One decision every 8 cycles in every mode, at one fixed latency.
- Detection and summary records with range, trigger time, azimuth, level,
  threshold and depth, report overflow counted and flagged per sweep.
- APB4 registers with double-buffered tables that take effect at a sweep
  boundary, counters, a depth histogram and an interrupt.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, protocols, registers, error handling, reset |
| doc/datapath.rst | Detector arithmetic, bit for bit |
| doc/design.rst | Microarchitecture and unit interfaces |
| doc/design_review.rst | Review findings and the tests that cover them |
| sw/pk_cfar_regs.h | C register header |
| tools/README.rst | The team tools and the steps they run |

## Building and testing

The test command is `make check`, which runs lint, the elaboration check
and the tests. `.ci/run` installs what the checks need and calls it.
