// =============================================================================
// tb_pk_plx_fin.f : file list of the report unit testbench
// =============================================================================
+incdir+rtl/include
rtl/common/pk_ram_sp.v
rtl/common/pk_ram_sp_model.v
rtl/plx/pk_plx_div_step.v
rtl/plx/pk_plx_div.v
rtl/plx/pk_plx_fin.v
dv/plx/checkers/pk_plx_fin_chk.sv
dv/plx/unit/fin/tb_pk_plx_fin.sv
