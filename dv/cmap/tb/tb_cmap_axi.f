dv/cmap/tb/cmap_tb_pkg.sv
dv/cmap/tb/cmap_axi_mem.sv
dv/cmap/tb/cmap_axi_ic.sv
dv/cmap/tb/cmap_axi_stub.sv
dv/cmap/checkers/cmap_axi_chk.sv
dv/cmap/tb/tb_cmap_axi.sv
