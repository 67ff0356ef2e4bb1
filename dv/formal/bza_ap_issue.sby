[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I include bza_ram_1r1w.v bza_fifo.v bza_ap_issue.v bza_ap_issue_formal.sv --top bza_ap_issue_formal
prep -top bza_ap_issue_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_ram_1r1w.v
../../rtl/bza_fifo.v
../../rtl/bza_ap_issue.v
bza_ap_issue_formal.sv
