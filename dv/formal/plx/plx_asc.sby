# =============================================================================
# plx_asc.sby : association unit proofs at PLOT_MAX = 8
# =============================================================================

[tasks]
ids_bmc ids bmc
lists_bmc lists bmc
cells_bmc cells bmc
pass_cover ids cov

[options]
bmc: mode bmc
ids_bmc: depth 23
cells_bmc: depth 20
lists_bmc: depth 22
cov: mode cover
cov: depth 40
multiclock off
timeout 300

[engines]
bmc: abc bmc3
cov: smtbmc yices

[script]
ids: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=0 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
lists: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
cells: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=2 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
prep -top pk_plx_asc_formal
flatten
cutpoint pk_plx_asc_formal/w:u_asc.st_rdata
memory_map
opt -fast

[files]
rtl/include/pk_plx_defs.vh
rtl/common/pk_ram_sp_model.v
rtl/common/pk_ram_sp.v
rtl/common/pk_mul2.v
rtl/plx/pk_plx_asc_rdq.v
rtl/plx/pk_plx_asc_ids.v
rtl/plx/pk_plx_asc_pass.v
rtl/plx/pk_plx_asc_end.v
rtl/plx/pk_plx_asc.v
dv/formal/plx/pk_plx_asc_formal.sv
