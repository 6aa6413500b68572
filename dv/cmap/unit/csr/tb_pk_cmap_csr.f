// =============================================================================
// tb_pk_cmap_csr.f : file list of the register unit testbench
// =============================================================================
+incdir+rtl/include
rtl/cmap/pk_cmap_csr.v
dv/cmap/checkers/pk_cmap_csr_chk.sv
dv/cmap/unit/csr/tb_pk_cmap_csr.sv
dv/common/tb_cycle_limit.sv
