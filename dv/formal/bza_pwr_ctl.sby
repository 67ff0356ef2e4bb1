[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -I include bza_sync.v bza_pwr_ctl.v bza_pwr_ctl_formal.sv --top bza_pwr_ctl_formal
cover: read_slang -I include -G DEBOUNCE_MAX=6 -G ENV_BOUND=20 bza_sync.v bza_pwr_ctl.v bza_pwr_ctl_formal.sv --top bza_pwr_ctl_formal
prep -top bza_pwr_ctl_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_sync.v
../../rtl/bza_pwr_ctl.v
bza_pwr_ctl_formal.sv
