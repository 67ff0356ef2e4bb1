[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -I include bza_rl_slot_table.v bza_range_lock.v bza_range_lock_chk.sv bza_range_lock_formal.sv --top bza_range_lock_formal
cover: read_slang -DFORMAL -DTWO_CHUNKS -I include bza_rl_slot_table.v bza_range_lock.v bza_range_lock_chk.sv bza_range_lock_formal.sv --top bza_range_lock_formal
prep -top bza_range_lock_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_rl_slot_table.v
../../rtl/bza_range_lock.v
../../rtl/checkers/bza_range_lock_chk.sv
bza_range_lock_formal.sv
