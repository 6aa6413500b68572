[tasks]
frame part0 bmc3
records part1 bmc3
summaries part2 bmc3
cover part1 cov

[options]
bmc3: mode bmc
frame: depth 40
records: depth 18
summaries: depth 17
cov: mode cover
cov: depth 24
multiclock off
timeout 300

[engines]
bmc3: abc bmc3
cov: smtbmc yices

[script]
part0: read_slang -I . --top pk_report_formal -G WIN_MAX=8 -G PART=0 pk_fifo.v pk_rpt.v pk_report_formal.sv
part1: read_slang -I . --top pk_report_formal -G WIN_MAX=8 -G PART=1 pk_fifo.v pk_rpt.v pk_report_formal.sv
part2: read_slang -I . --top pk_report_formal -G WIN_MAX=8 -G PART=2 pk_fifo.v pk_rpt.v pk_report_formal.sv
prep -top pk_report_formal
memory_map
opt -fast

[files]
rtl/include/pk_defs.vh
rtl/common/pk_fifo.v
rtl/rpt/pk_rpt.v
dv/formal/report/pk_report_formal.sv
