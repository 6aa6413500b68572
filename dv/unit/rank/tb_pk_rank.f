// =============================================================================
// tb_pk_rank.f : file list of the ranking unit testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_mul2.v
rtl/rank/pk_sorter.v
rtl/rank/pk_rank_sum.v
rtl/rank/pk_rank.v
dv/checkers/pk_rank_chk.sv
dv/unit/rank/tb_pk_rank.sv
dv/common/tb_cycle_limit.sv
