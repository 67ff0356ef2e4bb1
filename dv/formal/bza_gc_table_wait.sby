[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 30
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I include bza_fifo.v bza_ram_1r1w.v bza_gc_table_arb.v bza_gc_table_errq.v bza_gc_table.v bza_gc_table_chk.sv bza_gc_table_wait_formal.sv --top bza_gc_table_wait_formal
prep -top bza_gc_table_wait_formal
select -assert-count 1 c:u_dut.u_table_chk.er_taken_within
prove: chformal -remove c:u_dut.u_table_chk.* c:u_dut.u_table_chk.er_taken_within %d
cover: chformal -remove c:u_dut.u_table_chk.* c:u_dut.u_table_chk.c_er_wait_long %d
cutpoint w:u_dut.s3_err_code w:u_dut.s3_limit
memory_map
opt -fast

[files]
include/bza_gc_params.vh ../../rtl/include/bza_gc_params.vh
include/bza_gc_defs.vh ../../rtl/include/bza_gc_defs.vh
../../rtl/bza_fifo.v
../../rtl/bza_ram_1r1w.v
../../rtl/bza_gc_table_arb.v
../../rtl/bza_gc_table_errq.v
../../rtl/bza_gc_table.v
../../rtl/checkers/bza_gc_table_chk.sv
bza_gc_table_wait_formal.sv
