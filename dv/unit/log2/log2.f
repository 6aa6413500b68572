+incdir+rtl/include
rtl/win/pk_log2_tab.v
rtl/win/pk_log2.v
dv/unit/log2/tb_pk_log2.sv
dv/common/tb_cycle_limit.sv
