[tasks]
prove
load
drain
cover

[options]
prove: mode prove
prove: depth 8
load: mode prove
load: depth 8
drain: mode prove
drain: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
load: smtbmc yices
drain: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I include bza_fifo.v bza_ram_1rw.v bza_rr_sense_bank.v bza_rr_sense.v bza_rr_load.v bza_rr_sense_formal.sv --top bza_rr_sense_formal
load: read_slang -DLOAD_BOUND -I include bza_fifo.v bza_ram_1rw.v bza_rr_sense_bank.v bza_rr_sense.v bza_rr_load.v bza_rr_sense_formal.sv --top bza_rr_sense_formal
drain: read_slang -DDRAIN_BOUND -I include bza_fifo.v bza_ram_1rw.v bza_rr_sense_bank.v bza_rr_sense.v bza_rr_load.v bza_rr_sense_formal.sv --top bza_rr_sense_formal
cover: read_slang -DQUIET_DATA -DCOVER_ONLY -G JOBS=2 -G BEATS=4 -I include bza_fifo.v bza_ram_1rw.v bza_rr_sense_bank.v bza_rr_sense.v bza_rr_load.v bza_rr_sense_formal.sv --top bza_rr_sense_formal
prep -top bza_rr_sense_formal

[files]
include/bza_rr_params.vh ../../rtl/include/bza_rr_params.vh
include/bza_rr_defs.vh ../../rtl/include/bza_rr_defs.vh
../../rtl/bza_fifo.v
../../rtl/bza_ram_1rw.v
../../rtl/bza_rr_sense_bank.v
../../rtl/bza_rr_sense.v
../../rtl/bza_rr_load.v
bza_rr_sense_formal.sv
