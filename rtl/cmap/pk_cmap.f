// pk_cmap.f : RTL file list of the clutter map
+incdir+rtl/include
rtl/common/pk_rst_sync.v
rtl/common/pk_ram_sp.v
rtl/common/pk_ram_sp_model.v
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
