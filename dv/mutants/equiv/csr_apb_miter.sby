# =============================================================================
# csr_apb_miter.sby : equivalence of a register read-path mutant
# =============================================================================

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . --top csr_apb_miter pk_csr_apb.v pk_csr_apb_gate.v csr_apb_miter.sv
prep -top csr_apb_miter
flatten
async2sync
opt_clean

[files]
rtl/include/pk_defs.vh
rtl/include/pk_regs.vh
rtl/include/pk_cmap_link.vh
rtl/csr/pk_csr_apb.v
pk_csr_apb_gate.v
dv/mutants/equiv/csr_apb_miter.sv
