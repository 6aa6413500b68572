+incdir+rtl/include
dv/plx/tb/tb_plx_pkg.sv
dv/plx/tb/tb_plx.sv
dv/plx/checkers/pk_plx_port_chk.sv
dv/plx/checkers/pk_plx_asc_chk.sv
dv/plx/checkers/pk_plx_start_probe.sv
