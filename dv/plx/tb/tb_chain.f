+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/plx/tb/tb_plx_pkg.sv
dv/plx/tb/tb_chain.sv
dv/plx/checkers/pk_plx_port_chk.sv
-f dv/checkers/checkers.f
