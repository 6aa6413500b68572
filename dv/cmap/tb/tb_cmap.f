+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/cmap/tb/cmap_tb_pkg.sv
dv/cmap/tb/cmap_axi_mem.sv
dv/cmap/tb/cmap_axi_ic.sv
dv/cmap/tb/tb_cmap_lane.sv
dv/cmap/tb/tb_cmap.sv
dv/cmap/checkers/cmap_axi_chk.sv
dv/cmap/checkers/cmap_grp_chk.sv
dv/cmap/checkers/cmap_bind.sv
dv/cmap/checkers/cmap_map_cov.sv
-f dv/checkers/checkers.f
-f dv/cmap/checkers/checkers.f
