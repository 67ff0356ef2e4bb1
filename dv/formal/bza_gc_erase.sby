[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 36

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I include bza_fifo.v bza_gc_erase_slot.v bza_gc_erase_seq.v bza_gc_erase_head.v bza_gc_erase_free.v bza_gc_erase.v bza_gc_erase_chk.sv bza_gc_erase_formal.sv --top bza_gc_erase_formal
prep -top bza_gc_erase_formal
select -assert-any c:*head_reaches_fence*
prove: chformal -assert -remove c:*head_reaches_fence* c:u_dut.u_erase_chk.full_* c:u_dut.u_erase_chk.free_*
cover: chformal -cover -remove c:*c_queue_full*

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
bza_gc_erase_formal.sv
