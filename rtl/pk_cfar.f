// pk_cfar.f : RTL file list of the detector
+incdir+rtl/include
rtl/common/pk_rst_sync.v
rtl/common/pk_mul2.v
rtl/common/pk_ram_sp.v
rtl/common/pk_ram_sp_model.v
rtl/common/pk_fifo.v
rtl/ing/pk_ing_pow.v
rtl/ing/pk_ing_bank.v
rtl/ing/pk_ing.v
rtl/win/pk_log2_tab.v
rtl/win/pk_log2.v
rtl/win/pk_win.v
rtl/win/pk_win_tap.v
rtl/rank/pk_sorter.v
rtl/rank/pk_rank_sum.v
rtl/rank/pk_rank.v
rtl/cen/pk_cen_delay.v
rtl/cen/pk_cen_test.v
rtl/cen/pk_cen.v
rtl/thr/pk_recip.v
rtl/thr/pk_isqrt.v
rtl/thr/pk_thr_hold.v
rtl/thr/pk_thr_early.v
rtl/thr/pk_thr_cens.v
rtl/thr/pk_thr.v
rtl/exc/pk_exc_sub.v
rtl/exc/pk_exc.v
rtl/rpt/pk_rpt.v
rtl/csr/pk_csr_tables.v
rtl/csr/pk_csr_apb.v
rtl/csr/pk_csr_cfg.v
rtl/csr/pk_csr_status.v
rtl/csr/pk_csr.v
rtl/pk_cfar.v
