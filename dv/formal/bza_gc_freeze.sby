[tasks]
prove
ports
cover

[options]
prove: mode prove
prove: depth 4
ports: mode prove
ports: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -I include bza_reg_slice.v bza_sync.v bza_gc_out_stage.v bza_gc_flash.v bza_gc_axi_rd.v bza_gc_csr_power.v bza_gc_freeze_formal.sv --top bza_gc_freeze_formal
ports: read_slang -DPORTS -I include bza_reg_slice.v bza_sync.v bza_gc_out_stage.v bza_gc_flash.v bza_gc_axi_rd.v bza_gc_csr_power.v bza_gc_freeze_formal.sv --top bza_gc_freeze_formal
cover: read_slang -I include bza_reg_slice.v bza_sync.v bza_gc_out_stage.v bza_gc_flash.v bza_gc_axi_rd.v bza_gc_csr_power.v bza_gc_freeze_formal.sv --top bza_gc_freeze_formal
prep -top bza_gc_freeze_formal

[files]
include/bza_gc_params.vh ../../rtl/include/bza_gc_params.vh
include/bza_gc_defs.vh ../../rtl/include/bza_gc_defs.vh
../../rtl/bza_reg_slice.v
../../rtl/bza_sync.v
../../rtl/bza_gc_out_stage.v
../../rtl/bza_gc_flash.v
../../rtl/bza_gc_axi_rd.v
../../rtl/bza_gc_csr_power.v
bza_gc_freeze_formal.sv
