// =============================================================================
// tb_pk_plx_run.f : file list of the run builder testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_fifo.v
rtl/plx/pk_plx_run.v
dv/plx/unit/run/tb_pk_plx_run.sv
