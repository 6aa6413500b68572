// =============================================================================
// tb_pk_cmap_upd.f : file list of the row update testbench
// =============================================================================
+incdir+rtl/include
rtl/cmap/pk_cmap_div.v
rtl/cmap/pk_cmap_upd.v
dv/cmap/checkers/pk_cmap_upd_chk.sv
dv/cmap/unit/upd/tb_pk_cmap_upd.sv
dv/common/tb_cycle_limit.sv
