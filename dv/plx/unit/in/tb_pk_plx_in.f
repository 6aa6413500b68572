// =============================================================================
// tb_pk_plx_in.f : file list of the input unit testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_fifo.v
rtl/common/pk_ram_sp.v
rtl/common/pk_ram_sp_model.v
rtl/plx/pk_plx_in_parse.v
rtl/plx/pk_plx_in_seq.v
rtl/plx/pk_plx_in.v
dv/checkers/pk_fifo_chk.sv
dv/plx/checkers/pk_plx_in_chk.sv
dv/plx/unit/in/tb_pk_plx_in.sv
dv/common/tb_cycle_limit.sv
