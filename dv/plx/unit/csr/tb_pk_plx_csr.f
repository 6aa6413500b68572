// =============================================================================
// tb_pk_plx_csr.f : file list of the register unit testbench
// =============================================================================
+incdir+rtl/include
rtl/plx/pk_plx_csr.v
dv/plx/checkers/pk_plx_csr_chk.sv
dv/plx/unit/csr/tb_pk_plx_csr.sv
