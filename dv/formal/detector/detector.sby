[tasks]
seq_ind sched
seq_cover sched
level_ind level
level_cover level_cov
pipe pipeall
pipe_cover pipeall

[options]
seq_ind: mode prove
seq_ind: depth 24
seq_cover: mode cover
seq_cover: depth 52
level_ind: mode prove
level_ind: depth 24
level_cover: mode cover
level_cover: depth 329
level_cover: skip 328
pipe: mode prove
pipe: depth 60
pipe_cover: mode cover
pipe_cover: depth 60
multiclock off
timeout 300

[engines]
level_ind: smtbmc yices
level_cover: smtbmc yices
seq_ind: smtbmc yices
seq_cover: smtbmc yices
pipe: smtbmc yices
pipe_cover: smtbmc yices

[script]
sched: read_slang -I . --top pk_detector_seq_formal -G WIN_MAX=8 -G BUF_DEPTH=32 -G CHECK_LEVEL=0 pk_log2_tab.v pk_log2.v pk_win.v pk_detector_seq_formal.sv
level: read_slang -I . --top pk_detector_seq_formal -G WIN_MAX=8 -G BUF_DEPTH=32 -G CHECK_LEVEL=1 pk_log2_tab.v pk_log2.v pk_win.v pk_detector_seq_formal.sv
level_cov: read_slang -I . --top pk_detector_seq_formal -G WIN_MAX=8 -G BUF_DEPTH=32 -G CHECK_LEVEL=1 -G ZERO_DATA=1 pk_log2_tab.v pk_log2.v pk_win.v pk_detector_seq_formal.sv
pipeall: read_slang -I . --top pk_detector_pipe_formal -G WIN_MAX=8 pk_mul2.v pk_sorter.v pk_rank_sum.v pk_rank.v pk_cen_delay.v pk_cen_test.v pk_cen.v pk_recip.v pk_isqrt.v pk_thr_hold.v pk_thr_early.v pk_thr_cens.v pk_thr.v pk_exc_sub.v pk_exc.v pk_fifo.v pk_rpt.v pk_detector_pipe_formal.sv
sched: prep -top pk_detector_seq_formal
# Induction leaves a memory's contents free, so the converter's chord table
# is mapped to logic before the level tasks.
level: prep -top pk_detector_seq_formal
level: memory_map
level: opt -fast
level_cov: prep -top pk_detector_seq_formal
level_cov: memory_map
level_cov: opt -fast
pipeall: prep -top pk_detector_pipe_formal
pipeall: memory_map
pipeall: opt -fast

[files]
rtl/include/pk_defs.vh
rtl/include/pk_thr_sched.vh
rtl/include/pk_cmap_link.vh
rtl/common/pk_mul2.v
rtl/common/pk_fifo.v
rtl/win/pk_log2_tab.v
rtl/win/pk_log2.v
rtl/win/pk_win.v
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
dv/formal/detector/pk_detector_seq_formal.sv
dv/formal/detector/pk_detector_pipe_formal.sv
