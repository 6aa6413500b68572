+define+PK_GATE
+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_lane.sv
dv/tb/tb.sv
dv/checkers/pk_cfar_port_chk.sv
