[tasks]
prove
strays
cover
cover_remap
cover_strays

[options]
prove: mode prove
prove: depth 2
strays: mode prove
strays: depth 2
cover: mode cover
cover: depth 20
cover_remap: mode cover
cover_remap: depth 20
cover_strays: mode cover
cover_strays: depth 20

[engines]
prove: smtbmc bitwuzla
strays: smtbmc bitwuzla
cover: smtbmc yices
cover_remap: smtbmc yices
cover_strays: smtbmc bitwuzla

[script]
prove: read_slang -I include bza_fifo.v bza_ram_1r1w.v bza_gc_out_stage.v bza_gc_move.v bza_gc_move_formal.sv --top bza_gc_move_formal
strays: read_slang -I include -D STRAYS bza_fifo.v bza_ram_1r1w.v bza_gc_out_stage.v bza_gc_move.v bza_gc_move_formal.sv --top bza_gc_move_formal
cover_strays: read_slang -I include -D STRAYS -D COVER bza_fifo.v bza_ram_1r1w.v bza_gc_out_stage.v bza_gc_move.v bza_gc_move_formal.sv --top bza_gc_move_formal
cover_remap: read_slang -I include -D COVER -D REMAP bza_fifo.v bza_ram_1r1w.v bza_gc_out_stage.v bza_gc_move.v bza_gc_move_formal.sv --top bza_gc_move_formal
cover: read_slang -I include -D COVER bza_fifo.v bza_ram_1r1w.v bza_gc_out_stage.v bza_gc_move.v bza_gc_move_formal.sv --top bza_gc_move_formal
prep -top bza_gc_move_formal

[files]
include/bza_gc_params.vh ../../rtl/include/bza_gc_params.vh
include/bza_gc_defs.vh ../../rtl/include/bza_gc_defs.vh
../../rtl/bza_fifo.v
../../rtl/bza_ram_1r1w.v
../../rtl/bza_gc_out_stage.v
../../rtl/bza_gc_move.v
bza_gc_move_formal.sv
