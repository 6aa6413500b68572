-Irtl/include
rtl/common/pk_ram_sp.v
rtl/common/pk_ram_sp_model.v
rtl/common/pk_mul2.v
rtl/plx/pk_plx_asc_rdq.v
rtl/plx/pk_plx_asc_ids.v
rtl/plx/pk_plx_asc_acc.v
rtl/plx/pk_plx_asc_pass.v
rtl/plx/pk_plx_asc_end.v
rtl/plx/pk_plx_asc.v
dv/plx/checkers/pk_plx_asc_chk.sv
dv/plx/unit/asc/tb_pk_plx_asc.sv
