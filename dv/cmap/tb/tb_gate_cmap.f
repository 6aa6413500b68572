// tb_gate_cmap.f : chained testbench around the pk_cmap netlist
+define+PK_CMAP_GATE
-f rtl/pk_cfar.f
-f rtl/plx/pk_plx.f
-f rtl/cmap/pk_cmap.f
-f dv/cmap/tb/tb_cmap.f
dv/cmap/tb/tb_cmap_gate.sv
