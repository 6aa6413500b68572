// =============================================================================
// tb_pk_cen.f : file list of the censoring unit testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_mul2.v
rtl/cen/pk_cen_delay.v
rtl/cen/pk_cen_test.v
rtl/cen/pk_cen.v
dv/checkers/pk_cen_chk.sv
dv/unit/cen/tb_pk_cen.sv
dv/common/tb_cycle_limit.sv
