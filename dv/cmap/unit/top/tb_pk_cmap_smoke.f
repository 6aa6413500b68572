// =============================================================================
// tb_pk_cmap_smoke.f : file list of the clutter map bring-up testbench
// =============================================================================
-f rtl/cmap/pk_cmap.f
-f dv/cmap/checkers/checkers.f
dv/cmap/unit/top/tb_pk_cmap_smoke.sv
