// checkers.f : bound checkers of every clutter map unit
dv/cmap/checkers/pk_cmap_cell_chk.sv
dv/cmap/checkers/pk_cmap_vis_chk.sv
dv/cmap/checkers/pk_cmap_own_chk.sv
dv/cmap/checkers/pk_cmap_axi_chk.sv
dv/cmap/checkers/pk_cmap_axi_order_chk.sv
dv/cmap/checkers/pk_cmap_upd_chk.sv
dv/cmap/checkers/pk_cmap_csr_chk.sv
