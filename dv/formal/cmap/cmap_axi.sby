# =============================================================================
# cmap_axi.sby : clutter map AXI master protocol proofs
# =============================================================================

[tasks]
axi_held    part0 ind
axi_form    part1 ind
axi_wlast   part2 ind
axi_out     part3 ind
axi_cover   part4 cov

[options]
ind: mode prove
ind: depth 2
cov: mode cover
cov: depth 60
multiclock off
timeout 600

[engines]
ind: smtbmc yices
cov: smtbmc yices

[script]
part0: read_slang -I . --top pk_cmap_axi_formal -G PART=0 pk_fifo.v pk_cmap_axi.v pk_cmap_axi_formal.sv
part1: read_slang -I . --top pk_cmap_axi_formal -G PART=1 pk_fifo.v pk_cmap_axi.v pk_cmap_axi_formal.sv
part2: read_slang -I . --top pk_cmap_axi_formal -G PART=2 pk_fifo.v pk_cmap_axi.v pk_cmap_axi_formal.sv
part3: read_slang -I . --top pk_cmap_axi_formal -G PART=3 pk_fifo.v pk_cmap_axi.v pk_cmap_axi_formal.sv
part4: read_slang -I . --top pk_cmap_axi_formal -G PART=4 pk_fifo.v pk_cmap_axi.v pk_cmap_axi_formal.sv
prep -top pk_cmap_axi_formal
flatten
memory_map
opt -fast

[files]
rtl/include/pk_cmap_defs.vh
rtl/common/pk_fifo.v
rtl/cmap/pk_cmap_axi.v
dv/formal/cmap/pk_cmap_axi_formal.sv
