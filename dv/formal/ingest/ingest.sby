[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40
multiclock off
timeout 300

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top pk_ingest_formal -G BUF_DEPTH=32 -G L_MIN=24 pk_ram_sp_model.v pk_ram_sp.v pk_ing_pow.v pk_ing_bank.v pk_ing.v pk_ingest_formal.sv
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
