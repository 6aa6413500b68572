# =============================================================================
# cmap_cell.sby : clutter map cell path return latency proof
# =============================================================================

[tasks]
cell_prove

[options]
mode prove
depth 8
multiclock off
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . --top pk_cmap_cell_formal pk_cmap_cell.v pk_cmap_cell_formal.sv
prep -top pk_cmap_cell_formal
flatten
opt -fast

[files]
rtl/include/pk_cmap_defs.vh
rtl/include/pk_cmap_link.vh
rtl/cmap/pk_cmap_cell.v
dv/formal/cmap/pk_cmap_cell_formal.sv
