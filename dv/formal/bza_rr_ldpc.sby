[tasks]
prove
hazard
cover

[options]
prove: mode prove
prove: depth 6
hazard: mode prove
hazard: depth 2
cover: mode cover
cover: depth 25

[engines]
prove: smtbmc yices
hazard: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I include bza_ram_1r1w.v bza_rr_ldpc_rot.v bza_rr_ldpc_lane.v bza_rr_ldpc_lanes.v bza_rr_ldpc_core.v bza_rr_ldpc_mem.v bza_rr_ldpc_sched.v bza_rr_ldpc.v bza_rr_ldpc_formal.sv --top bza_rr_ldpc_formal
hazard: read_slang -DHAZARD -I include bza_ram_1r1w.v bza_rr_ldpc_rot.v bza_rr_ldpc_lane.v bza_rr_ldpc_lanes.v bza_rr_ldpc_core.v bza_rr_ldpc_mem.v bza_rr_ldpc_sched.v bza_rr_ldpc.v bza_rr_ldpc_formal.sv --top bza_rr_ldpc_formal
cover: read_slang -I include bza_ram_1r1w.v bza_rr_ldpc_rot.v bza_rr_ldpc_lane.v bza_rr_ldpc_lanes.v bza_rr_ldpc_core.v bza_rr_ldpc_mem.v bza_rr_ldpc_sched.v bza_rr_ldpc.v bza_rr_ldpc_formal.sv --top bza_rr_ldpc_formal
prep -top bza_rr_ldpc_formal
cutpoint w:u_dut.p4_parity w:u_dut.q3_flip_any w:u_dut.q5_data w:u_dut.bank_rd_data
opt_clean
memory_map -rom-only

[files]
include/bza_rr_params.vh ../../rtl/include/bza_rr_params.vh
include/bza_rr_defs.vh ../../rtl/include/bza_rr_defs.vh
include/bza_rr_code.vh ../code/small/bza_rr_code.vh
../../rtl/bza_ram_1r1w.v
../../rtl/bza_rr_ldpc_rot.v
../../rtl/bza_rr_ldpc_lane.v
../../rtl/bza_rr_ldpc_lanes.v
../../rtl/bza_rr_ldpc_core.v
../../rtl/bza_rr_ldpc_mem.v
../../rtl/bza_rr_ldpc_sched.v
../../rtl/bza_rr_ldpc.v
bza_rr_ldpc_formal.sv
