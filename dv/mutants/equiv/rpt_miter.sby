# =============================================================================
# rpt_miter.sby : equivalence of a report unit mutant
# =============================================================================

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . --top rpt_miter pk_rpt.v pk_fifo.v pk_rpt_gate.v rpt_miter.sv
prep -top rpt_miter
flatten
async2sync
opt_clean

[files]
rtl/include/pk_defs.vh
rtl/rpt/pk_rpt.v
rtl/common/pk_fifo.v
pk_rpt_gate.v
dv/mutants/equiv/rpt_miter.sv
