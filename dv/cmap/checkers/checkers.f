// checkers.f : bound checkers of the clutter map's visit and cell units
dv/cmap/checkers/pk_cmap_cell_chk.sv
dv/cmap/checkers/pk_cmap_vis_chk.sv
dv/cmap/checkers/pk_cmap_own_chk.sv
