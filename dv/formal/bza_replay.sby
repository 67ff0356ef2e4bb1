[tasks]
prove
prove_slow
cover

[options]
prove: mode prove
prove: depth 4
prove_slow: mode prove
prove_slow: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -I include bza_ram_1r1w.v bza_crc32c.v bza_rp_fetch.v bza_rp_walk.v bza_replay.v bza_replay_formal.sv --top bza_replay_formal
prove_slow: read_slang -G ACCEPT_BOUND=3 -G RESPONSE_BOUND=6 -I include bza_ram_1r1w.v bza_crc32c.v bza_rp_fetch.v bza_rp_walk.v bza_replay.v bza_replay_formal.sv --top bza_replay_formal
cover: read_slang -I include bza_ram_1r1w.v bza_crc32c.v bza_rp_fetch.v bza_rp_walk.v bza_replay.v bza_replay_formal.sv --top bza_replay_formal
prep -top bza_replay_formal
memory_map -rom-only

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_ram_1r1w.v
../../rtl/bza_crc32c.v
../../rtl/bza_rp_fetch.v
../../rtl/bza_rp_walk.v
../../rtl/bza_replay.v
bza_replay_formal.sv
