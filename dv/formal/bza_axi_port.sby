[tasks]
write
read
write_slow
read_slow
w_order
cover

[options]
write: mode prove
write: depth 6
read: mode prove
read: depth 8
write_slow: mode prove
write_slow: depth 10
read_slow: mode prove
read_slow: depth 10
w_order: mode prove
w_order: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
write: read_slang -DWRITE_SIDE -I include bza_fifo.v bza_ram_1r1w.v bza_reg_slice.v bza_axi_port.v bza_axi_port_formal.sv --top bza_axi_port_formal
read: read_slang -DREAD_SIDE -I include bza_fifo.v bza_ram_1r1w.v bza_reg_slice.v bza_axi_port.v bza_axi_port_formal.sv --top bza_axi_port_formal
write_slow: read_slang -DWRITE_SIDE -G ACCEPT_BOUND=3 -G RESPONSE_BOUND=6 -I include bza_fifo.v bza_ram_1r1w.v bza_reg_slice.v bza_axi_port.v bza_axi_port_formal.sv --top bza_axi_port_formal
read_slow: read_slang -DREAD_SIDE -G ACCEPT_BOUND=3 -G RESPONSE_BOUND=6 -I include bza_fifo.v bza_ram_1r1w.v bza_reg_slice.v bza_axi_port.v bza_axi_port_formal.sv --top bza_axi_port_formal
w_order: read_slang -DW_ORDER -DWRITE_SIDE -DREAD_SIDE -I include bza_fifo.v bza_ram_1r1w.v bza_reg_slice.v bza_axi_port.v bza_axi_port_formal.sv --top bza_axi_port_formal
cover: read_slang -I include bza_fifo.v bza_ram_1r1w.v bza_reg_slice.v bza_axi_port.v bza_axi_port_formal.sv --top bza_axi_port_formal
prep -top bza_axi_port_formal

[files]
include/bza_params.vh ../../rtl/include/bza_params.vh
include/bza_defs.vh ../../rtl/include/bza_defs.vh
../../rtl/bza_fifo.v
../../rtl/bza_ram_1r1w.v
../../rtl/bza_reg_slice.v
../../rtl/bza_axi_port.v
bza_axi_port_formal.sv
