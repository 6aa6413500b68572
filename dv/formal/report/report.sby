[tasks]
frame part0 ind
records part1 ind
summaries part2 ind
cover part2 cov

[options]
ind: mode prove
ind: depth 4
cov: mode cover
cov: depth 40
multiclock off
timeout 300

[engines]
ind: smtbmc yices
cov: smtbmc yices

[script]
part0: read_slang -I . --top pk_report_formal -G WIN_MAX=8 -G DET_DEPTH=4 -G SUM_DEPTH=2 -G PART=0 pk_fifo.v pk_rpt.v pk_report_formal.sv
part1: read_slang -I . --top pk_report_formal -G WIN_MAX=8 -G DET_DEPTH=4 -G SUM_DEPTH=2 -G PART=1 pk_fifo.v pk_rpt.v pk_report_formal.sv
part2: read_slang -I . --top pk_report_formal -G WIN_MAX=8 -G DET_DEPTH=4 -G SUM_DEPTH=2 -G PART=2 pk_fifo.v pk_rpt.v pk_report_formal.sv
prep -top pk_report_formal
memory_map
opt -fast

[files]
rtl/include/pk_defs.vh
rtl/common/pk_fifo.v
rtl/rpt/pk_rpt.v
dv/formal/report/pk_report_formal.sv
