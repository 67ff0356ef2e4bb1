[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I include bza_ram_1r1w.v bza_fifo.v bza_sm_free_list.v bza_shadow_map.v bza_sm_free_formal.sv --top bza_sm_free_formal
prep -top bza_sm_free_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_ram_1r1w.v
../../rtl/bza_fifo.v
../../rtl/bza_sm_free_list.v
../../rtl/bza_shadow_map.v
bza_sm_free_formal.sv
