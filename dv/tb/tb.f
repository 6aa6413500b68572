+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_lane.sv
dv/tb/tb.sv
-f dv/checkers/checkers.f
