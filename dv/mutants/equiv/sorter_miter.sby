# =============================================================================
# sorter_miter.sby : equivalence of the sorter tie-rule mutant
# =============================================================================

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . --top sorter_miter pk_sorter.v pk_sorter_gate.v sorter_miter.sv
prep -top sorter_miter
flatten
async2sync
opt_clean

[files]
rtl/include/pk_defs.vh
rtl/rank/pk_sorter.v
pk_sorter_gate.v
dv/mutants/equiv/sorter_miter.sv
