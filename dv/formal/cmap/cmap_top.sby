# =============================================================================
# cmap_top.sby : clutter map read after write, ownership and return latency
# =============================================================================

[tasks]
top_bmc   bmc
top_cover cov

[options]
bmc: mode bmc
bmc: depth 24
cov: mode cover
cov: depth 24
multiclock off
timeout 600

[engines]
bmc: smtbmc yices
cov: smtbmc yices

[script]
read_slang -I . --top pk_cmap_formal pk_rst_sync.v pk_ram_sp_free.v pk_fifo.v pk_cmap_csr.v pk_cmap_cnt.v pk_cmap_cell.v pk_cmap_buf.v pk_cmap_vis.v pk_cmap_slot.v pk_cmap_div.v pk_cmap_upd.v pk_cmap_axi.v pk_cmap.v pk_cmap_formal.sv
prep -top pk_cmap_formal
flatten
setundef -undriven -anyseq
opt -fast

[files]
rtl/include/pk_cmap_defs.vh
rtl/include/pk_cmap_link.vh
rtl/common/pk_rst_sync.v
rtl/common/pk_fifo.v
rtl/cmap/pk_cmap_csr.v
rtl/cmap/pk_cmap_cnt.v
rtl/cmap/pk_cmap_cell.v
rtl/cmap/pk_cmap_buf.v
rtl/cmap/pk_cmap_vis.v
rtl/cmap/pk_cmap_slot.v
rtl/cmap/pk_cmap_div.v
rtl/cmap/pk_cmap_upd.v
rtl/cmap/pk_cmap_axi.v
rtl/cmap/pk_cmap.v
dv/formal/cmap/pk_ram_sp_free.v
dv/formal/cmap/pk_cmap_formal.sv
