# =============================================================================
# plx_ids.sby : free id pool proofs for every depth
# =============================================================================

[tasks]
ids_prove prove
ids_cover cov

[options]
prove: mode prove
prove: depth 1
cov: mode cover
cov: depth 30
multiclock off
timeout 300

# Yices did not decide the induction step within the timeout, Bitwuzla does.
[engines]
prove: smtbmc bitwuzla
cov: smtbmc yices

[script]
read_slang -I . --top pk_plx_asc_ids_formal -G PLOT_MAX=4 pk_ram_sp_model.v pk_ram_sp.v pk_plx_asc_ids.v pk_plx_asc_ids_formal.sv
prep -top pk_plx_asc_ids_formal
memory_map
opt -fast

[files]
rtl/include/pk_plx_defs.vh
rtl/common/pk_ram_sp_model.v
rtl/common/pk_ram_sp.v
rtl/plx/pk_plx_asc_ids.v
dv/formal/plx/pk_plx_asc_ids_formal.sv
