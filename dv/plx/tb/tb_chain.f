+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/plx/tb/tb_plx_pkg.sv
dv/plx/tb/tb_chain.sv
dv/plx/checkers/pk_plx_port_chk.sv
dv/plx/checkers/pk_plx_in_chk.sv
dv/plx/checkers/pk_plx_run_chk.sv
dv/plx/checkers/pk_plx_asc_chk.sv
dv/plx/checkers/pk_plx_fin_chk.sv
dv/plx/checkers/pk_plx_csr_chk.sv
-f dv/checkers/checkers.f
