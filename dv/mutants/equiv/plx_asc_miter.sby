# =============================================================================
# plx_asc_miter.sby : equivalence of a boundary queue bank mutant
# =============================================================================

[options]
mode prove
timeout 600

# Signal correspondence by induction merges the registers and gates that both
# copies hold equal, the fast pass first and the complete one on what is left,
# and PDR proves the rest of the miter for every depth.
[engines]
abc &get -n; &scorr -C 10000; &put; scorr; pdr

# Both copies power up with every flop and RAM word at 0, so that storage
# without a reset starts equal in both. Reset is free in every cycle.
[script]
read_slang -I . --top plx_asc_miter -G PLOT_MAX=8 pk_ram_sp_model.v pk_ram_sp.v pk_mul2.v pk_plx_asc_rdq.v pk_plx_asc_ids.v pk_plx_asc_acc.v pk_plx_asc_pass.v pk_plx_asc_end.v pk_plx_asc.v pk_plx_asc_gate.v plx_asc_miter.sv
prep -top plx_asc_miter
flatten
memory_map
async2sync
zinit -all
opt_clean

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
pk_plx_asc_gate.v
dv/mutants/equiv/plx_asc_miter.sv
