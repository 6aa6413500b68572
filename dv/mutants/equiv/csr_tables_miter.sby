# =============================================================================
# csr_tables_miter.sby : equivalence of a table read-port mutant
# =============================================================================

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . --top csr_tables_miter pk_csr_tables.v pk_csr_tables_gate.v csr_tables_miter.sv
prep -top csr_tables_miter
flatten
async2sync
opt_clean

[files]
rtl/include/pk_defs.vh
rtl/csr/pk_csr_tables.v
pk_csr_tables_gate.v
dv/mutants/equiv/csr_tables_miter.sv
