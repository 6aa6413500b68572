# =============================================================================
# plx_asc.sby : association unit proofs at small PLOT_MAX
# =============================================================================

[tasks]
ids_bmc     ids   bmc  solver
lists_bmc   lists bmc  solver
budget_bmc  ids   bmc  solver
ids8_bmc    ids   bmc  aig
lists8_bmc  lists bmc  aig
cells_bmc   cells bmc  aig
pass_cover  ids   cov
seq_pdr4    seq   free pdr
seq_pdr8    seq   free pdr
plan_ids    ids   bmc  solver
plan_lists  lists bmc  solver
plan_cover  ids   cov

[options]
bmc: mode bmc
ids_bmc:    depth 32
lists_bmc:  depth 31
budget_bmc: depth 36
ids8_bmc:   depth 23
lists8_bmc: depth 22
cells_bmc:  depth 20
plan_ids:   depth 48
plan_lists: depth 48
cov: mode cover
pass_cover: depth 40
plan_cover: depth 48
pdr: mode prove
multiclock off
# A failing trace is replayed from its witness, because Bitwuzla took
# minutes to write one.
vcd_sim on
# The deepest tasks take up to ten minutes on a machine loaded by the
# other stages of the check, so their limit leaves room above that.
timeout 1500

# At PLOT_MAX = 4 Bitwuzla reached deeper than bmc3, Yices and Boolector.
[engines]
solver: smtbmc bitwuzla
aig: abc bmc3
cov: smtbmc yices
pdr: abc pdr

[script]
ids_bmc:    read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=4 -G PART=0 -G RANGE_ENDS=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
lists_bmc:  read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=4 -G PART=1 -G RANGE_ENDS=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
budget_bmc: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=2 -G PART=0 -G RANGE_ENDS=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
ids8_bmc:   read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=0 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
lists8_bmc: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
cells_bmc:  read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=2 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
pass_cover: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=4 -G PART=0 -G RANGE_ENDS=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
seq_pdr4:   read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=4 -G PART=3 -G DATA_FREE=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
seq_pdr8:   read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=8 -G PART=3 -G DATA_FREE=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
plan_ids:   read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=2 -G PART=0 -G RANGE_ENDS=1 -G PLAN=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
plan_lists: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=2 -G PART=1 -G RANGE_ENDS=1 -G PLAN=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
plan_cover: read_slang -I . --top pk_plx_asc_formal -G PLOT_MAX=2 -G PART=0 -G RANGE_ENDS=1 -G PLAN=1 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_formal.sv
prep -top pk_plx_asc_formal
flatten
cutpoint pk_plx_asc_formal/w:u_asc.st_rdata

# The store entry carried from A3 to A4 feeds only the store writes, the split
# test and the first sweep of a list entry, so the ids and lists proofs take
# it as free. The lists proof also takes the id pool's outputs as free.
ids:   cutpoint pk_plx_asc_formal/w:u_asc.fin_entry_s3 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s4 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s5 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s6
lists: cutpoint pk_plx_asc_formal/w:u_asc.fin_entry_s3 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s4 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s5 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s6
lists: cutpoint pk_plx_asc_formal/w:u_asc.id_alloc_id pk_plx_asc_formal/w:u_asc.asc_id_ready

# The sequencing proofs take every range, age, extent, split and merge
# comparison as free, so only the control and the ids remain. Flops are split
# to bits so that the data fields drop out of the model, which PDR needs.
free: cutpoint pk_plx_asc_formal/w:u_asc.fin_entry_s3 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s4 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s5 pk_plx_asc_formal/w:u_asc.u_end.f_entry_s6
free: cutpoint pk_plx_asc_formal/w:u_asc.u_pass.asc_key_run pk_plx_asc_formal/w:u_asc.u_pass.asc_key_lp pk_plx_asc_formal/w:u_asc.u_pass.asc_key_lb pk_plx_asc_formal/w:u_asc.u_pass.asc_key_nc
free: cutpoint pk_plx_asc_formal/w:u_asc.u_pass.age_sum pk_plx_asc_formal/w:u_asc.u_pass.over pk_plx_asc_formal/w:u_asc.u_pass.reach_e pk_plx_asc_formal/w:u_asc.u_pass.reach_hi
free: cutpoint pk_plx_asc_formal/w:u_asc.u_pass.le_lo pk_plx_asc_formal/w:u_asc.u_pass.le_hi pk_plx_asc_formal/w:u_asc.u_pass.asc_rlo_s1 pk_plx_asc_formal/w:u_asc.u_pass.u_acc.m_higher
free: cutpoint pk_plx_asc_formal/w:u_asc.u_end.e3_split pk_plx_asc_formal/w:u_asc.u_end.e3_age
memory_map
opt -fast
free: simplemap t:$*dff* t:$ff
free: opt_clean

[files]
rtl/include/pk_plx_defs.vh
rtl/common/pk_ram_sp_model.v
rtl/common/pk_ram_sp.v
rtl/common/pk_mul2.v
rtl/plx/pk_plx_asc_rdq.v
rtl/plx/pk_plx_asc_ids.v
rtl/plx/pk_plx_asc_acc.v
rtl/plx/pk_plx_asc_pass.v
rtl/plx/pk_plx_asc_end.v
rtl/plx/pk_plx_asc.v
dv/formal/plx/pk_plx_asc_formal.sv
