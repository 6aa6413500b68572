// checkers.f : bound checkers of every unit and the top
dv/checkers/pk_fifo_chk.sv
dv/checkers/pk_ing_chk.sv
dv/checkers/pk_ing_formal_chk.sv
dv/checkers/pk_win_chk.sv
dv/checkers/pk_win_level_chk.sv
dv/checkers/pk_rank_chk.sv
dv/checkers/pk_cen_chk.sv
dv/checkers/pk_exc_chk.sv
dv/checkers/pk_thr_chk.sv
dv/checkers/pk_rpt_chk.sv
dv/checkers/pk_rpt_formal_chk.sv
dv/checkers/pk_csr_chk.sv
dv/checkers/pk_cfar_formal_chk.sv
dv/checkers/pk_cfar_port_chk.sv
