# =============================================================================
# rank.sby : pk_rank sorter and walk proofs at WIN_MAX = 8
# =============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12
multiclock off
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . --top pk_rank_formal pk_mul2.v pk_sorter.v pk_rank_sum.v pk_rank.v pk_sorter_shadow.sv pk_rank_formal.sv
prep -top pk_rank_formal
flatten
async2sync
opt_clean

[files]
rtl/include/pk_defs.vh
rtl/common/pk_mul2.v
rtl/rank/pk_sorter.v
rtl/rank/pk_rank_sum.v
rtl/rank/pk_rank.v
dv/formal/rank/pk_sorter_shadow.sv
dv/formal/rank/pk_rank_formal.sv
