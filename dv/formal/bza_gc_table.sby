[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I include bza_fifo.v bza_ram_1r1w.v bza_gc_table_arb.v bza_gc_table_errq.v bza_gc_table.v bza_gc_table_chk.sv bza_gc_table_formal.sv --top bza_gc_table_formal
prep -top bza_gc_table_formal
chformal -remove c:u_dut.u_table_chk.er_taken_within c:u_dut.u_table_chk.c_er_wait_long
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
bza_gc_table_formal.sv
