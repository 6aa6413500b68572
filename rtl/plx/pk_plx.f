// pk_plx.f : RTL file list of the plot extractor
+incdir+rtl/include
rtl/common/pk_rst_sync.v
rtl/common/pk_mul2.v
rtl/common/pk_ram_sp.v
rtl/common/pk_ram_sp_model.v
rtl/common/pk_fifo.v
rtl/plx/pk_plx_in_parse.v
rtl/plx/pk_plx_in_seq.v
rtl/plx/pk_plx_in.v
rtl/plx/pk_plx_run.v
rtl/plx/pk_plx_asc_rdq.v
rtl/plx/pk_plx_asc_ids.v
rtl/plx/pk_plx_asc_acc.v
rtl/plx/pk_plx_asc_pass.v
rtl/plx/pk_plx_asc_end.v
rtl/plx/pk_plx_asc.v
rtl/plx/pk_plx_div_step.v
rtl/plx/pk_plx_div.v
rtl/plx/pk_plx_fin.v
rtl/plx/pk_plx_csr.v
rtl/plx/pk_plx.v
