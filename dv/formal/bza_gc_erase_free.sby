[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I include bza_fifo.v bza_gc_erase_slot.v bza_gc_erase_seq.v bza_gc_erase_head.v bza_gc_erase_free.v bza_gc_erase.v bza_gc_erase_chk.sv bza_gc_erase_free_formal.sv --top bza_gc_erase_free_formal
prep -top bza_gc_erase_free_formal
cutpoint w:u_dut.slot_req w:u_dut.head_req w:u_dut.slot_wq_request w:u_dut.stuck_any w:u_dut.head_erase_fail
select -assert-count 7 c:u_dut.u_erase_chk.full_* c:u_dut.u_erase_chk.free_* %u
chformal -remove c:u_dut.u_erase_chk.* c:u_dut.u_erase_chk.full_* c:u_dut.u_erase_chk.free_* %u %d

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
bza_gc_erase_free_formal.sv
