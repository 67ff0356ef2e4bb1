[tasks]
prove
replay
cover

[options]
prove: mode prove
prove: depth 4
replay: mode prove
replay: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -I include bza_ram_1r1w.v bza_fifo.v bza_cs_gc.v bza_commit_seq.v bza_commit_seq_summary_formal.sv --top bza_commit_seq_summary_formal
~prove: read_slang -G ANY_REPLAY_STOP=1 -I include bza_ram_1r1w.v bza_fifo.v bza_cs_gc.v bza_commit_seq.v bza_commit_seq_summary_formal.sv --top bza_commit_seq_summary_formal
prep -top bza_commit_seq_summary_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_ram_1r1w.v
../../rtl/bza_fifo.v
../../rtl/bza_cs_gc.v
../../rtl/bza_commit_seq.v
bza_commit_seq_summary_formal.sv
