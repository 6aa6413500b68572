# =============================================================================
# plx_lists.sby : list bank reader proofs for every depth
# =============================================================================

[tasks]
lists_prove prove
lists_cover cov

[options]
prove: mode prove
prove: depth 3
cov: mode cover
cov: depth 24
multiclock off
timeout 300

[engines]
prove: smtbmc yices
cov: smtbmc yices

[script]
read_slang -I . --top pk_plx_asc_lists_formal -G PLOT_MAX=8 pk_ram_sp_model.v pk_ram_sp.v pk_plx_asc_rdq.v pk_plx_asc_lists_formal.sv
prep -top pk_plx_asc_lists_formal
memory_map
opt -fast

[files]
rtl/include/pk_plx_defs.vh
rtl/common/pk_ram_sp_model.v
rtl/common/pk_ram_sp.v
rtl/plx/pk_plx_asc_rdq.v
dv/formal/plx/pk_plx_asc_lists_formal.sv
