[tasks]
prove
issue
end_wait
cover

[options]
prove: mode prove
prove: depth 6
issue: mode prove
issue: depth 16
end_wait: mode prove
end_wait: depth 10
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
issue: smtbmc yices
end_wait: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -I include bza_reg_slice.v bza_rr_seq.v bza_rr_seq_formal.sv --top bza_rr_seq_formal
issue: read_slang -DISSUE_WAIT_BOUND -I include bza_reg_slice.v bza_rr_seq.v bza_rr_seq_formal.sv --top bza_rr_seq_formal
end_wait: read_slang -DEND_WAIT_BOUND -I include bza_reg_slice.v bza_rr_seq.v bza_rr_seq_formal.sv --top bza_rr_seq_formal
cover: read_slang -I include bza_reg_slice.v bza_rr_seq.v bza_rr_seq_formal.sv --top bza_rr_seq_formal
prep -top bza_rr_seq_formal

[files]
include/bza_rr_params.vh ../../rtl/include/bza_rr_params.vh
include/bza_rr_defs.vh ../../rtl/include/bza_rr_defs.vh
../../rtl/bza_reg_slice.v
../../rtl/bza_rr_seq.v
bza_rr_seq_formal.sv
