// =============================================================================
// tb_pk_cmap_axi.f : file list of the AXI row engine testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_fifo.v
rtl/cmap/pk_cmap_axi.v
dv/checkers/pk_fifo_chk.sv
dv/cmap/checkers/pk_cmap_axi_chk.sv
dv/cmap/checkers/pk_cmap_axi_order_chk.sv
dv/cmap/unit/axi/tb_pk_cmap_axi.sv
dv/common/tb_cycle_limit.sv
