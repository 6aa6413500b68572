[tasks]
ownership part0 pdr
data part1 ind
cover part1 cov

[options]
pdr: mode prove
ind: mode prove
ind: depth 10
cov: mode cover
cov: depth 48
multiclock off
timeout 300

[engines]
pdr: abc pdr
ind: smtbmc yices
cov: smtbmc yices

[script]
part0: read_slang -I . --top pk_ingest_formal -G BUF_DEPTH=8 -G L_MIN=4 -G PART=0 pk_ram_sp_model.v pk_ram_sp.v pk_ing_pow.v pk_ing_bank.v pk_ing.v pk_ingest_formal.sv
part1: read_slang -I . --top pk_ingest_formal -G BUF_DEPTH=8 -G L_MIN=4 -G PART=1 pk_ram_sp_model.v pk_ram_sp.v pk_ing_pow.v pk_ing_bank.v pk_ing.v pk_ingest_formal.sv
prep -top pk_ingest_formal
memory_map
opt -fast

[files]
rtl/include/pk_defs.vh
rtl/common/pk_ram_sp_model.v
rtl/common/pk_ram_sp.v
rtl/ing/pk_ing_pow.v
rtl/ing/pk_ing_bank.v
rtl/ing/pk_ing.v
dv/formal/ingest/pk_ingest_formal.sv
