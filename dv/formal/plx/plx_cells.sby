# =============================================================================
# plx_cells.sby : plot extractor cell conservation, unit by unit
# =============================================================================

[tasks]
in_prove in in_count ind
in_record in in_record ind
in_dets in in_dets bmc
in_cover in in_cov cov
fin_bmc fin bmc
fin_cover fin cov
run_prove run ind
run_cover run cov

[options]
ind: mode prove
ind: depth 4
bmc: mode bmc
in_dets: depth 30
cov: mode cover
in_cover: depth 40
fin_bmc: depth 40
fin_cover: depth 48
run_cover: depth 24
multiclock off
timeout 300

[engines]
ind: smtbmc yices
bmc: abc bmc3
cov: smtbmc yices

[script]
in_count: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=0 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
in_record: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=1 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
in_dets: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=3 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
in_cov: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=2 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
fin: read_slang -I . --top pk_plx_fin_cells_formal -G PLOT_MAX=4 pk_plx_div_step.v pk_plx_div.v pk_plx_fin.v pk_ram_sp_model.v pk_ram_sp.v pk_plx_fin_cells_formal.sv
run: read_slang -I . --top pk_plx_run_cells_formal -G PLOT_MAX=8 pk_fifo.v pk_plx_run.v pk_plx_run_cells_formal.sv
in: prep -top pk_plx_in_cells_formal
fin: prep -top pk_plx_fin_cells_formal
fin: cutpoint pk_plx_div/w:div_rc pk_plx_div/w:div_ac
run: prep -top pk_plx_run_cells_formal
flatten
memory_map
opt -fast

[files]
rtl/include/pk_plx_defs.vh
rtl/common/pk_ram_sp_model.v
rtl/common/pk_ram_sp.v
rtl/common/pk_fifo.v
rtl/plx/pk_plx_in_parse.v
rtl/plx/pk_plx_in_seq.v
rtl/plx/pk_plx_in.v
rtl/plx/pk_plx_run.v
rtl/plx/pk_plx_div_step.v
rtl/plx/pk_plx_div.v
rtl/plx/pk_plx_fin.v
dv/formal/plx/pk_plx_in_cells_formal.sv
dv/formal/plx/pk_plx_fin_cells_formal.sv
dv/formal/plx/pk_plx_run_cells_formal.sv
