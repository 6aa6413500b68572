# =============================================================================
# plx_cells.sby : plot extractor cell conservation, unit by unit
# =============================================================================

[tasks]
in_records in part_records ind
in_fifo in part_fifo ind
in_sweep in part_sweep bmc
in_cover in part_cover cov
in_full in part_full cov
run_prove run ind
run_cover run cov
fin_prove fin ind
fin_cover fin cov

[options]
ind: mode prove
ind: depth 4
bmc: mode bmc
in_sweep: depth 20
cov: mode cover
in_cover: depth 24
in_full: depth 116
run_cover: depth 24
fin_cover: depth 24
multiclock off
timeout 600

[engines]
ind: smtbmc yices
bmc: abc bmc3
cov: smtbmc yices

[script]
part_records: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=0 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
part_fifo: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=1 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
part_cover: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=2 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
part_full: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=4 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
part_sweep: read_slang -I . --top pk_plx_in_cells_formal -G PLOT_MAX=8 -G PART=3 pk_ram_sp_model.v pk_ram_sp.v pk_fifo.v pk_plx_in_parse.v pk_plx_in_seq.v pk_plx_in.v pk_plx_in_cells_formal.sv
run: read_slang -I . --top pk_plx_run_cells_formal -G PLOT_MAX=8 pk_fifo.v pk_plx_run.v pk_plx_run_cells_formal.sv
fin: read_slang -I . --top pk_plx_fin_cells_formal -G PLOT_MAX=4 pk_plx_div_step.v pk_plx_div.v pk_plx_fin.v pk_ram_sp_model.v pk_ram_sp.v pk_plx_fin_cells_formal.sv
in: prep -top pk_plx_in_cells_formal
run: prep -top pk_plx_run_cells_formal
fin: prep -top pk_plx_fin_cells_formal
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
dv/formal/plx/pk_plx_run_cells_formal.sv
dv/formal/plx/pk_plx_fin_cells_formal.sv
