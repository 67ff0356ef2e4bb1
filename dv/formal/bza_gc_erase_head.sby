[tasks]
prove
prove_loaded
cover

[options]
prove: mode prove
prove: depth 2
prove_loaded: mode prove
prove_loaded: depth 2
cover: mode cover
cover: depth 62
cover: skip 61

[engines]
prove: smtbmc bitwuzla
prove_loaded: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -I include bza_fifo.v bza_gc_erase_slot.v bza_gc_erase_seq.v bza_gc_erase_head.v bza_gc_erase_free.v bza_gc_erase.v bza_gc_erase_chk.sv bza_gc_erase_head_formal.sv --top bza_gc_erase_head_formal
prove_loaded: read_slang -DFORMAL -DLOADED -I include bza_fifo.v bza_gc_erase_slot.v bza_gc_erase_seq.v bza_gc_erase_head.v bza_gc_erase_free.v bza_gc_erase.v bza_gc_erase_chk.sv bza_gc_erase_head_formal.sv --top bza_gc_erase_head_formal
cover: read_slang -DFORMAL -DWORST_CASE -I include bza_fifo.v bza_gc_erase_slot.v bza_gc_erase_seq.v bza_gc_erase_head.v bza_gc_erase_free.v bza_gc_erase.v bza_gc_erase_chk.sv bza_gc_erase_head_formal.sv --top bza_gc_erase_head_formal
prep -top bza_gc_erase_head_formal
cutpoint w:u_dut.slot_req w:u_dut.free_req w:u_dut.slot_wq_request w:u_dut.slot_sb
prove_loaded: select -assert-count 1 c:u_dut.u_erase_chk.head_reaches_fence_loaded
prove_loaded: chformal -remove c:u_dut.u_erase_chk.* c:u_dut.u_erase_chk.head_reaches_fence_loaded %d
~prove_loaded: select -assert-count 1 c:u_dut.u_erase_chk.head_reaches_fence
~prove_loaded: chformal -remove c:u_dut.u_erase_chk.* c:u_dut.u_erase_chk.head_reaches_fence %d

[files]
include/bza_gc_params.vh ../../rtl/include/bza_gc_params.vh
include/bza_gc_defs.vh ../../rtl/include/bza_gc_defs.vh
../../rtl/bza_fifo.v
../../rtl/bza_gc_erase_slot.v
../../rtl/bza_gc_erase_seq.v
../../rtl/bza_gc_erase_head.v
../../rtl/bza_gc_erase_free.v
../../rtl/bza_gc_erase.v
../../rtl/checkers/bza_gc_erase_chk.sv
bza_gc_erase_head_formal.sv
