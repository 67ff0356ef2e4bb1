+incdir+rtl/include
rtl/syn/bza_ram_1r1w.v
rtl/syn/bza_ram_1rw.v
rtl/bza_fifo.v
rtl/bza_reg_slice.v
rtl/bza_rr_job.v
rtl/bza_rr_hist.v
rtl/bza_rr_seq.v
rtl/bza_rr_sense.v
rtl/bza_rr_sense_bank.v
rtl/bza_rr_load.v
rtl/bza_rr_ldpc_rot.v
rtl/bza_rr_ldpc_lane.v
rtl/bza_rr_ldpc_lanes.v
rtl/bza_rr_ldpc_core.v
rtl/bza_rr_ldpc_mem.v
rtl/bza_rr_ldpc_sched.v
rtl/bza_rr_ldpc.v
rtl/bza_rr_out.v
rtl/bza_rr_csr.v
rtl/bza_rr_csr_tables.v
rtl/bza_rr_csr_errlog.v
rtl/bza_rr_csr_counters.v
rtl/bza_rr_top.v
