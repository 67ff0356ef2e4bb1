[tasks]
prove
prove_slow
cover

[options]
prove: mode prove
prove: depth 8
prove_slow: mode prove
prove_slow: depth 8
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
prove_slow: read_slang -I include -G ACCEPT_BOUND=3 bza_ram_1r1w.v bza_fifo.v bza_l2p_read.v bza_l2p_read_release_formal.sv --top bza_l2p_read_release_formal
~prove_slow: read_slang -I include bza_ram_1r1w.v bza_fifo.v bza_l2p_read.v bza_l2p_read_release_formal.sv --top bza_l2p_read_release_formal
prep -top bza_l2p_read_release_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_ram_1r1w.v
../../rtl/bza_fifo.v
../../rtl/bza_l2p_read.v
bza_l2p_read_release_formal.sv
