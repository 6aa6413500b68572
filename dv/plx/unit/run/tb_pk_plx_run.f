// =============================================================================
// tb_pk_plx_run.f : file list of the run builder testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_fifo.v
rtl/plx/pk_plx_run.v
dv/checkers/pk_fifo_chk.sv
dv/plx/checkers/pk_plx_run_chk.sv
dv/plx/unit/run/tb_pk_plx_run.sv
dv/common/tb_cycle_limit.sv
